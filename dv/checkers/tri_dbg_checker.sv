// Bound assertions on the debug module: debug reset, resumes, commands, fetches and bus accesses.
`include "tri_defs.vh"

module tri_dbg_checker #(
    parameter int RESET_CYCLES = 16
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] m_dbg_halt_req,
    input logic [15:0] m_dbg_resume_req,
    input logic        m_dbg_stop,
    input logic        m_dbg_hart_reset,
    input logic        m_dbg_cache_inval,
    input logic [ 3:0] m_dbg_cmd_start,
    input logic        m_sba_aw_valid,
    input logic        m_sba_aw_ready,
    input logic [15:0] halted_in_reg,
    input logic [15:0] stopped_in_reg,
    input logic [15:0] command_hart,
    input logic [15:0] haltreq_reg,
    input logic        unavailable,
    input logic [15:0] halted_view,
    input logic [15:0] running_view
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // DEBUG RESET
  a_reset_after_stopped :
  assert property ($rose(m_dbg_hart_reset) |-> $past(&stopped_in_reg));

  a_reset_under_stop :
  assert property (m_dbg_hart_reset |-> m_dbg_stop);

  a_reset_minimum :
  assert property ($rose(m_dbg_hart_reset) |-> m_dbg_hart_reset [* RESET_CYCLES]);

  a_release_together :
  assert property ($fell(m_dbg_stop) |-> $fell(m_dbg_hart_reset));

  a_sequence_pending :
  assert property ((m_dbg_stop || m_dbg_hart_reset) |-> unavailable);

  a_unavailable_view :
  assert property (unavailable |-> (halted_view == 16'd0) && (running_view == 16'd0));

  a_view_exclusive :
  assert property ((halted_view & running_view) == 16'd0);

  a_no_start_under_stop :
  assert property ((m_dbg_cmd_start != 4'd0) |-> !m_dbg_stop);

  // RESUMES
  a_resume_halted :
  assert property ((m_dbg_resume_req & ~$past(halted_in_reg)) == 16'd0);

  a_resume_no_command :
  assert property ((m_dbg_resume_req & $past(command_hart)) == 16'd0);

  a_halt_level :
  assert property (m_dbg_halt_req == haltreq_reg);

  // A resume that follows a completed bus write handshake carries the invalidation
  logic written;
  always_ff @(posedge clk) begin
    if (!rst_n || m_dbg_cache_inval) written <= 1'b0;
    if (rst_n && m_sba_aw_valid && m_sba_aw_ready) written <= 1'b1;
  end

  a_inval_before_resume :
  assert property ((m_dbg_resume_req != 16'd0) |-> (!written || m_dbg_cache_inval));

endmodule

bind tri_dbg tri_dbg_checker #(
    .RESET_CYCLES(`TRI_DBG_RESET_CYCLES)
) u_tri_dbg_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .m_dbg_halt_req   (m_dbg_halt_req),
    .m_dbg_resume_req (m_dbg_resume_req),
    .m_dbg_stop       (m_dbg_stop),
    .m_dbg_hart_reset (m_dbg_hart_reset),
    .m_dbg_cache_inval(m_dbg_cache_inval),
    .m_dbg_cmd_start  (m_dbg_cmd_start),
    .m_sba_aw_valid   (m_sba_aw_valid),
    .m_sba_aw_ready   (m_sba_aw_ready),
    .halted_in_reg    (halted_in_reg),
    .stopped_in_reg   (stopped_in_reg),
    .command_hart     (command_hart),
    .haltreq_reg      (haltreq_reg),
    .unavailable      (unavailable),
    .halted_view      (halted_view),
    .running_view     (running_view)
);

