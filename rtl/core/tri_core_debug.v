// Debug mode of the hart: debug CSRs, halt, resume, step, command programs and stop.
`include "tri_defs.vh"

module tri_core_debug #(
    parameter [31:0] WINDOW_BASE = `TRI_WINDOW_BASE_DEFAULT
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:1] boot_addr,
    // link to the debug module
    input  wire        dbg_halt_req,
    input  wire        dbg_resume_req,
    input  wire        dbg_reset_halt,
    input  wire        dbg_stop,
    input  wire        dbg_cmd_start,
    input  wire        dbg_cmd_abort,
    input  wire [31:0] dbg_cmd_data0,
    input  wire [31:0] dbg_cmd_data1,
    output wire        dbg_halted,
    output wire        dbg_running,
    output wire        dbg_stopped,
    output wire        dbg_resume_ack,
    output wire        dbg_done_valid,
    output wire        dbg_done_exception,
    output wire [31:0] dbg_done_data0,
    output wire [31:0] dbg_done_data1,
    // CSR legality for the instruction in decode
    input  wire [11:0] check_addr,
    output wire        check_hit,
    // CSR access from execute
    input  wire        access_valid,
    input  wire [11:0] access_addr,
    input  wire [ 1:0] access_op,
    input  wire        access_write,
    input  wire [31:0] access_wdata,
    output reg  [31:0] access_rdata,
    // a CSR value moved into ddata0, and ddata0 for the move the other way
    input  wire        move_valid,
    input  wire [31:0] move_data,
    output wire [31:0] ddata0,
    // instruction in execute
    input  wire        e_valid,
    input  wire [31:1] e_pc,
    input  wire        e_exc,
    input  wire        e_ebreak,
    input  wire        e_trigger,
    input  wire        e_wfi,
    input  wire        e_leave,
    input  wire        machine,
    input  wire        request_held,
    input  wire        vmem_unclean,
    input  wire        vmem_fault,
    // error response to a request of a command program
    input  wire        access_error,
    // no instruction or request older than the halt is left
    input  wire        quiet,
    input  wire        fetch_started,
    // pipeline control
    output wire        debug_mode,
    output wire        program_running,
    output wire        kill,
    output wire        hold,
    output wire        trap_enable,
    output wire        irq_enable,
    output wire        break_pending,
    output wire        wfi_noop,
    output wire        fault_drop,
    output wire        trigger_taken,
    // privilege
    output wire        mprven,
    output wire        mode_write,
    output wire        mode_machine,
    // fetch control
    output wire        boot_block,
    output wire        fetch_start,
    output wire        fetch_start_debug,
    output wire [31:0] fetch_start_pc,
    output wire        fetch_debug
);

  // STATES
  localparam [2:0] STATE_RUN = 3'd0;
  localparam [2:0] STATE_ENTER = 3'd1;
  localparam [2:0] STATE_HALTED = 3'd2;
  localparam [2:0] STATE_PROGRAM = 3'd3;
  localparam [2:0] STATE_DRAIN = 3'd4;
  localparam [2:0] STATE_STOPPING = 3'd5;
  localparam [2:0] STATE_STOPPED = 3'd6;

  // CSR OPERATIONS (funct3[1:0])
  localparam [1:0] OP_WRITE = 2'b01;
  localparam [1:0] OP_SET = 2'b10;

  // DCSR FIELDS
  localparam [3:0] DEBUGVER = 4'd4;
  localparam integer DCSR_DEBUGVER = 28;
  localparam integer DCSR_EBREAKM = 15;
  localparam integer DCSR_EBREAKU = 12;
  localparam integer DCSR_STEPIE = 11;
  localparam integer DCSR_STOPCOUNT = 10;
  localparam integer DCSR_CAUSE = 6;
  localparam integer DCSR_MPRVEN = 4;
  localparam integer DCSR_STEP = 2;
  localparam integer DCSR_PRV = 0;

  // PROGRAM AREA
  localparam [`TRI_WINDOW_OFS_W-1:0] PROGRAM_OFFSET = `TRI_DBG_PROG_OFFSET;
  localparam [31:0] PROGRAM_BASE = {WINDOW_BASE[31:`TRI_WINDOW_OFS_W], PROGRAM_OFFSET};

  // STATE
  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg first_reg;
  reg halt_req_reg;
  reg stop_reg;
  reg abort_reg;
  reg error_reg;
  reg exception_reg;
  reg stepping_reg;
  reg step_done_reg;
  reg quiet_reg;

  reg ebreakm_reg;
  reg ebreaku_reg;
  reg stepie_reg;
  reg [`TRI_DBG_CAUSE_W-1:0] cause_reg;
  reg mprven_reg;
  reg step_reg;
  reg prv_machine_reg;
  reg [31:1] dpc_reg;
  reg [31:0] dscratch0_reg;
  reg [31:0] dscratch1_reg;
  reg [31:0] ddata0_reg;
  reg [31:0] ddata1_reg;

  reg halted_reg;
  reg running_reg;
  reg stopped_reg;
  reg resume_ack_reg;
  reg done_valid_reg;
  reg done_exception_reg;

  wire run = (state_reg == STATE_RUN);
  wire in_program = (state_reg == STATE_PROGRAM);
  wire in_drain = (state_reg == STATE_DRAIN);
  wire halted = (state_reg == STATE_HALTED);

  // The drain takes two quiet cycles, so a vector error reported one cycle after the access
  // completes still reaches the exception flag.
  wire settled = quiet && quiet_reg;

  // ENTRY AT EXECUTE
  // The instruction in execute enters debug mode under the guards of an interrupt. A WFI
  // in execute completes first when only haltreq is pending, so dpc points after it.
  wire step_due = stepping_reg && step_done_reg;
  wire ebreak_enabled = machine ? ebreakm_reg : ebreaku_reg;
  wire enter_trigger = e_valid && e_trigger;
  wire enter_ebreak = e_valid && e_ebreak && ebreak_enabled;
  wire enter_halt = e_valid && halt_req_reg && !e_wfi;
  wire enter_step = e_valid && step_due;
  wire enter_any = run && !stop_reg && (enter_trigger || enter_ebreak || enter_halt || enter_step);
  wire guards_clear = !request_held && !vmem_unclean && !vmem_fault;
  wire enter_now = enter_any && guards_clear;

  reg [`TRI_DBG_CAUSE_W-1:0] enter_cause;

  always @(*) begin
    if (enter_trigger) begin
      enter_cause = `TRI_DBG_CAUSE_TRIGGER;
    end else if (enter_ebreak) begin
      enter_cause = `TRI_DBG_CAUSE_EBREAK;
    end else if (enter_halt) begin
      enter_cause = `TRI_DBG_CAUSE_HALTREQ;
    end else begin
      enter_cause = `TRI_DBG_CAUSE_STEP;
    end
  end

  // ENTRY WITHOUT AN INSTRUCTION
  wire enter_reset = run && first_reg && dbg_reset_halt && !stop_reg;
  wire enter_idle = run && !fetch_started && halt_req_reg && !stop_reg;

  // STOP AND PROGRAM END
  wire flush_run = run && stop_reg && fetch_started && !request_held;
  wire end_exec = in_program && e_valid && e_exc;
  wire end_flush = in_program && (abort_reg || stop_reg || error_reg || vmem_fault) &&
                   !request_held;

  // HALTED
  wire start_now = halted && dbg_cmd_start && !stop_reg;
  wire resume_now = halted && dbg_resume_req && !dbg_cmd_start && !dbg_halt_req &&
                    !halt_req_reg && !stop_reg;

  // NEXT STATE
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_RUN: begin
        if (stop_reg && (!fetch_started || flush_run)) begin
          state_next = STATE_STOPPING;
        end else if (enter_reset || enter_idle || enter_now) begin
          state_next = STATE_ENTER;
        end
      end
      STATE_ENTER: begin
        if (settled) begin
          state_next = stop_reg ? STATE_STOPPED : STATE_HALTED;
        end
      end
      STATE_HALTED: begin
        if (stop_reg) begin
          state_next = STATE_STOPPED;
        end else if (start_now) begin
          state_next = STATE_PROGRAM;
        end else if (resume_now) begin
          state_next = STATE_RUN;
        end
      end
      STATE_PROGRAM: begin
        if (end_exec || end_flush) begin
          state_next = STATE_DRAIN;
        end
      end
      STATE_DRAIN, STATE_STOPPING: begin
        if (settled) begin
          state_next = (stop_reg || state_reg == STATE_STOPPING) ? STATE_STOPPED : STATE_HALTED;
        end
      end
      default: state_next = STATE_STOPPED;
    endcase
  end

  wire done_now = in_drain && settled;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg          <= STATE_RUN;
      first_reg          <= 1'b1;
      halt_req_reg       <= 1'b0;
      stop_reg           <= 1'b0;
      abort_reg          <= 1'b0;
      error_reg          <= 1'b0;
      exception_reg      <= 1'b0;
      stepping_reg       <= 1'b0;
      step_done_reg      <= 1'b0;
      quiet_reg          <= 1'b0;
      halted_reg         <= 1'b0;
      running_reg        <= 1'b0;
      stopped_reg        <= 1'b0;
      resume_ack_reg     <= 1'b0;
      done_valid_reg     <= 1'b0;
      done_exception_reg <= 1'b0;
    end else begin
      state_reg    <= state_next;
      first_reg    <= 1'b0;
      halt_req_reg <= dbg_halt_req;
      stop_reg     <= stop_reg || dbg_stop;
      quiet_reg    <= quiet;

      // Program flags
      if (start_now) begin
        abort_reg     <= 1'b0;
        error_reg     <= 1'b0;
        exception_reg <= 1'b0;
      end else begin
        if (in_program && dbg_cmd_abort) begin
          abort_reg <= 1'b1;
        end
        if (in_program && access_error) begin
          error_reg <= 1'b1;
        end
        if ((end_exec && !e_ebreak) || (program_running && (vmem_fault || access_error))) begin
          exception_reg <= 1'b1;
        end
      end

      // Step
      if (resume_now) begin
        stepping_reg  <= step_reg;
        step_done_reg <= 1'b0;
      end else if (state_next != STATE_RUN) begin
        stepping_reg  <= 1'b0;
        step_done_reg <= 1'b0;
      end else if (stepping_reg && e_leave) begin
        step_done_reg <= 1'b1;
      end

      // Link outputs
      halted_reg <= (state_next == STATE_HALTED) || (state_next == STATE_PROGRAM) ||
                    (state_next == STATE_DRAIN);
      running_reg <= (state_next == STATE_PROGRAM) || (state_next == STATE_DRAIN) || done_now;
      stopped_reg <= (state_next == STATE_STOPPED);
      resume_ack_reg <= resume_now;
      done_valid_reg <= done_now;
      done_exception_reg <= exception_reg || access_error;
    end
  end

  // CSR ACCESS
  wire [31:0] dcsr_value = ({28'd0, DEBUGVER} << DCSR_DEBUGVER) |
                           ({31'd0, ebreakm_reg} << DCSR_EBREAKM) |
                           ({31'd0, ebreaku_reg} << DCSR_EBREAKU) |
                           ({31'd0, stepie_reg} << DCSR_STEPIE) |
                           (32'd1 << DCSR_STOPCOUNT) |
                           ({29'd0, cause_reg} << DCSR_CAUSE) |
                           ({31'd0, mprven_reg} << DCSR_MPRVEN) |
                           ({31'd0, step_reg} << DCSR_STEP) |
                           ({30'd0, {2{prv_machine_reg}}} << DCSR_PRV);

  assign check_hit = (check_addr == `TRI_CSR_DCSR) || (check_addr == `TRI_CSR_DPC) ||
                     (check_addr == `TRI_CSR_DSCRATCH0) || (check_addr == `TRI_CSR_DSCRATCH1) ||
                     (check_addr == `TRI_CSR_DDATA0) || (check_addr == `TRI_CSR_DDATA1);

  always @(*) begin
    case (access_addr)
      `TRI_CSR_DCSR:      access_rdata = dcsr_value;
      `TRI_CSR_DPC:       access_rdata = {dpc_reg, 1'b0};
      `TRI_CSR_DSCRATCH0: access_rdata = dscratch0_reg;
      `TRI_CSR_DSCRATCH1: access_rdata = dscratch1_reg;
      `TRI_CSR_DDATA0:    access_rdata = ddata0_reg;
      `TRI_CSR_DDATA1:    access_rdata = ddata1_reg;
      default:            access_rdata = 32'd0;
    endcase
  end

  reg [31:0] new_value;

  always @(*) begin
    case (access_op)
      OP_WRITE: new_value = access_wdata;
      OP_SET:   new_value = access_rdata | access_wdata;
      default:  new_value = access_rdata & ~access_wdata;
    endcase
  end

  wire write_enable = access_valid && access_write;

  // DCSR
  // dcsr.cause and dcsr.prv are written at entry, which never meets a CSR write because the
  // debug CSRs exist only in debug mode.
  always @(posedge clk) begin
    if (!rst_n) begin
      ebreakm_reg     <= 1'b0;
      ebreaku_reg     <= 1'b0;
      stepie_reg      <= 1'b0;
      cause_reg       <= {`TRI_DBG_CAUSE_W{1'b0}};
      mprven_reg      <= 1'b0;
      step_reg        <= 1'b0;
      prv_machine_reg <= 1'b1;
    end else if (enter_reset || enter_idle || enter_now) begin
      cause_reg       <= enter_reset ? `TRI_DBG_CAUSE_RESET :
                         enter_idle ? `TRI_DBG_CAUSE_HALTREQ : enter_cause;
      prv_machine_reg <= machine;
    end else if (write_enable && access_addr == `TRI_CSR_DCSR) begin
      ebreakm_reg     <= new_value[DCSR_EBREAKM];
      ebreaku_reg     <= new_value[DCSR_EBREAKU];
      stepie_reg      <= new_value[DCSR_STEPIE];
      mprven_reg      <= new_value[DCSR_MPRVEN];
      step_reg        <= new_value[DCSR_STEP];
      prv_machine_reg <= (new_value[DCSR_PRV+:2] != 2'b00);
    end
  end

  // DATA REGISTERS
  // dpc is written at every entry and ddata0 and ddata1 at every command start, before they
  // can be read, so these registers are not reset.
  always @(posedge clk) begin
    if (enter_reset || enter_idle) begin
      dpc_reg <= boot_addr;
    end else if (enter_now) begin
      dpc_reg <= e_pc;
    end else if (write_enable && access_addr == `TRI_CSR_DPC) begin
      dpc_reg <= new_value[31:1];
    end

    if (write_enable && access_addr == `TRI_CSR_DSCRATCH0) begin
      dscratch0_reg <= new_value;
    end
    if (write_enable && access_addr == `TRI_CSR_DSCRATCH1) begin
      dscratch1_reg <= new_value;
    end

    if (start_now) begin
      ddata0_reg <= dbg_cmd_data0;
    end else if (move_valid) begin
      ddata0_reg <= move_data;
    end else if (write_enable && access_addr == `TRI_CSR_DDATA0) begin
      ddata0_reg <= new_value;
    end

    if (start_now) begin
      ddata1_reg <= dbg_cmd_data1;
    end else if (write_enable && access_addr == `TRI_CSR_DDATA1) begin
      ddata1_reg <= new_value;
    end
  end

  // OUTPUTS
  assign dbg_halted         = halted_reg;
  assign dbg_running        = running_reg;
  assign dbg_stopped        = stopped_reg;
  assign dbg_resume_ack     = resume_ack_reg;
  assign dbg_done_valid     = done_valid_reg;
  assign dbg_done_exception = done_exception_reg;
  assign dbg_done_data0     = ddata0_reg;
  assign dbg_done_data1     = ddata1_reg;
  assign ddata0             = ddata0_reg;

  assign debug_mode         = !run;
  assign program_running    = in_program || in_drain;
  assign kill               = enter_now || flush_run || end_exec || end_flush;
  assign hold               = enter_any && vmem_unclean && !vmem_fault && !request_held;
  assign trap_enable        = run;
  assign irq_enable         = run && !halt_req_reg && !stop_reg &&
                              !(stepping_reg && (!stepie_reg || step_done_reg));
  assign break_pending      = (run && (halt_req_reg || step_due || stop_reg)) ||
                              (in_program && (abort_reg || stop_reg || error_reg));
  assign wfi_noop           = !run || halt_req_reg || stepping_reg;
  assign fault_drop         = vmem_fault && (!run || flush_run);
  assign trigger_taken      = enter_now && enter_trigger;

  assign mprven             = mprven_reg;
  assign mode_write         = resume_now;
  assign mode_machine       = prv_machine_reg;

  assign boot_block         = !run || halt_req_reg || stop_reg || (first_reg && dbg_reset_halt);
  assign fetch_start        = start_now || resume_now;
  assign fetch_start_debug  = start_now;
  assign fetch_start_pc     = start_now ? PROGRAM_BASE : {dpc_reg, 1'b0};
  assign fetch_debug        = in_program;

endmodule
