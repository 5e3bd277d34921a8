// Bound assertions on the fixed latency and saturation flags of tri_vec_mul.
module tri_vec_mul_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       s_valid,
    input logic [3:0] s_active,
    input logic [7:0] s_tag,
    input logic       m_valid,
    input logic [3:0] m_sat,
    input logic [7:0] m_tag
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // LATENCY
  a_result_after_three :
  assert property (s_valid |-> ##3 m_valid && m_tag == $past(s_tag, 3));

  a_no_result_without_request :
  assert property (!s_valid |-> ##3 !m_valid);

  // SATURATION
  a_sat_only_active :
  assert property (s_valid |-> ##3 (m_sat & ~$past(s_active, 3)) == 4'd0);

  a_sat_only_valid :
  assert property (!m_valid |-> m_sat == 4'd0);

endmodule

bind tri_vec_mul tri_vec_mul_checker u_tri_vec_mul_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .s_valid (s_valid),
    .s_active(s_active),
    .s_tag   (s_tag),
    .m_valid (m_valid),
    .m_sat   (m_sat),
    .m_tag   (m_tag)
);

// COVER POINTS
module tri_vec_mul_cover (
    input logic clk,
    input logic rst_n,
    input logic saturated
);

  c_vec_mul_sat :
  cover property (@(posedge clk) disable iff (!rst_n) saturated);

endmodule

bind tri_vec_mul tri_vec_mul_cover u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .saturated(m_valid && (|m_sat))
);
