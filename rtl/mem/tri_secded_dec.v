// Hsiao (39,32) syndrome decoder and single-bit corrector.
`include "tri_defs.vh"

module tri_secded_dec (
    input  wire [`TRI_CODE_W-1:0] code,
    output wire [`TRI_DATA_W-1:0] data,
    output wire                   single_error,
    output wire                   double_error
);

  localparam DATA_W = `TRI_DATA_W;
  localparam CHECK_W = `TRI_CHECK_W;

  // Same H matrix as tri_secded_enc, needed here column by column.
  localparam [CHECK_W*DATA_W-1:0] H_ROWS = {
    32'hfa69_1a40,
    32'hd554_9524,
    32'hacb2_4c92,
    32'h638e_2389,
    32'h1f81_e078,
    32'h007f_e007,
    32'h0000_1fff
  };

  wire [ DATA_W-1:0] raw_data = code[DATA_W-1:0];
  wire [CHECK_W-1:0] raw_check = code[DATA_W+:CHECK_W];
  wire [CHECK_W-1:0] expected_check;
  wire [CHECK_W-1:0] syndrome;
  wire [ DATA_W-1:0] flip;

  tri_secded_enc u_enc (
      .data (raw_data),
      .check(expected_check)
  );

  assign syndrome = expected_check ^ raw_check;

  // DATA COLUMN MATCH
  genvar i;
  genvar j;
  generate
    for (j = 0; j < DATA_W; j = j + 1) begin : g_flip
      wire [CHECK_W-1:0] column;
      for (i = 0; i < CHECK_W; i = i + 1) begin : g_column
        assign column[i] = H_ROWS[i*DATA_W+j];
      end
      assign flip[j] = syndrome == column;
    end
  endgenerate

  // CHECK BIT ERROR
  wire check_flip = (syndrome != {CHECK_W{1'b0}}) &&
      ((syndrome & (syndrome - 1'b1)) == {CHECK_W{1'b0}});

  assign data = raw_data ^ flip;
  assign single_error = check_flip || (flip != {DATA_W{1'b0}});
  assign double_error = (syndrome != {CHECK_W{1'b0}}) && !single_error;

endmodule
