// DEBUG COVERAGE CASES
// Written against the RTL of the debug module to reach the points of tri_dbg_cover.sv that
// the other debug cases leave open.
localparam logic [31:0] DBGC_MARK = 32'h5A5A_C3C3;
localparam int DBGC_LOOP_COUNT = 100000;
localparam int DBGC_SEQUENCE_TIMEOUT = 40000;

// COMMAND ENGINE PROBES
longint unsigned dbgc_cancels;  // accepted commands dropped before their start left
longint unsigned dbgc_reset_cancels;  // of them, those dropped by a debug reset
longint unsigned dbgc_starts;  // starts sent on the link
longint unsigned dbgc_busy_fall;  // last cycle abstractcs.busy fell
longint unsigned dbgc_bus_deactivations;  // dmactive written 0 with a bus access outstanding
longint unsigned dbgc_stopped_rise[16];  // last cycle each hart reported stopped

`ifndef TRI_GATE_TOP
logic dbgc_busy_q = 1'b0;
always @(posedge clk) begin
  if (rst_n) begin
    if (dut.u_sysnode.u_dbg.u_cmd.cancel) begin
      dbgc_cancels++;
      if (dut.u_sysnode.u_dbg.u_cmd.stop_request) dbgc_reset_cancels++;
    end
    if (dut.u_sysnode.u_dbg.u_cmd.m_dbg_cmd_start != 0) dbgc_starts++;
    if (dbgc_busy_q && !dut.u_sysnode.u_dbg.u_cmd.busy_reg) dbgc_busy_fall = cycle;
    if (dut.u_sysnode.u_dbg.deactivate_write && dut.u_sysnode.u_dbg.sba_busy)
      dbgc_bus_deactivations++;
    dbgc_busy_q = dut.u_sysnode.u_dbg.u_cmd.busy_reg;
  end
end

for (genvar h = 0; h < 16; h++) begin : g_dbgc_probe
  logic stopped_q = 1'b0;
  always @(posedge clk) begin
    if (dut.gen_tile[h/4].u_tile.gen_core[h%4].u_core.dbg_stopped === 1'b1 && !stopped_q)
      dbgc_stopped_rise[h] = cycle;
    stopped_q = dut.gen_tile[h/4].u_tile.gen_core[h%4].u_core.dbg_stopped === 1'b1;
  end
end
`endif

// One WRAP burst of four 64-bit beats from abstractcs. Its second word writes command and its
// third dmcontrol, so the two writes reach the module in consecutive cycles. Only those two
// words carry byte enables.
task automatic dbgc_command_then_control(logic [31:0] command, logic [31:0] control);
  localparam int WORDS = 8;
  logic [31:0] words[WORDS];
  bit written[WORDS];
  logic [7:0] bytes[$];
  bit enables[$];
  logic [1:0] resp;
  words = '{0, command, control, 0, 0, 0, 0, 0};
  written = '{0, 1, 1, 0, 0, 0, 0, 0};
  for (int w = 0; w < WORDS; w++) begin
    for (int k = 0; k < 4; k++) begin
      bytes.push_back(words[w][8*k+:8]);
      enables.push_back(written[w]);
    end
  end
  host.write_strobed(WINDOW_BASE | 32'(DMI_BASE + 20'(4 * DMI_ABSTRACTCS)), 3'd3, 8'd3,
                     BURST_WRAP, bytes, enables, 0, resp);
  if (resp !== RESP_OKAY) tb_error($sformatf("wrapping write to the debug module: resp %0d", resp));
endtask

// Polls dmstatus of the selected harts until ndmresetpending is 0 and the given bit is 1.
task automatic dbgc_wait_reset_over(int status_bit, string what, output logic [31:0] status);
  longint unsigned begin_cycle;
  begin_cycle = cycle;
  do begin
    dmi_read(DMI_DMSTATUS, status);
    if (!status[DMSTATUS_NDMRESETPENDING_BIT] && status[status_bit]) return;
  end while (cycle - begin_cycle < DBGC_SEQUENCE_TIMEOUT);
  tb_error($sformatf("debug reset: %s not seen within %0d cycles (dmstatus %h)", what,
                     DBGC_SEQUENCE_TIMEOUT, status));
