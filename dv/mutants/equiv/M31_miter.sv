// Vector multiplier against its mutant from reset.
module tri_mutant_miter (
    input logic         clk,
    input logic         rst_n,
    input logic         s_valid,
    input logic [  5:0] s_funct6,
    input logic [  2:0] s_funct3,
    input logic [  1:0] s_sew,
    input logic [  1:0] s_vxrm,
    input logic [127:0] s_vs2,
    input logic [127:0] s_vs1,
    input logic [127:0] s_vd,
    input logic [  3:0] s_active,
    input logic [  7:0] s_tag
);

  logic         gold_valid;
  logic [127:0] gold_result;
  logic [  3:0] gold_sat;
  logic [  7:0] gold_tag;
  logic         gate_valid;
  logic [127:0] gate_result;
  logic [  3:0] gate_sat;
  logic [  7:0] gate_tag;

  tri_vec_mul u_gold (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (s_valid),
      .s_funct6(s_funct6),
      .s_funct3(s_funct3),
      .s_sew   (s_sew),
      .s_vxrm  (s_vxrm),
      .s_vs2   (s_vs2),
      .s_vs1   (s_vs1),
      .s_vd    (s_vd),
      .s_active(s_active),
      .s_tag   (s_tag),
      .m_valid (gold_valid),
      .m_result(gold_result),
      .m_sat   (gold_sat),
      .m_tag   (gold_tag)
  );

  tri_vec_mul_mutant u_gate (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (s_valid),
      .s_funct6(s_funct6),
      .s_funct3(s_funct3),
      .s_sew   (s_sew),
      .s_vxrm  (s_vxrm),
      .s_vs2   (s_vs2),
      .s_vs1   (s_vs1),
      .s_vd    (s_vd),
      .s_active(s_active),
      .s_tag   (s_tag),
      .m_valid (gate_valid),
      .m_result(gate_result),
      .m_sat   (gate_sat),
      .m_tag   (gate_tag)
  );

  logic init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;

  // Results are compared only with m_valid, the only time the sequencer takes them
  always @(*) begin
    if (init_reg) assume (!rst_n);
    if (!init_reg) begin
      assert (gold_valid == gate_valid);
      if (gold_valid) assert (gold_result == gate_result && gold_sat == gate_sat && gold_tag == gate_tag);
    end
  end
endmodule
