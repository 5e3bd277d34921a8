// Hsiao (39,32) check bit generator.
`include "tri_defs.vh"

module tri_secded_enc (
    input  wire [ `TRI_DATA_W-1:0] data,
    output wire [`TRI_CHECK_W-1:0] check
);

  // H MATRIX ROWS
  // Every data column has weight three, and three of the 35 such columns are
  // left out so that each check bit covers 13 or 14 data bits.
  localparam [`TRI_CHECK_W*`TRI_DATA_W-1:0] H_ROWS = {
    32'hfa69_1a40,
    32'hd554_9524,
    32'hacb2_4c92,
    32'h638e_2389,
    32'h1f81_e078,
    32'h007f_e007,
    32'h0000_1fff
  };

  genvar i;
  generate
    for (i = 0; i < `TRI_CHECK_W; i = i + 1) begin : g_check
      assign check[i] = ^(data & H_ROWS[i*`TRI_DATA_W+:`TRI_DATA_W]);
    end
  endgenerate

endmodule
