// Four-slot element gather from the source group buffer, registered.
module tri_vec_perm_gather (
    input  wire          clk,
    input  wire          s_valid,
    input  wire [   1:0] s_sew,
    input  wire [  27:0] s_index,         // element index per slot
    input  wire [   3:0] s_zero,          // index beyond VLMAX
    input  wire [   3:0] s_scalar,        // take the scalar operand
    input  wire [   3:0] s_direct,        // take the direct value
    input  wire [  31:0] s_direct_value,
    input  wire [  31:0] s_scalar_value,
    input  wire [1023:0] s_group,
    output wire [ 127:0] m_value
);

  localparam SLOTS = 4;
  localparam INDEX_W = 7;
  localparam WORDS = 32;
  localparam SEW_8 = 2'd0;
  localparam SEW_16 = 2'd1;

  reg     [127:0] value_reg;
  wire    [ 31:0] word         [0:WORDS-1];
  reg     [ 31:0] slot_value   [0:SLOTS-1];
  reg     [  6:0] byte_address;
  reg     [ 31:0] picked;
  integer         k;

  genvar g;
  generate
    for (g = 0; g < WORDS; g = g + 1) begin : g_word
      assign word[g] = s_group[32*g+:32];
    end
  endgenerate

  // SLOT MUXES
  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      byte_address = s_index[INDEX_W*k+:INDEX_W] << s_sew;
      picked = word[byte_address[6:2]];
      if (s_sew == SEW_8) begin
        picked = {24'd0, picked[8*byte_address[1:0]+:8]};
      end else if (s_sew == SEW_16) begin
        picked = {16'd0, picked[16*byte_address[1]+:16]};
      end
      if (s_direct[k]) begin
        slot_value[k] = {24'd0, s_direct_value[8*k+:8]};
      end else if (s_scalar[k]) begin
        slot_value[k] = s_scalar_value;
      end else if (s_zero[k]) begin
        slot_value[k] = 32'd0;
      end else begin
        slot_value[k] = picked;
      end
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      value_reg <= {slot_value[3], slot_value[2], slot_value[1], slot_value[0]};
    end
  end

  assign m_value = value_reg;

endmodule