endtask

// Polls dmcontrol until dmactive reads 0.
task automatic dbgc_wait_inactive(string what);
  logic [31:0] value;
  longint unsigned begin_cycle;
  begin_cycle = cycle;
  do begin
    dmi_read(DMI_DMCONTROL, value);
    if (!value[DMCONTROL_DMACTIVE_BIT]) return;
  end while (cycle - begin_cycle < DBG_POLL_TIMEOUT);
  tb_error($sformatf("dmactive still reads 1 %0d cycles after %s", DBG_POLL_TIMEOUT, what));
endtask

// COMMAND DROPPED BEFORE ITS START
// Hart 0 is halted and a GPR write is accepted. In the next cycle dmactive is written 0, so
// the command must be dropped before its start leaves. The module then resets its registers,
// and x31 keeps its value. The same burst with ndmreset 1 instead must end the command with
// cmderr 4, and hart 0, flagged to halt on reset, halts at BOOT_ADDR with cause 5. Hart 1,
// which never gets its FETCH_EN bit, halts at its BOOT_ADDR with cause 3. Last, dmactive is
// written 0 while a system bus read is outstanding, and the bus registers reset once the read
// has its response.
task automatic test_dbgc_cancel();
  localparam int IDLE_HART = 1;
  tb_debugger debugger_model;
  logic [31:0] saved_x31, value, status, dcsr, dpc, boot;
  longint unsigned cancels, reset_cancels, starts, deactivations;
  bit halted;
  if (!dbgr_probes_present()) return;
  dbgr_corner_start();
  dbg_halt(16'h0001);
  dbgr_read(0, REGNO_GPR0 + 31, saved_x31);
  if (saved_x31 === DBGC_MARK) tb_error("x31 already holds the value the dropped command writes");

  // dmactive 0
  dmi_write(DMI_DATA0, DBGC_MARK);
  cancels = dbgc_cancels;
  starts = dbgc_starts;
  dbgc_command_then_control(DBGR_ACCESS_WRITE | 32'(REGNO_GPR0 + 31), 32'h0);
  dbgc_wait_inactive("the write of 0 behind the command");
  if (dbgc_cancels != cancels + 1)
    tb_error($sformatf("%0d commands dropped before their start, expected 1",
                       dbgc_cancels - cancels));
  if (dbgc_starts != starts) tb_error("a start left for the dropped command");
  dbg_activate();
  dmi_read(DMI_ABSTRACTCS, value);
  if (value[ABSTRACTCS_BUSY_BIT] || value[ABSTRACTCS_CMDERR+:3] != CMDERR_NONE)
    tb_error($sformatf("abstractcs %h after the drop", value));
  dmi_read(DMI_DATA0, value);
  if (value != 0) tb_error($sformatf("data0 %h after the drop, expected its reset value", value));
  dmi_read(DMI_HALTSUM0, value);
  if (value[0] !== 1'b1) tb_error($sformatf("haltsum0 %h after the drop", value));
  dbgr_read(0, REGNO_GPR0 + 31, value);
  if (value !== saved_x31) tb_error($sformatf("x31 %h after the dropped write, expected %h", value,
                                           saved_x31));

  // ndmreset 1
  dmi_write(DMI_DMCONTROL, dbgr_select(0) | DBGR_SETRESETHALTREQ | DBGR_ACKHAVERESET);
  dmi_write(DMI_DATA0, DBGC_MARK);
  cancels = dbgc_cancels;
  reset_cancels = dbgc_reset_cancels;
  starts = dbgc_starts;
  dbgc_command_then_control(DBGR_ACCESS_WRITE | 32'(REGNO_GPR0 + 31),
                            dbgr_select(0) | DBGR_NDMRESET);
  dmi_write(DMI_DMCONTROL, dbgr_select(0));
  debugger_model = debug_port();
  debugger_model.wait_idle(DBG_POLL_TIMEOUT, value);
  if (value[ABSTRACTCS_CMDERR+:3] != CMDERR_HALT_RESUME)
    tb_error($sformatf("abstractcs %h after a debug reset met the command, expected cmderr 4",
                       value));
  dmi_write(DMI_ABSTRACTCS, DBGR_CMDERR_CLEAR);
  if (dbgc_cancels != cancels + 1 || dbgc_reset_cancels != reset_cancels + 1)
    tb_error($sformatf("%0d commands dropped by the debug reset, expected 1",
                       dbgc_reset_cancels - reset_cancels));
  if (dbgc_starts != starts) tb_error("a start left for the command dropped by the debug reset");

  dbgc_wait_reset_over(DMSTATUS_ALLHALTED_BIT, "hart 0 halted after the reset", status);
  if (!status[DMSTATUS_ALLHAVERESET_BIT])
    tb_error($sformatf("dmstatus %h: havereset clear after the debug reset", status));
  dbgr_read(0, DBGR_DCSR, dcsr);
  dbgr_read(0, DBGR_DPC, dpc);
  if (dcsr[8:6] != DBGR_CAUSE_RESET || dpc != entry)
    tb_error($sformatf("hart 0 after the reset: cause %0d, dpc %h", dcsr[8:6], dpc));
  $display("DEBUG commands dropped before their start: one by dmactive 0, one by ndmreset 1");

  // A hart waiting for its FETCH_EN bit
  host.read32(CTRL_BOOT_ADDR + 20'(4 * IDLE_HART), boot);
  dmi_write(DMI_DMCONTROL, DBGR_HALTREQ | dbgr_select(IDLE_HART));
  dbgr_wait_halted(IDLE_HART, halted);
  dmi_write(DMI_DMCONTROL, dbgr_select(IDLE_HART));
  dbgr_read(IDLE_HART, DBGR_DCSR, dcsr);
  dbgr_read(IDLE_HART, DBGR_DPC, dpc);
  if (dcsr[8:6] != DBGR_CAUSE_HALTREQ || dpc != (boot & ~32'h1))
    tb_error($sformatf("hart %0d halted before its first fetch: cause %0d, dpc %h, BOOT_ADDR %h",
                       IDLE_HART, dcsr[8:6], dpc, boot));

  // dmactive 0 behind a system bus read
  deactivations = dbgc_bus_deactivations;
  dmi_write(DMI_SBCS, (32'(1) << SBCS_SBREADONADDR_BIT) | (32'd2 << SBCS_SBACCESS));
  fork
    dmi_write(DMI_SBADDRESS0, entry);
    begin
      @(negedge clk);
      #1;
      dmi_write(DMI_DMCONTROL, 32'h0);
    end
  join
  dbgc_wait_inactive("the write of 0 behind a system bus read");
  if (dbgc_bus_deactivations != deactivations + 1)
    tb_error("the system bus read was over before dmactive 0 reached the module");
  dbg_activate();
  dmi_read(DMI_SBCS, value);
  if (value[SBCS_SBBUSY_BIT] || value[SBCS_SBREADONADDR_BIT] || value[SBCS_SBACCESS+:3] != 3'd2 ||
      value[SBCS_SBERROR+:3] != 3'd0)
    tb_error($sformatf("sbcs %h after dmactive 0", value));
  dmi_read(DMI_SBDATA0, value);
  if (value != 0) tb_error($sformatf("sbdata0 %h after dmactive 0, expected its reset value", value));

  dmi_write(DMI_DMCONTROL, dbgr_select(0) | DBGR_CLRRESETHALTREQ | DBGR_ACKHAVERESET);
  dbg_resume(16'h0001);
  repeat (2000) @(posedge clk);
  dbgr_stop_program();
endtask

// DEBUG RESET DURING A COMMAND PROGRAM
// Hart 0 runs a program-buffer loop of loads from the word that harts 8 to 15 load as fast as
// they can, and ndmreset is pulsed. The command must end with cmderr 4, busy must fall only
// once hart 0 has stopped, and every hart must start the program again. The second round does
// the same with a loop of vector loads.
task automatic dbgc_reset_round(int runner, bit vector);
  tb_debugger debugger_model;
  logic [31:0] program_words[8];
  logic [31:0] value, status;
  longint unsigned reset_cycle, at;
  string kind;
  kind = vector ? "vector" : "scalar";
  dbgr_wait_retire(runner, 0, dbgr_sym("loop"), at, 60000);
  dbg_halt(16'(1 << runner));
  dbgr_write(runner, REGNO_GPR0 + 7, vector ? DBGR_REMOTE_ROW : DBGR_HAMMER);
  if (vector)
    program_words = '{
        DBGR_VSETIVLI_16_E32_M4,
        DBGR_VLE32_V8_T2,
        DBGR_ADDI_T1_M1,
        DBGR_BNEZ_T1_BACK2,
        DBGR_EBREAK,
        DBGR_EBREAK,
        DBGR_EBREAK,
        DBGR_EBREAK
    };
  else
    program_words = '{
        DBGR_LW_T0_T2,
        DBGR_ADDI_T1_M1,
        DBGR_BNEZ_T1_BACK2,
        DBGR_EBREAK,
        DBGR_EBREAK,
        DBGR_EBREAK,
        DBGR_EBREAK,
        DBGR_EBREAK
    };
  dmi_write(DMI_DMCONTROL, dbgr_select(runner));
  foreach (program_words[i]) dmi_write(DMI_PROGBUF0 + 7'(i), program_words[i]);
  dmi_write(DMI_DATA0, DBGC_LOOP_COUNT);
  dmi_write(DMI_COMMAND, DBGR_ACCESS_WRITE | DBGR_POSTEXEC | 32'(REGNO_GPR0 + 6));
  repeat (400) @(posedge clk);
  dmi_read(DMI_ABSTRACTCS, value);
  if (!value[ABSTRACTCS_BUSY_BIT]) tb_error($sformatf("the %s program buffer loop is not running",
                                                      kind));

  reset_cycle = cycle;
  dmi_write(DMI_DMCONTROL, dbgr_select(runner) | DBGR_NDMRESET | DBGR_ACKHAVERESET);
  dmi_write(DMI_DMCONTROL, dbgr_select(runner));
  debugger_model = debug_port();
  debugger_model.wait_idle(DBG_POLL_TIMEOUT, value);
  if (value[ABSTRACTCS_CMDERR+:3] != CMDERR_HALT_RESUME)
    tb_error($sformatf("abstractcs %h after ndmreset during the %s loop, expected cmderr 4",
                       value, kind));
  dmi_write(DMI_ABSTRACTCS, DBGR_CMDERR_CLEAR);
  if (dbgc_stopped_rise[runner] <= reset_cycle || dbgc_busy_fall < dbgc_stopped_rise[runner])
    tb_error($sformatf("%s loop: busy fell at %0d, hart %0d stopped at %0d after ndmreset at %0d",
                       kind, dbgc_busy_fall, runner, dbgc_stopped_rise[runner], reset_cycle));

  dbgr_window(hart_mask);
  dbgc_wait_reset_over(DMSTATUS_ALLRUNNING_BIT, "every hart running after the reset", status);
  if (!status[DMSTATUS_ALLHAVERESET_BIT])
    tb_error($sformatf("dmstatus %h: havereset clear after the debug reset", status));
  $display("DEBUG ndmreset during a program-buffer %s loop: busy fell %0d cycles after ndmreset",
           kind, dbgc_busy_fall - reset_cycle);
endtask

task automatic test_dbgc_reset_command();
  localparam int RUNNER = 0;
  if (!dbgr_probes_present()) return;
  dbgr_corner_start(RUNNER);
  repeat (2000) @(posedge clk);
  if (dbgr_requests[8] == 0) tb_error("the hammering harts issue no loads");
  dbgc_reset_round(RUNNER, 0);
  dbgc_reset_round(RUNNER, 1);
  repeat (2000) @(posedge clk);
  dbgr_stop_program();
endtask

task automatic test_dbgc(string name);
  case (name)
    "dbgc_cancel": test_dbgc_cancel();
    "dbgc_reset_command": test_dbgc_reset_command();
    default: tb_error($sformatf("unknown debug coverage case %s", name));
  endcase
endtask