// Commands: one in flight, one start and one end per accepted command, fetch answers on time.
module tri_dbg_cmd_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         accept,
    input logic         cancel,
    input logic         finish,
    input logic         launch,
    input logic         busy_reg,
    input logic         running_reg,
    input logic [  3:0] hart_reg,
    input logic [  2:0] cmderr_reg,
    input logic [  3:0] fetch_valid,
    input logic [  7:0] fetch_core,
    input logic [  3:0] done_valid,
    input logic [  3:0] m_dbg_cmd_start,
    input logic [  3:0] m_dbg_cmd_abort,
    input logic [  1:0] m_dbg_cmd_core,
    input logic [  3:0] m_dbg_fetch_valid,
    input logic [  1:0] m_dbg_fetch_core
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire [1:0] tile = hart_reg[3:2];
  wire [1:0] core = hart_reg[1:0];
  wire request = running_reg && fetch_valid[tile] && (fetch_core[tile*2+:2] == core);

  // ONE COMMAND AT A TIME
  a_accept_idle :
  assert property (accept |-> !busy_reg);

  a_accept_busy :
  assert property (accept |=> busy_reg);

  a_end_while_busy :
  assert property ((cancel || finish) |-> busy_reg && !accept);

  a_busy_falls_at_end :
  assert property ($fell(busy_reg) |-> $past(cancel || finish));

  a_end_drops_busy :
  assert property ((cancel || finish) |=> !busy_reg);

  a_launch_starts :
  assert property (launch |=> m_dbg_cmd_start != 4'd0);

  a_running_in_busy :
  assert property (running_reg |-> busy_reg);

  // Exactly one start per command that is not cancelled
  logic started;
  always_ff @(posedge clk) begin
    if (!rst_n || !busy_reg) started <= 1'b0;
    else if (m_dbg_cmd_start != 4'd0) started <= 1'b1;
  end

  a_start_onehot :
  assert property ($onehot0(m_dbg_cmd_start));

  a_one_start :
  assert property ((m_dbg_cmd_start != 4'd0) |-> !started && busy_reg);

  a_start_tile :
  assert property ((m_dbg_cmd_start != 4'd0) |-> m_dbg_cmd_start[tile] && (m_dbg_cmd_core == core));

  a_finish_after_start :
  assert property (finish |-> started || (m_dbg_cmd_start != 4'd0));

  a_abort_running :
  assert property ((m_dbg_cmd_abort != 4'd0) |-> $past(running_reg) && m_dbg_cmd_abort[tile] &&
                   (m_dbg_cmd_core == core) && (m_dbg_cmd_start == 4'd0));

  // FETCHES
  // Only a request of the running hart is answered, always in the next cycle
  a_fetch_answer :
  assert property ((m_dbg_fetch_valid != 4'd0) |-> $past(request) && m_dbg_fetch_valid[$past(tile)] &&
                   $onehot(m_dbg_fetch_valid) && (m_dbg_fetch_core == $past(core)));

  a_fetch_answered :
  assert property (request |=> m_dbg_fetch_valid != 4'd0);

  // CMDERR
  // A set cmderr only loses bits through a write of 1 or a reset of the registers
  a_cmderr_sticky :
  assert property (($past(cmderr_reg) != 3'd0) |-> ((cmderr_reg & ~$past(cmderr_reg)) == 3'd0));

  // COVER POINTS
  c_dbg_cancel :
  cover property (cancel);

  c_dbg_abort :
  cover property (m_dbg_cmd_abort != 4'd0);

  c_dbg_stray_done :
  cover property (running_reg && (done_valid != 4'd0) && !finish);

  c_dbg_busy_error :
  cover property (busy_reg && cmderr_reg == 3'd1);

endmodule

bind tri_dbg_cmd tri_dbg_cmd_checker u_tri_dbg_cmd_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .accept           (accept),
    .cancel           (cancel),
    .finish           (finish),
    .launch           (launch),
    .busy_reg         (busy_reg),
    .running_reg      (running_reg),
    .hart_reg         (hart_reg),
    .cmderr_reg       (cmderr_reg),
    .fetch_valid      (fetch_valid),
    .fetch_core       (fetch_core),
    .done_valid       (done_valid),
    .m_dbg_cmd_start  (m_dbg_cmd_start),
    .m_dbg_cmd_abort  (m_dbg_cmd_abort),
    .m_dbg_cmd_core   (m_dbg_cmd_core),
    .m_dbg_fetch_valid(m_dbg_fetch_valid),
    .m_dbg_fetch_core (m_dbg_fetch_core)
);

// System bus: one access outstanding, stable requests, lanes and responses.
module tri_dbg_sba_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         busy_reg,
    input logic         m_sba_ar_valid,
    input logic         m_sba_ar_ready,
    input logic [ 31:0] m_sba_ar_addr,
    input logic [  2:0] m_sba_ar_size,
    input logic         s_sba_r_valid,
    input logic         m_sba_aw_valid,
    input logic         m_sba_aw_ready,
    input logic [ 31:0] m_sba_aw_addr,
    input logic [  2:0] m_sba_aw_size,
    input logic [127:0] m_sba_w_data,
    input logic [ 15:0] m_sba_w_strb,
    input logic         s_sba_b_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire ar_taken = m_sba_ar_valid && m_sba_ar_ready;
  wire aw_taken = m_sba_aw_valid && m_sba_aw_ready;

  logic read_open;
  logic write_open;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open  <= 1'b0;
      write_open <= 1'b0;
    end else begin
      if (ar_taken) read_open <= 1'b1;
      else if (s_sba_r_valid) read_open <= 1'b0;
      if (aw_taken) write_open <= 1'b1;
      else if (s_sba_b_valid) write_open <= 1'b0;
    end
  end

  // ONE ACCESS
  a_one_request :
  assert property (!(m_sba_ar_valid && m_sba_aw_valid));

  a_one_outstanding :
  assert property ((m_sba_ar_valid || m_sba_aw_valid) |-> !read_open && !write_open);

  a_busy_covers :
  assert property ((m_sba_ar_valid || m_sba_aw_valid || read_open || write_open) |-> busy_reg);

  a_read_response :
  assert property (s_sba_r_valid |-> read_open);

  a_write_response :
  assert property (s_sba_b_valid |-> write_open);

  // HANDSHAKES
  a_ar_stable :
  assert property (m_sba_ar_valid && !m_sba_ar_ready |=>
                   m_sba_ar_valid && $stable(m_sba_ar_addr) && $stable(m_sba_ar_size));

  a_aw_stable :
  assert property (m_sba_aw_valid && !m_sba_aw_ready |=>
                   m_sba_aw_valid && $stable(m_sba_aw_addr) && $stable(m_sba_aw_size) &&
                   $stable(m_sba_w_data) && $stable(m_sba_w_strb));

  // SIZES AND LANES
  a_ar_aligned :
  assert property (m_sba_ar_valid |-> (m_sba_ar_size <= 3'd2) &&
                   ((m_sba_ar_addr & ((32'd1 << m_sba_ar_size) - 32'd1)) == 32'd0));

  a_aw_aligned :
  assert property (m_sba_aw_valid |-> (m_sba_aw_size <= 3'd2) &&
                   ((m_sba_aw_addr & ((32'd1 << m_sba_aw_size) - 32'd1)) == 32'd0));

  a_w_strobes :
  assert property (m_sba_aw_valid |->
                   m_sba_w_strb == (16'((32'd1 << (32'd1 << m_sba_aw_size)) - 32'd1) << m_sba_aw_addr[3:0]));

  // COVER POINTS
  c_dbg_sba_read :
  cover property (s_sba_r_valid);

  c_dbg_sba_write :
  cover property (s_sba_b_valid);

endmodule

bind tri_dbg_sba tri_dbg_sba_checker u_tri_dbg_sba_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .busy_reg      (busy_reg),
    .m_sba_ar_valid(m_sba_ar_valid),
    .m_sba_ar_ready(m_sba_ar_ready),
    .m_sba_ar_addr (m_sba_ar_addr),
    .m_sba_ar_size (m_sba_ar_size),
    .s_sba_r_valid (s_sba_r_valid),
    .m_sba_aw_valid(m_sba_aw_valid),
    .m_sba_aw_ready(m_sba_aw_ready),
    .m_sba_aw_addr (m_sba_aw_addr),
    .m_sba_aw_size (m_sba_aw_size),
    .m_sba_w_data  (m_sba_w_data),
    .m_sba_w_strb  (m_sba_w_strb),
    .s_sba_b_valid (s_sba_b_valid)
);
