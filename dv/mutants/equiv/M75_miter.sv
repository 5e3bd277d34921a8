// Debug mode unit against its mutant from reset.
`include "tri_defs.vh"
module tri_mutant_miter (
    input logic clk,
    input logic rst_n,
    input logic [31:1] boot_addr,
    input logic dbg_halt_req,
    input logic dbg_resume_req,
    input logic dbg_reset_halt,
    input logic dbg_stop,
    input logic dbg_cmd_start,
    input logic dbg_cmd_abort,
    input logic [31:0] dbg_cmd_data0,
    input logic [31:0] dbg_cmd_data1,
    input logic [11:0] check_addr,
    input logic access_valid,
    input logic [11:0] access_addr,
    input logic [ 1:0] access_op,
    input logic access_write,
    input logic [31:0] access_wdata,
    input logic move_valid,
    input logic [31:0] move_data,
    input logic e_valid,
    input logic [31:1] e_pc,
    input logic e_exc,
    input logic e_ebreak,
    input logic e_trigger,
    input logic e_wfi,
    input logic e_leave,
    input logic machine,
    input logic request_held,
    input logic vmem_unclean,
    input logic vmem_fault,
    input logic access_error,
    input logic quiet,
    input logic fetch_started
);

  logic g_dbg_halted;
  logic g_dbg_running;
  logic g_dbg_stopped;
  logic g_dbg_resume_ack;
  logic g_dbg_done_valid;
  logic g_dbg_done_exception;
  logic [31:0] g_dbg_done_data0;
  logic [31:0] g_dbg_done_data1;
  logic g_check_hit;
  logic [31:0] g_access_rdata;
  logic [31:0] g_ddata0;
  logic g_debug_mode;
  logic g_program_running;
  logic g_kill;
  logic g_hold;
  logic g_trap_enable;
  logic g_irq_enable;
  logic g_break_pending;
  logic g_wfi_noop;
  logic g_fault_drop;
  logic g_trigger_taken;
  logic g_mprven;
  logic g_mode_write;
  logic g_mode_machine;
  logic g_boot_block;
  logic g_fetch_start;
  logic g_fetch_start_debug;
  logic [31:0] g_fetch_start_pc;
  logic g_fetch_debug;
  logic m_dbg_halted;
  logic m_dbg_running;
  logic m_dbg_stopped;
  logic m_dbg_resume_ack;
  logic m_dbg_done_valid;
  logic m_dbg_done_exception;
  logic [31:0] m_dbg_done_data0;
  logic [31:0] m_dbg_done_data1;
  logic m_check_hit;
  logic [31:0] m_access_rdata;
  logic [31:0] m_ddata0;
  logic m_debug_mode;
  logic m_program_running;
  logic m_kill;
  logic m_hold;
  logic m_trap_enable;
  logic m_irq_enable;
  logic m_break_pending;
  logic m_wfi_noop;
  logic m_fault_drop;
  logic m_trigger_taken;
  logic m_mprven;
  logic m_mode_write;
  logic m_mode_machine;
  logic m_boot_block;
  logic m_fetch_start;
  logic m_fetch_start_debug;
  logic [31:0] m_fetch_start_pc;
  logic m_fetch_debug;

  tri_core_debug u_gold (
      .clk               (clk),
      .rst_n             (rst_n),
      .boot_addr         (boot_addr),
      .dbg_halt_req      (dbg_halt_req),
      .dbg_resume_req    (dbg_resume_req),
      .dbg_reset_halt    (dbg_reset_halt),
      .dbg_stop          (dbg_stop),
      .dbg_cmd_start     (dbg_cmd_start),
      .dbg_cmd_abort     (dbg_cmd_abort),
      .dbg_cmd_data0     (dbg_cmd_data0),
      .dbg_cmd_data1     (dbg_cmd_data1),
      .dbg_halted        (g_dbg_halted),
      .dbg_running       (g_dbg_running),
      .dbg_stopped       (g_dbg_stopped),
      .dbg_resume_ack    (g_dbg_resume_ack),
      .dbg_done_valid    (g_dbg_done_valid),
      .dbg_done_exception(g_dbg_done_exception),
      .dbg_done_data0    (g_dbg_done_data0),
      .dbg_done_data1    (g_dbg_done_data1),
      .check_addr        (check_addr),
      .check_hit         (g_check_hit),
      .access_valid      (access_valid),
      .access_addr       (access_addr),
      .access_op         (access_op),
      .access_write      (access_write),
      .access_wdata      (access_wdata),
      .access_rdata      (g_access_rdata),
      .move_valid        (move_valid),
      .move_data         (move_data),
      .ddata0            (g_ddata0),
      .e_valid           (e_valid),
      .e_pc              (e_pc),
      .e_exc             (e_exc),
      .e_ebreak          (e_ebreak),
      .e_trigger         (e_trigger),
      .e_wfi             (e_wfi),
      .e_leave           (e_leave),
      .machine           (machine),
      .request_held      (request_held),
      .vmem_unclean      (vmem_unclean),
      .vmem_fault        (vmem_fault),
      .access_error      (access_error),
      .quiet             (quiet),
      .fetch_started     (fetch_started),
      .debug_mode        (g_debug_mode),
      .program_running   (g_program_running),
      .kill              (g_kill),
      .hold              (g_hold),
      .trap_enable       (g_trap_enable),
      .irq_enable        (g_irq_enable),
      .break_pending     (g_break_pending),
      .wfi_noop          (g_wfi_noop),
      .fault_drop        (g_fault_drop),
      .trigger_taken     (g_trigger_taken),
      .mprven            (g_mprven),
      .mode_write        (g_mode_write),
      .mode_machine      (g_mode_machine),
      .boot_block        (g_boot_block),
      .fetch_start       (g_fetch_start),
      .fetch_start_debug (g_fetch_start_debug),
      .fetch_start_pc    (g_fetch_start_pc),
      .fetch_debug       (g_fetch_debug)
  );

  tri_core_debug_mutant u_gate (
      .clk               (clk),
      .rst_n             (rst_n),
      .boot_addr         (boot_addr),
      .dbg_halt_req      (dbg_halt_req),
      .dbg_resume_req    (dbg_resume_req),
      .dbg_reset_halt    (dbg_reset_halt),
      .dbg_stop          (dbg_stop),
      .dbg_cmd_start     (dbg_cmd_start),
      .dbg_cmd_abort     (dbg_cmd_abort),
      .dbg_cmd_data0     (dbg_cmd_data0),
      .dbg_cmd_data1     (dbg_cmd_data1),
      .dbg_halted        (m_dbg_halted),
      .dbg_running       (m_dbg_running),
      .dbg_stopped       (m_dbg_stopped),
      .dbg_resume_ack    (m_dbg_resume_ack),
      .dbg_done_valid    (m_dbg_done_valid),
      .dbg_done_exception(m_dbg_done_exception),
      .dbg_done_data0    (m_dbg_done_data0),
      .dbg_done_data1    (m_dbg_done_data1),
      .check_addr        (check_addr),
      .check_hit         (m_check_hit),
      .access_valid      (access_valid),
      .access_addr       (access_addr),
      .access_op         (access_op),
      .access_write      (access_write),
      .access_wdata      (access_wdata),
      .access_rdata      (m_access_rdata),
      .move_valid        (move_valid),
      .move_data         (move_data),
      .ddata0            (m_ddata0),
      .e_valid           (e_valid),
      .e_pc              (e_pc),
      .e_exc             (e_exc),
      .e_ebreak          (e_ebreak),
      .e_trigger         (e_trigger),
      .e_wfi             (e_wfi),
      .e_leave           (e_leave),
      .machine           (machine),
      .request_held      (request_held),
      .vmem_unclean      (vmem_unclean),
      .vmem_fault        (vmem_fault),
      .access_error      (access_error),
      .quiet             (quiet),
      .fetch_started     (fetch_started),
      .debug_mode        (m_debug_mode),
      .program_running   (m_program_running),
      .kill              (m_kill),
      .hold              (m_hold),
      .trap_enable       (m_trap_enable),
      .irq_enable        (m_irq_enable),
      .break_pending     (m_break_pending),
      .wfi_noop          (m_wfi_noop),
      .fault_drop        (m_fault_drop),
      .trigger_taken     (m_trigger_taken),
      .mprven            (m_mprven),
      .mode_write        (m_mode_write),
      .mode_machine      (m_mode_machine),
      .boot_block        (m_boot_block),
      .fetch_start       (m_fetch_start),
      .fetch_start_debug (m_fetch_start_debug),
      .fetch_start_pc    (m_fetch_start_pc),
      .fetch_debug       (m_fetch_debug)
  );
  logic init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;

  wire debug_csr = (access_addr == `TRI_CSR_DCSR) || (access_addr == `TRI_CSR_DPC) ||
                   (access_addr == `TRI_CSR_DSCRATCH0) || (access_addr == `TRI_CSR_DSCRATCH1) ||
                   (access_addr == `TRI_CSR_DDATA0) || (access_addr == `TRI_CSR_DDATA1);
  wire whole_write = access_valid && access_write && (access_op == 2'b01);

  // DEFINED DATA REGISTERS
  // dpc, dscratch0, dscratch1, ddata0 and ddata1 are not reset, and each copy starts with its
  // own contents. A register is compared once both copies have been given the same value
  // after the first cycle: dpc at the first entry, ddata0 and ddata1 at the first command
  // start, and any of them by a whole CSR write.
  logic dpc_set_reg = 1'b0;
  logic scratch0_set_reg = 1'b0;
  logic scratch1_set_reg = 1'b0;
  logic data0_set_reg = 1'b0;
  logic data1_set_reg = 1'b0;
  always @(posedge clk) begin
    if (!init_reg) begin
      if (g_debug_mode || (whole_write && access_addr == `TRI_CSR_DPC)) dpc_set_reg <= 1'b1;
      if (whole_write && access_addr == `TRI_CSR_DSCRATCH0) scratch0_set_reg <= 1'b1;
      if (whole_write && access_addr == `TRI_CSR_DSCRATCH1) scratch1_set_reg <= 1'b1;
      if (g_program_running || move_valid || (whole_write && access_addr == `TRI_CSR_DDATA0))
        data0_set_reg <= 1'b1;
      if (g_program_running || (whole_write && access_addr == `TRI_CSR_DDATA1))
        data1_set_reg <= 1'b1;
    end
  end

  wire read_defined = (access_addr == `TRI_CSR_DPC) ? dpc_set_reg :
                      (access_addr == `TRI_CSR_DSCRATCH0) ? scratch0_set_reg :
                      (access_addr == `TRI_CSR_DSCRATCH1) ? scratch1_set_reg :
                      (access_addr == `TRI_CSR_DDATA0) ? data0_set_reg :
                      (access_addr == `TRI_CSR_DDATA1) ? data1_set_reg : 1'b1;

  // Decode makes a debug CSR illegal outside debug mode, and in debug mode instructions run
  // only in a command program, so no other debug CSR access reaches execute.
  // The CSR read value counts only for an access, and mode_machine only with mode_write, and
  // neither while the core is held in reset.
  always @(*) begin
    if (init_reg) assume (!rst_n);
    assume (!(access_valid && debug_csr && !g_program_running));
    if (!init_reg) begin
      assert (g_dbg_halted == m_dbg_halted && g_dbg_running == m_dbg_running);
      assert (g_dbg_stopped == m_dbg_stopped && g_dbg_resume_ack == m_dbg_resume_ack);
      assert (g_dbg_done_valid == m_dbg_done_valid);
      assert (g_dbg_done_exception == m_dbg_done_exception);
      if (g_dbg_done_valid && data0_set_reg) assert (g_dbg_done_data0 == m_dbg_done_data0);
      if (g_dbg_done_valid && data1_set_reg) assert (g_dbg_done_data1 == m_dbg_done_data1);
      if (data0_set_reg) assert (g_ddata0 == m_ddata0);
      assert (g_check_hit == m_check_hit);
      assert (g_debug_mode == m_debug_mode && g_program_running == m_program_running);
      assert (g_kill == m_kill && g_hold == m_hold);
      assert (g_trap_enable == m_trap_enable && g_irq_enable == m_irq_enable);
      assert (g_break_pending == m_break_pending && g_wfi_noop == m_wfi_noop);
      assert (g_fault_drop == m_fault_drop && g_trigger_taken == m_trigger_taken);
      assert (g_mprven == m_mprven && g_mode_write == m_mode_write);
      assert (g_boot_block == m_boot_block && g_fetch_start == m_fetch_start);
      assert (g_fetch_start_debug == m_fetch_start_debug && g_fetch_debug == m_fetch_debug);
      if (g_fetch_start) assert (g_fetch_start_pc == m_fetch_start_pc);
      if (rst_n && access_valid && read_defined) assert (g_access_rdata == m_access_rdata);
      if (rst_n && g_mode_write) assert (g_mode_machine == m_mode_machine);
    end
  end
endmodule
