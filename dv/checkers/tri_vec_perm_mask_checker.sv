// Pipeline rules of tri_vec_perm_mask: every result belongs to an operand taken three cycles earlier.
module tri_vec_perm_mask_checker (
    input logic clk,
    input logic rst_n,
    input logic s_valid,
    input logic m_valid
);

  localparam int LATENCY = 3;

  // ONE RESULT PER OPERAND
  a_result_follows :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> ##LATENCY m_valid);

  // A reset in the pipeline drops its operands, so a result needs reset released throughout.
  a_no_stray_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid |-> $past(s_valid, LATENCY) && $past(rst_n, 1) && $past(rst_n, 2) && $past(rst_n, 3));

endmodule

bind tri_vec_perm_mask tri_vec_perm_mask_checker u_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .m_valid(m_valid)
);
