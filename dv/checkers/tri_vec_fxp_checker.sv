// Bound assertions on the single-cycle latency of tri_vec_fxp.
module tri_vec_fxp_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       s_valid,
    input logic [7:0] s_tag,
    input logic       m_valid,
    input logic       m_sat,
    input logic [7:0] m_tag
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_result_next_cycle :
  assert property (s_valid |=> m_valid && m_tag == $past(s_tag));

  a_no_result_without_request :
  assert property (!s_valid |=> !m_valid);

  a_sat_only_valid :
  assert property (!m_valid |-> !m_sat);

endmodule

bind tri_vec_fxp tri_vec_fxp_checker u_tri_vec_fxp_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_tag  (s_tag),
    .m_valid(m_valid),
    .m_sat  (m_sat),
    .m_tag  (m_tag)
);

// COVER POINTS
module tri_vec_fxp_cover (
    input logic clk,
    input logic rst_n,
    input logic saturated
);

  c_vec_fxp_sat :
  cover property (@(posedge clk) disable iff (!rst_n) saturated);

endmodule

bind tri_vec_fxp tri_vec_fxp_cover u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .saturated(m_valid && m_sat)
);
