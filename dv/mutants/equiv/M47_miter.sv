// ALU sequencer against its mutant from reset, with the scoreboard answer tri_vec feeds back.
module tri_mutant_miter (
    input logic clk,
    input logic rst_n,
    input logic s_valid,
    input logic [1:0] s_entry,
    input logic [5:0] s_funct6,
    input logic [2:0] s_funct3,
    input logic [4:0] s_op,
    input logic [2:0] s_form,
    input logic s_use_vs2,
    input logic s_use_vs1,
    input logic s_ext_signed,
    input logic s_mask_en,
    input logic s_v0_data,
    input logic s_fxp,
    input logic [1:0] s_sew,
    input logic [7:0] s_vl,
    input logic [7:0] s_vstart,
    input logic [4:0] s_vd,
    input logic [4:0] s_vs2,
    input logic [4:0] s_vs1,
    input logic [31:0] s_scalar,
    input logic [1:0] s_vxrm,
    input logic [127:0] rd_a_data,
    input logic [127:0] rd_b_data,
    input logic [127:0] v0_data,
    input logic owner_a,
    input logic owner_b,
    input logic owner_v0,
    input logic owner_wr
);
`define PORTS(p) \
      .clk(clk), .rst_n(rst_n), .s_valid(s_valid), .s_ready(p``_s_ready), .s_entry(s_entry), \
      .s_funct6(s_funct6), .s_funct3(s_funct3), .s_op(s_op), .s_form(s_form), .s_use_vs2(s_use_vs2), \
      .s_use_vs1(s_use_vs1), .s_ext_signed(s_ext_signed), .s_mask_en(s_mask_en), .s_v0_data(s_v0_data), \
      .s_fxp(s_fxp), .s_sew(s_sew), .s_vl(s_vl), .s_vstart(s_vstart), .s_vd(s_vd), .s_vs2(s_vs2), \
      .s_vs1(s_vs1), .s_scalar(s_scalar), .s_vxrm(s_vxrm), .rd_a_reg(p``_rd_a_reg), .rd_a_data(rd_a_data), \
      .rd_b_reg(p``_rd_b_reg), .rd_b_data(rd_b_data), .v0_data(v0_data), .sb_entry(p``_sb_entry), \
      .sb_rd_a(p``_sb_rd_a), .sb_rd_b(p``_sb_rd_b), .sb_rd_v0(p``_sb_rd_v0), .sb_wr_reg(p``_sb_wr_reg), \
      .sb_ok(p``_sb_ok), .rel_rd_a(p``_rel_rd_a), .rel_rd_b(p``_rel_rd_b), .rel_wr(p``_rel_wr), \
      .rel_wr_entry(p``_rel_wr_entry), .rel_wr_reg(p``_rel_wr_reg), .done_valid(p``_done_valid), \
      .done_entry(p``_done_entry), .wr_valid(p``_wr_valid), .wr_reg(p``_wr_reg), .wr_data(p``_wr_data), \
      .wr_mask(p``_wr_mask), .sat(p``_sat), .busy(p``_busy)
`define WIRES(p) \
  logic p``_s_ready; logic [4:0] p``_rd_a_reg; logic [4:0] p``_rd_b_reg; logic [1:0] p``_sb_entry; \
  logic p``_sb_rd_a; logic p``_sb_rd_b; logic p``_sb_rd_v0; logic [4:0] p``_sb_wr_reg; logic p``_sb_ok; \
  logic p``_rel_rd_a; logic p``_rel_rd_b; logic p``_rel_wr; logic [1:0] p``_rel_wr_entry; \
  logic [4:0] p``_rel_wr_reg; logic p``_done_valid; logic [1:0] p``_done_entry; logic p``_wr_valid; \
  logic [4:0] p``_wr_reg; logic [127:0] p``_wr_data; logic [127:0] p``_wr_mask; logic p``_sat; logic p``_busy; \
  assign p``_sb_ok = ~(p``_sb_rd_a & owner_a) & ~(p``_sb_rd_b & owner_b) & ~(p``_sb_rd_v0 & owner_v0) & ~owner_wr;

  `WIRES(g)
  `WIRES(m)

  tri_vec_alu_seq u_gold (`PORTS(g));
  tri_vec_alu_seq_mutant u_gate (`PORTS(m));

  logic init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;

  always @(*) begin
    if (init_reg) assume (!rst_n);
    if (!init_reg) begin
      assert (g_s_ready == m_s_ready);
      assert (g_busy == m_busy);
      assert (g_rd_a_reg == m_rd_a_reg);
      assert (g_rd_b_reg == m_rd_b_reg);
      assert (g_sb_entry == m_sb_entry);
      assert (g_sb_rd_b == m_sb_rd_b);
      assert (g_sb_rd_v0 == m_sb_rd_v0);
      assert (g_sb_wr_reg == m_sb_wr_reg);
      assert (g_sb_ok == m_sb_ok || !g_busy);
      assert (g_rel_rd_a == m_rel_rd_a);
      assert (g_rel_rd_b == m_rel_rd_b);
      assert (g_rel_wr == m_rel_wr);
      assert (g_done_valid == m_done_valid);
      assert (g_wr_valid == m_wr_valid);
      assert (g_sat == m_sat);
      if (g_rel_wr) assert (g_rel_wr_entry == m_rel_wr_entry && g_rel_wr_reg == m_rel_wr_reg);
      if (g_done_valid) assert (g_done_entry == m_done_entry);
      if (g_wr_valid) assert (g_wr_reg == m_wr_reg && g_wr_data == m_wr_data && g_wr_mask == m_wr_mask);
    end
  end
endmodule
