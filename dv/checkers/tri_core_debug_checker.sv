`include "tri_defs.vh"

module tri_core_debug_checker (
    input logic       clk,
    input logic       rst_n,
    // link
    input logic       dbg_halted,
    input logic       dbg_running,
    input logic       dbg_stopped,
    input logic       dbg_resume_ack,
    input logic       dbg_done_valid,
    input logic       dbg_fetch_valid,
    input logic       dbg_cmd_start,
    // requests
    input logic       m_fetch_req_valid,
    input logic       m_data_req_valid,
    input logic       m_vec_req_valid,
    input logic       buserr_valid,
    // state behind the halt
    input logic [1:0] slot_busy,
    input logic       fetch_idle,
    input logic       vmem_empty,
    input logic       m_valid,
    input logic       w_valid,
    input logic       debug_mode,
    input logic       debug_kill,
    input logic       e_fire,
    input logic       e_trap,
    input logic       trace_valid
);

  wire halted_idle = dbg_halted && !dbg_running;

  // A HALTED HART IS QUIET
  a_halted_no_data_request :
  assert property (@(posedge clk) disable iff (!rst_n) halted_idle |-> !m_data_req_valid);

  a_halted_no_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
                   halted_idle |-> !m_fetch_req_valid && !dbg_fetch_valid);

  a_halted_nothing_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
                   halted_idle |-> slot_busy == 2'b00 && fetch_idle && vmem_empty && !m_valid &&
                   !w_valid && !m_vec_req_valid);

  a_halted_in_debug_mode :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_halted |-> debug_mode);

  // FETCH PATHS
  a_no_tile_fetch_in_debug_mode :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_halted |-> !m_fetch_req_valid);

  a_debug_fetch_only_running :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_fetch_valid |-> dbg_running);

  // COMMANDS
  a_done_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_done_valid |-> dbg_running);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_done_valid |=> !dbg_done_valid);

  a_running_is_halted :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_running |-> dbg_halted || dbg_stopped);

  a_program_not_traced :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_halted |-> !trace_valid);

  a_program_errors_not_reported :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_running |-> !buserr_valid);

  a_start_only_halted :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_cmd_start |-> halted_idle);

  // RESUME AND STOP
  a_resume_ack_ends_halt :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dbg_resume_ack |-> !dbg_halted && $past(dbg_halted));

  a_resume_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_resume_ack |=> !dbg_resume_ack);

  a_stopped_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_stopped |=> dbg_stopped);

  a_stopped_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dbg_stopped |-> !m_data_req_valid && !m_fetch_req_valid && !dbg_fetch_valid &&
                   slot_busy == 2'b00 && fetch_idle && vmem_empty && !dbg_halted);

  // EXECUTE
  a_kill_no_fire :
  assert property (@(posedge clk) disable iff (!rst_n) debug_kill |-> !e_fire && !e_trap);

endmodule

bind tri_core tri_core_debug_checker u_core_debug_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .dbg_halted       (dbg_halted),
    .dbg_running      (dbg_running),
    .dbg_stopped      (dbg_stopped),
    .dbg_resume_ack   (dbg_resume_ack),
    .dbg_done_valid   (dbg_done_valid),
    .dbg_fetch_valid  (dbg_fetch_valid),
    .dbg_cmd_start    (dbg_cmd_start),
    .m_fetch_req_valid(m_fetch_req_valid),
    .m_data_req_valid (m_data_req_valid),
    .m_vec_req_valid  (m_vec_req_valid),
    .buserr_valid     (buserr_valid),
    .slot_busy        (slot_busy),
    .fetch_idle       (fetch_idle),
    .vmem_empty       (vmem_empty),
    .m_valid          (m_valid),
    .w_valid          (w_valid),
    .debug_mode       (debug_mode),
    .debug_kill       (debug_kill),
    .e_fire           (e_fire),
    .e_trap           (e_trap),
    .trace_valid      (trace_valid)
);

// COVER POINTS
module tri_core_debug_cover (
    input logic clk,
    input logic rst_n,
    input logic halt_entry,
    input logic step_entry,
    input logic ebreak_entry,
    input logic trigger_entry,
    input logic entry_held,
    input logic entry_drain,
    input logic program_error,
    input logic program_abort,
    input logic stop_running
);

  c_debug_halt_entry :
  cover property (@(posedge clk) disable iff (!rst_n) halt_entry);

  c_debug_step_entry :
  cover property (@(posedge clk) disable iff (!rst_n) step_entry);

  c_debug_ebreak_entry :
  cover property (@(posedge clk) disable iff (!rst_n) ebreak_entry);

  c_debug_trigger_entry :
  cover property (@(posedge clk) disable iff (!rst_n) trigger_entry);

  c_debug_entry_held :
  cover property (@(posedge clk) disable iff (!rst_n) entry_held);

  c_debug_entry_drain :
  cover property (@(posedge clk) disable iff (!rst_n) entry_drain);

  c_debug_program_error :
  cover property (@(posedge clk) disable iff (!rst_n) program_error);

  c_debug_program_abort :
  cover property (@(posedge clk) disable iff (!rst_n) program_abort);

  c_debug_stop_running :
  cover property (@(posedge clk) disable iff (!rst_n) stop_running);

endmodule

bind tri_core tri_core_debug_cover u_debug_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .halt_entry   (u_debug.enter_now && u_debug.enter_cause == `TRI_DBG_CAUSE_HALTREQ),
    .step_entry   (u_debug.enter_now && u_debug.enter_cause == `TRI_DBG_CAUSE_STEP),
    .ebreak_entry (u_debug.enter_now && u_debug.enter_cause == `TRI_DBG_CAUSE_EBREAK),
    .trigger_entry(u_debug.trigger_taken),
    .entry_held   (debug_hold),
    .entry_drain  (u_debug.state_reg == 3'd1 && !slots_empty),
    .program_error(program_running && (lsu_debug_error || vec_error)),
    .program_abort(u_debug.end_flush && u_debug.abort_reg),
    .stop_running (u_debug.end_flush && u_debug.stop_reg)
);

// HALTED HART REQUESTS
// Debug mode fetches over the debug link only, and a halted hart without a program issues
// nothing and has nothing outstanding.
module tri_core_halt_checker (
    input logic clk,
    input logic rst_n,
    input logic dbg_halted,
    input logic dbg_running,
    input logic dbg_fetch_valid,
    input logic m_fetch_req_valid,
    input logic m_data_req_valid,
    input logic m_vec_req_valid,
    input logic [1:0] slot_busy,
    input logic fetch_idle,
    input logic vmem_empty
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire halted_idle = dbg_halted && !dbg_running;

  a_debug_fetch_on_link :
  assert property (dbg_halted |-> !m_fetch_req_valid);

  a_halted_idle_no_request :
  assert property (halted_idle |-> !m_data_req_valid && !m_vec_req_valid && !dbg_fetch_valid);

  a_halted_idle_drained :
  assert property (halted_idle |-> slot_busy == 2'b00 && fetch_idle && vmem_empty);

endmodule

bind tri_core tri_core_halt_checker u_core_halt_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .dbg_halted       (dbg_halted),
    .dbg_running      (dbg_running),
    .dbg_fetch_valid  (dbg_fetch_valid),
    .m_fetch_req_valid(m_fetch_req_valid),
    .m_data_req_valid (m_data_req_valid),
    .m_vec_req_valid  (m_vec_req_valid),
    .slot_busy        (slot_busy),
    .fetch_idle       (fetch_idle),
    .vmem_empty       (vmem_empty)
);
