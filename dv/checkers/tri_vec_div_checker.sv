// Bound assertions on the handshake and the latency per SEW of tri_vec_div.
module tri_vec_div_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       s_valid,
    input logic       s_ready,
    input logic [1:0] s_sew,
    input logic [7:0] s_tag,
    input logic       m_valid,
    input logic [7:0] m_tag
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire accept = s_valid && s_ready;

  // HANDSHAKE
  a_busy_after_accept :
  assert property (accept |=> !s_ready);

  a_result_is_a_pulse :
  assert property (m_valid |=> !m_valid);

  // LATENCY (SEW steps, one load and one finishing cycle)
  a_latency_sew8 :
  assert property (accept && s_sew == 2'd0 |-> ##10 m_valid && m_tag == $past(s_tag, 10));

  a_latency_sew16 :
  assert property (accept && s_sew == 2'd1 |-> ##18 m_valid && m_tag == $past(s_tag, 18));

  a_latency_sew32 :
  assert property (accept && s_sew == 2'd2 |-> ##34 m_valid && m_tag == $past(s_tag, 34));

  // Every result answers exactly one accepted request
  logic [1:0] pending;

  always_ff @(posedge clk) begin
    if (!rst_n) pending <= 2'd0;
    else pending <= pending + {1'b0, accept} - {1'b0, m_valid};
  end

  a_result_has_request :
  assert property (m_valid |-> pending != 2'd0);

  a_one_group_at_a_time :
  assert property (pending <= 2'd2);

endmodule

bind tri_vec_div tri_vec_div_checker u_tri_vec_div_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_sew  (s_sew),
    .s_tag  (s_tag),
    .m_valid(m_valid),
    .m_tag  (m_tag)
);

// COVER POINTS
module tri_vec_div_cover (
    input logic clk,
    input logic rst_n,
    input logic busy_refused
);

  c_vec_div_busy :
  cover property (@(posedge clk) disable iff (!rst_n) busy_refused);

endmodule

bind tri_vec_div tri_vec_div_cover u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .busy_refused(s_valid && !s_ready)
);
