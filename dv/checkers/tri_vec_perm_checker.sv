// Handshake rules of tri_vec_perm toward the register file and the sequencer.
module tri_vec_perm_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         s_ready,
    input logic         m_rd_valid,
    input logic         s_rd_grant,
    input logic [  4:0] m_rd_reg,
    input logic         m_rd_last,
    input logic         is_gather,
    input logic [  2:0] phase_reg,
    input logic         index_read,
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

  // LAST READS
  // A register released by a last read is never read again by the same instruction, and a
  // gather never releases its data source group before done.
  logic [31:0] released;

  always_ff @(posedge clk) begin
    if (!rst_n || s_ready) begin
      released <= '0;
    end else if (m_rd_valid && s_rd_grant && m_rd_last) begin
      released[m_rd_reg] <= 1'b1;
    end
  end

  a_no_read_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_rd_valid && s_rd_grant |-> !released[m_rd_reg]);

  a_gather_holds_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_rd_valid && is_gather && !index_read && phase_reg == 3'd1 |-> !m_rd_last);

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
    .m_rd_last     (m_rd_last),
    .is_gather     (is_gather),
    .phase_reg     (phase_reg),
    .index_read    (index_read),
    .m_wr_valid    (m_wr_valid),
    .s_wr_grant    (s_wr_grant),
    .m_wr_reg      (m_wr_reg),
    .m_wr_data     (m_wr_data),
    .m_wr_be       (m_wr_be),
    .m_scalar_valid(m_scalar_valid),
    .m_done        (m_done)
);
