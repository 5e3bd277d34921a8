// Cover points of the debug logic: errors, halt causes, steps, triggers, resets and aborts.
`include "tri_defs.vh"

module tri_dbg_cover (
    input logic clk,
    input logic rst_n,
    input logic deactivate_write,
    input logic cmd_busy,
    input logic seq_start,
    input logic sba_busy,
    input logic reset_halt_set,
    input logic reset_halt_clear
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // DMACTIVE AND DEBUG RESET
  c_dbg_deactivate_busy :
  cover property (deactivate_write && cmd_busy);

  c_dbg_deactivate_bus :
  cover property (deactivate_write && sba_busy);

  c_dbg_reset_busy :
  cover property (seq_start && cmd_busy);

  // HALT-ON-RESET FLAGS
  c_dbg_reset_halt_set :
  cover property (reset_halt_set);

  c_dbg_reset_halt_clear :
  cover property (reset_halt_clear);

endmodule

bind tri_dbg tri_dbg_cover u_tri_dbg_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .deactivate_write(deactivate_write),
    .cmd_busy        (cmd_busy),
    .seq_start       (seq_start),
    .sba_busy        (sba_busy),
    .reset_halt_set  (control_live && write_value[DMC_SETRESETHALTREQ]),
    .reset_halt_clear(control_live && !write_value[DMC_SETRESETHALTREQ] &&
                      write_value[DMC_CLRRESETHALTREQ])
);

// Every cmderr value the module raises, each from its own cause.
module tri_dbg_cmd_cover (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] cmderr_reg,
    input logic [2:0] cmderr_next,
    input logic       clear,
    input logic       finish,
    input logic       stop_request,
    input logic       exec_request
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire raise = (cmderr_reg == 3'd0) && !clear;

  c_dbg_cmderr_busy :
  cover property (raise && cmderr_next == 3'd1);

  c_dbg_cmderr_not_supported :
  cover property (raise && cmderr_next == 3'd2);

  c_dbg_cmderr_exception :
  cover property (raise && cmderr_next == 3'd3);

  c_dbg_cmderr_halt_resume :
  cover property (raise && cmderr_next == 3'd4 && exec_request);

  c_dbg_cmderr_reset_stop :
  cover property (raise && cmderr_next == 3'd4 && finish && stop_request);

endmodule

bind tri_dbg_cmd tri_dbg_cmd_cover u_tri_dbg_cmd_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .cmderr_reg  (cmderr_reg),
    .cmderr_next (cmderr_next),
    .clear       (clear),
    .finish      (finish),
    .stop_request(stop_request),
    .exec_request(exec_request)
);

// Every sberror value the module raises, and sbbusyerror.
module tri_dbg_sba_cover (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] error_reg,
    input logic [2:0] error_next,
    input logic       clear,
    input logic       busy_error,
    input logic       busyerror_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire raise = (error_reg == 3'd0) && !clear;

  c_dbg_sberror_address :
  cover property (raise && error_next == 3'd2);

  c_dbg_sberror_alignment :
  cover property (raise && error_next == 3'd3);

  c_dbg_sberror_size :
  cover property (raise && error_next == 3'd4);

  c_dbg_sberror_other :
  cover property (raise && error_next == 3'd7);

  c_dbg_sbbusyerror :
  cover property (busy_error && !busyerror_reg);

endmodule

bind tri_dbg_sba tri_dbg_sba_cover u_tri_dbg_sba_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .error_reg    (error_reg),
    .error_next   (error_next),
    .clear        (clear),
    .busy_error   (busy_error),
    .busyerror_reg(busyerror_reg)
);

// Halt causes without an instruction, steps over each kind of instruction, and stops that meet
// outstanding requests.
module tri_core_debug_more_cover (
    input logic clk,
    input logic rst_n,
    input logic reset_entry,
    input logic idle_entry,
    input logic step_leave,
    input logic stepie,
    input logic leave_fire,
    input logic leave_trap,
    input logic leave_interrupt,
    input logic remote_load,
    input logic taken_branch,
    input logic amo,
    input logic ecall,
    input logic vector_load,
    input logic wfi,
    input logic irq_pending,
    input logic stop_pending,
    input logic program_state,
    input logic scalar_outstanding,
    input logic vector_outstanding
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // HALT CAUSES WITHOUT AN INSTRUCTION
  c_debug_reset_entry :
  cover property (reset_entry);

  c_debug_idle_entry :
  cover property (idle_entry);

  // ONE STEP OVER EACH KIND
  c_debug_step_remote_load :
  cover property (step_leave && leave_fire && remote_load);

  c_debug_step_taken_branch :
  cover property (step_leave && leave_fire && taken_branch);

  c_debug_step_amo :
  cover property (step_leave && leave_fire && amo);

  c_debug_step_ecall :
  cover property (step_leave && leave_trap && ecall);

  c_debug_step_vector_load :
  cover property (step_leave && leave_fire && vector_load);

  c_debug_step_wfi :
  cover property (step_leave && leave_fire && wfi);

  c_debug_step_irq_masked :
  cover property (step_leave && leave_fire && irq_pending && !stepie);

  c_debug_step_irq_taken :
  cover property (step_leave && leave_trap && leave_interrupt && stepie);

  // DEBUG RESET WITH REQUESTS IN FLIGHT
  c_debug_stop_scalar_outstanding :
  cover property (stop_pending && !program_state && scalar_outstanding);

  c_debug_stop_program_outstanding :
  cover property (stop_pending && program_state && scalar_outstanding);

  c_debug_stop_vector_outstanding :
  cover property (stop_pending && vector_outstanding);

endmodule

bind tri_core tri_core_debug_more_cover u_debug_more_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .reset_entry       (u_debug.enter_reset),
    .idle_entry        (u_debug.enter_idle),
    .step_leave        (u_debug.stepping_reg && !u_debug.step_done_reg && !debug_kill),
    .stepie            (u_debug.stepie_reg),
    .leave_fire        (e_fire),
    .leave_trap        (e_trap),
    .leave_interrupt   (e_interrupt),
    .remote_load       (e_is_load && e_mem_dest == `TRI_DEST_REMOTE),
    .taken_branch      (e_is_branch && branch_taken),
    .amo               (e_is_amo),
    .ecall             (e_exc && (e_exc_code == EXC_ECALL_M || e_exc_code == EXC_ECALL_U)),
    .vector_load       (e_is_vmem && !e_vmem_store),
    .wfi               (e_is_wfi),
    .irq_pending       (irq_pending),
    .stop_pending      (u_debug.stop_reg && !u_debug.stopped_reg),
    .program_state     (u_debug.program_running),
    .scalar_outstanding(slot_busy != 2'b00),
    .vector_outstanding(!vmem_empty)
);

// Every match type in a firing trigger or chain.
module tri_core_trig_cover #(
    parameter int TRIGGERS = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  match_valid,
    input logic [  TRIGGERS-1:0] match_hit,
    input logic [2*TRIGGERS-1:0] match_type_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [3:0] types_hit;
  always_comb begin
    types_hit = 4'd0;
    for (int i = 0; i < TRIGGERS; i++) if (match_hit[i]) types_hit[match_type_reg[2*i+:2]] = 1'b1;
  end

  c_trig_match_equal :
  cover property (match_valid && types_hit[0]);

  c_trig_match_napot :
  cover property (match_valid && types_hit[1]);

  c_trig_match_greater_equal :
  cover property (match_valid && types_hit[2]);

  c_trig_match_less_than :
  cover property (match_valid && types_hit[3]);

endmodule

bind tri_core_trig tri_core_trig_cover #(
    .TRIGGERS(`TRI_NUM_TRIGGERS)
) u_tri_core_trig_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .match_valid   (match_valid),
    .match_hit     (match_hit),
    .match_type_reg(match_type_reg)
);
