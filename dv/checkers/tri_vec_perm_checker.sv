// Handshake rules of tri_vec_perm toward the register file and the sequencer.
module tri_vec_perm_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         s_ready,
    input logic         m_rd_valid,
    input logic         s_rd_grant,
    input logic [  4:0] m_rd_reg,
    input logic         m_wr_valid,
    input logic         s_wr_grant,
    input logic [  4:0] m_wr_reg,
    input logic [127:0] m_wr_data,
    input logic [ 15:0] m_wr_be,
    input logic         m_scalar_valid,
    input logic         m_done
);

  // REQUESTS HOLD UNTIL GRANTED
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_rd_valid && !s_rd_grant |=> m_rd_valid && m_rd_reg == $past(
      m_rd_reg
  ));

  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_wr_valid && !s_wr_grant |=> m_wr_valid && m_wr_reg == $past(
      m_wr_reg
  ) && m_wr_be == $past(
      m_wr_be
  ) && m_wr_data == $past(
      m_wr_data
  ));

  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_wr_valid |-> !$isunknown(
      {m_wr_reg, m_wr_be}
  ));

  // ONE INSTRUCTION AT A TIME
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_ready |-> !m_rd_valid && !m_wr_valid && !m_done);

  a_scalar_at_done :
  assert property (@(posedge clk) disable iff (!rst_n) m_scalar_valid |-> m_done);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) m_done |=> !m_done);

  a_done_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) m_done |-> !m_wr_valid && !m_rd_valid);

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_ready, m_rd_valid, m_wr_valid, m_done}
  ));

endmodule

bind tri_vec_perm tri_vec_perm_checker u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_ready       (s_ready),
    .m_rd_valid    (m_rd_valid),
    .s_rd_grant    (s_rd_grant),
    .m_rd_reg      (m_rd_reg),
    .m_wr_valid    (m_wr_valid),
    .s_wr_grant    (s_wr_grant),
    .m_wr_reg      (m_wr_reg),
    .m_wr_data     (m_wr_data),
    .m_wr_be       (m_wr_be),
    .m_scalar_valid(m_scalar_valid),
    .m_done        (m_done)
);
