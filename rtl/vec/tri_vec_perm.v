// Vector permutation, reduction and mask unit (interface placeholder).
module tri_vec_perm (
    input  wire         clk,
    input  wire         rst_n,
    // instruction
    input  wire         s_valid,
    output wire         s_ready,
    input  wire [ 31:0] s_instr,
    input  wire [  1:0] s_sew,
    input  wire [  2:0] s_lmul,
    input  wire [  7:0] s_vl,
    input  wire [  7:0] s_vstart,
    input  wire [ 31:0] s_scalar,
    // register read
    output wire         m_rd_valid,
    input  wire         s_rd_grant,
    output wire [  4:0] m_rd_reg,
    input  wire [127:0] s_rd_data,
    // register write
    output wire         m_wr_valid,
    input  wire         s_wr_grant,
    output wire [  4:0] m_wr_reg,
    output wire [127:0] m_wr_data,
    output wire [ 15:0] m_wr_be,
    // scalar result
    output wire         m_scalar_valid,
    output wire [ 31:0] m_scalar_data,
    output wire         m_done
);

  reg busy_reg;

  assign s_ready        = !busy_reg;
  assign m_rd_valid     = 1'b0;
  assign m_rd_reg       = 5'd0;
  assign m_wr_valid     = 1'b0;
  assign m_wr_reg       = 5'd0;
  assign m_wr_data      = 128'd0;
  assign m_wr_be        = 16'd0;
  assign m_scalar_valid = 1'b0;
  assign m_scalar_data  = 32'd0;
  assign m_done         = busy_reg;

  always @(posedge clk) begin
    if (!rst_n) busy_reg <= 1'b0;
    else busy_reg <= s_valid && !busy_reg;
  end

endmodule
