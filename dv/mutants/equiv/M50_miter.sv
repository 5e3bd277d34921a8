// Multiply-divide sequencer against its mutant from reset, with the register file and scoreboard of tri_vec.
module tri_mutant_miter (
    input logic clk,
    input logic rst_n,
    input logic s_valid,
    input logic [1:0] s_entry,
    input logic [5:0] s_funct6,
    input logic [2:0] s_funct3,
    input logic s_div,
    input logic s_wide,
    input logic s_vd_read,
    input logic s_use_vs1,
    input logic s_mask_en,
    input logic [1:0] s_sew,
    input logic [7:0] s_vl,
    input logic [7:0] s_vstart,
    input logic [4:0] s_vd,
    input logic [4:0] s_vs2,
    input logic [4:0] s_vs1,
    input logic [31:0] s_scalar,
    input logic [1:0] s_vxrm,
    input logic [32*128-1:0] registers,
    input logic [31:0] owner_write,
    input logic [31:0] owner_any
);
`define PORTS(p) \
      .clk(clk), .rst_n(rst_n), .s_valid(s_valid), .s_ready(p``_s_ready), .s_entry(s_entry), \
      .s_funct6(s_funct6), .s_funct3(s_funct3), .s_div(s_div), .s_wide(s_wide), .s_vd_read(s_vd_read), \
      .s_use_vs1(s_use_vs1), .s_mask_en(s_mask_en), .s_sew(s_sew), .s_vl(s_vl), .s_vstart(s_vstart), \
      .s_vd(s_vd), .s_vs2(s_vs2), .s_vs1(s_vs1), .s_scalar(s_scalar), .s_vxrm(s_vxrm), \
      .rd_a_reg(p``_rd_a_reg), .rd_a_data(registers[p``_rd_a_reg*128+:128]), \
      .rd_b_reg(p``_rd_b_reg), .rd_b_data(registers[p``_rd_b_reg*128+:128]), \
      .rd_d_reg(p``_rd_d_reg), .rd_d_data(registers[p``_rd_d_reg*128+:128]), \
      .v0_data(registers[127:0]), .sb_entry(p``_sb_entry), .sb_rd_b(p``_sb_rd_b), .sb_rd_v0(p``_sb_rd_v0), \
      .sb_ok(p``_sb_ok), .rel_rd_a(p``_rel_rd_a), .rel_rd_b(p``_rel_rd_b), .rel_wr(p``_rel_wr), \
      .rel_wr_entry(p``_rel_wr_entry), .rel_wr_reg(p``_rel_wr_reg), .done_valid(p``_done_valid), \
      .done_entry(p``_done_entry), .wr_valid(p``_wr_valid), .wr_reg(p``_wr_reg), .wr_data(p``_wr_data), \
      .wr_mask(p``_wr_mask), .sat(p``_sat), .busy(p``_busy)
`define WIRES(p) \
  logic p``_s_ready; logic [4:0] p``_rd_a_reg; logic [4:0] p``_rd_b_reg; logic [4:0] p``_rd_d_reg; \
  logic [1:0] p``_sb_entry; logic p``_sb_rd_b; logic p``_sb_rd_v0; logic p``_sb_ok; \
  logic p``_rel_rd_a; logic p``_rel_rd_b; logic p``_rel_wr; logic [1:0] p``_rel_wr_entry; \
  logic [4:0] p``_rel_wr_reg; logic p``_done_valid; logic [1:0] p``_done_entry; logic p``_wr_valid; \
  logic [4:0] p``_wr_reg; logic [127:0] p``_wr_data; logic [127:0] p``_wr_mask; logic p``_sat; logic p``_busy; \
  assign p``_sb_ok = ~owner_write[p``_rd_a_reg] & ~(p``_sb_rd_b & owner_write[p``_rd_b_reg]) & \
      ~(p``_sb_rd_v0 & owner_write[0]) & ~owner_any[p``_rd_d_reg];

  `WIRES(g)
  `WIRES(m)

  tri_vec_md_seq u_gold (`PORTS(g));
  tri_vec_md_seq_mutant u_gate (`PORTS(m));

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
