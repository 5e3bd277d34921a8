// DEBUG REGISTER FIELDS
localparam logic [31:0] DBGR_HALTREQ = 32'(1) << DMCONTROL_HALTREQ_BIT;
localparam logic [31:0] DBGR_RESUMEREQ = 32'(1) << DMCONTROL_RESUMEREQ_BIT;
localparam logic [31:0] DBGR_ACKHAVERESET = 32'(1) << DMCONTROL_ACKHAVERESET_BIT;
localparam logic [31:0] DBGR_HASEL = 32'(1) << DMCONTROL_HASEL_BIT;
localparam logic [31:0] DBGR_SETRESETHALTREQ = 32'(1) << DMCONTROL_SETRESETHALTREQ_BIT;
localparam logic [31:0] DBGR_CLRRESETHALTREQ = 32'(1) << DMCONTROL_CLRRESETHALTREQ_BIT;
localparam logic [31:0] DBGR_NDMRESET = 32'(1) << DMCONTROL_NDMRESET_BIT;
localparam logic [31:0] DBGR_DMACTIVE = 32'(1) << DMCONTROL_DMACTIVE_BIT;

localparam logic [31:0] DBGR_CMDERR_CLEAR = 32'h7 << ABSTRACTCS_CMDERR;

// Access Register with aarsize 2 and transfer 1
localparam logic [31:0] DBGR_ACCESS_READ = 32'h0022_0000;
localparam logic [31:0] DBGR_ACCESS_WRITE = 32'h0023_0000;
localparam logic [31:0] DBGR_POSTEXEC = 32'h0004_0000;

localparam logic [15:0] DBGR_VSTART = 16'h0008;
localparam logic [15:0] DBGR_MCAUSE = 16'h0342;
localparam logic [15:0] DBGR_MEPC = 16'h0341;
localparam logic [15:0] DBGR_MTVAL = 16'h0343;
localparam logic [15:0] DBGR_MIP = 16'h0344;
localparam logic [15:0] DBGR_MSTATUS = 16'h0300;
localparam logic [15:0] DBGR_TSELECT = 16'h07A0;
localparam logic [15:0] DBGR_TDATA1 = 16'h07A1;
localparam logic [15:0] DBGR_TDATA2 = 16'h07A2;
localparam logic [15:0] DBGR_DCSR = 16'h07B0;
localparam logic [15:0] DBGR_DPC = 16'h07B1;

localparam logic [31:0] DBGR_DCSR_STEP = 32'h0000_0004;
localparam logic [31:0] DBGR_HIT0 = 32'h0040_0000;
// mcontrol6 with dmode, action 1, m and execute, match equal
localparam logic [31:0] DBGR_TRIGGER_ARMED = 32'h6800_1044;

localparam int DBGR_CAUSE_TRIGGER = 2;
localparam int DBGR_CAUSE_HALTREQ = 3;
localparam int DBGR_CAUSE_STEP = 4;
localparam int DBGR_CAUSE_RESET = 5;

localparam logic [31:0] DBGR_MCAUSE_ECALL = 32'd11;
localparam logic [31:0] DBGR_MCAUSE_LOAD_FAULT = 32'd5;
localparam logic [31:0] DBGR_MCAUSE_TIMER = 32'h8000_0007;
localparam logic [31:0] DBGR_MIP_MTIP = 32'h0000_0080;

// The program area, which the trace leaves out of the program's retire counts
localparam logic [31:0] DBGR_PROGRAM_AREA = WINDOW_BASE | 32'h8_3800;
localparam logic [31:0] DBGR_PROGRAM_AREA_END = WINDOW_BASE | 32'h8_3840;

// PROGRAM WORDS
localparam logic [31:0] DBGR_STOP = WINDOW_BASE | 32'(MBOX_ARG);
localparam logic [19:0] DBGR_WORD_A = 20'h6_0020;
localparam logic [19:0] DBGR_WORD_B = 20'h6_0044;
localparam logic [31:0] DBGR_HAMMER = WINDOW_BASE | 32'h6_0064;
localparam logic [31:0] DBGR_REMOTE_ROW = WINDOW_BASE | 32'h6_0040;
localparam logic [31:0] DBGR_QUOTIENT = 32'd1000003 / 32'd97;
localparam logic [31:0] DBGR_FAULT_ADDR = WINDOW_BASE | 32'h8_0000;
localparam int DBGR_FAULT_ELEMENT = 3;
localparam int DBGR_NOP_BYTES = 2;  // the assembler compresses every nop of the runs

// Program buffers: a remote load loop, and the same with a vector load
localparam logic [31:0] DBGR_LW_T0_T2 = 32'h0003_A283;
localparam logic [31:0] DBGR_ADDI_T1_M1 = 32'hFFF3_0313;
localparam logic [31:0] DBGR_BNEZ_T1_BACK2 = 32'hFE03_1CE3;
localparam logic [31:0] DBGR_EBREAK = 32'h0010_0073;
localparam logic [31:0] DBGR_VSETIVLI_16_E32_M4 = 32'hCD28_7057;
localparam logic [31:0] DBGR_VSETIVLI_4_E32_M1 = 32'hCD02_7057;  // the corner loop's vtype
localparam logic [31:0] DBGR_VLE32_V8_T2 = 32'h0203_E407;
localparam logic [31:0] DBGR_WFI = 32'h1050_0073;

// dbgr_traffic.S
localparam logic [19:0] DBGR_SCALAR = 20'h2_0000;
localparam logic [19:0] DBGR_VECTOR = 20'h2_8000;
localparam logic [19:0] DBGR_RESULT = 20'h3_0000;
localparam int DBGR_PASSES = 12;

// CORE PROBES
// What the testbench sees of each hart at the tri_core ports and trace wires. A record is the
// cycle of the last event, 0 before the first.
logic [31:0] dbgr_watch_pc[16][2];
longint unsigned dbgr_watch_cycle[16][2];
longint unsigned dbgr_retired[16];  // program instructions, the program area left out
longint unsigned dbgr_trap_cycle[16];
logic [31:0] dbgr_trap_pc[16];
logic [31:0] dbgr_trap_cause[16];
int dbgr_timer_traps[16];
longint unsigned dbgr_timer_trap_cycle[16];
logic [31:0] dbgr_timer_trap_pc[16];  // the instruction the timer interrupt was taken at
longint unsigned dbgr_halt_req_rise[16];
int dbgr_busy_at_halt_req[16];
bit dbgr_wfi_at_halt_req[16];
bit dbgr_event_at_halt_req[16];
longint unsigned dbgr_halted_rise[16];
int dbgr_busy_at_halted[16];
bit dbgr_event_at_halted[16];
longint unsigned dbgr_event_pulse_cycle[16];
longint unsigned dbgr_resume_acks[16];
longint unsigned dbgr_timer_rise[16];
int dbgr_busy[16];
longint unsigned dbgr_requests[16];
longint unsigned dbgr_rsp_last[16];
longint unsigned dbgr_abort_cycle[16];
int dbgr_busy_at_abort[16];
longint unsigned dbgr_done_cycle[16];
longint unsigned dbgr_reset_fall[16];
longint unsigned dbgr_reset_rise[16];
logic [31:0] dbgr_first_pc[16];  // first retire after the last reset
logic [31:0] dbgr_first_fetch[16];  // first line request after the last reset
longint unsigned dbgr_first_fetch_cycle[16];
longint unsigned dbgr_wfi_since[16];  // cycle the current WFI wait began, 0 when not waiting
logic [31:0] dbgr_regs[16][32];  // register file as the trace writes it

// AW and AR handshakes at the debug module's offsets
longint unsigned dbgr_dmi_aw_cycle[$];
logic [31:0] dbgr_dmi_aw_addr[$];
longint unsigned dbgr_dmi_ar_cycle[$];

always @(posedge clk) begin
  if (rst_n) begin
    if (s_axi.awvalid && s_axi.awready && s_axi.awaddr[19:12] == DMI_BASE[19:12]) begin
      dbgr_dmi_aw_cycle.push_back(cycle);
      dbgr_dmi_aw_addr.push_back(s_axi.awaddr);
    end
    if (s_axi.arvalid && s_axi.arready && s_axi.araddr[19:12] == DMI_BASE[19:12])
      dbgr_dmi_ar_cycle.push_back(cycle);
  end
end

`ifndef TRI_GATE_TOP
for (genvar h = 0; h < 16; h++) begin : g_dbgr_probe
  `define DBGR_CORE dut.gen_tile[h / 4].u_tile.gen_core[h % 4].u_core
  logic halt_req_q = 1'b0;
  logic halted_q = 1'b0;
  logic timer_q = 1'b0;
  logic core_rst_q = 1'b0;
  logic wfi_q = 1'b0;
  logic [1:0] slot_busy = 2'b00;
  bit first_pc_open = 0;
  bit first_fetch_open = 0;

  always @(posedge clk) begin
    if (`DBGR_CORE.rst_n && !core_rst_q) begin
      dbgr_reset_rise[h] = cycle;
      dbgr_first_pc[h] = 0;
      dbgr_first_fetch[h] = 0;
      dbgr_first_fetch_cycle[h] = 0;
      first_pc_open = 1;
      first_fetch_open = 1;
      slot_busy = 2'b00;
    end
    if (!`DBGR_CORE.rst_n && core_rst_q) dbgr_reset_fall[h] = cycle;
    core_rst_q = `DBGR_CORE.rst_n;

    // The tile passes haltreq on while it holds the core in reset.
    if (`DBGR_CORE.dbg_halt_req === 1'b1 && !halt_req_q) begin
      dbgr_halt_req_rise[h] = cycle;
      dbgr_busy_at_halt_req[h] = int'(slot_busy[0]) + int'(slot_busy[1]);
      dbgr_wfi_at_halt_req[h] = `DBGR_CORE.rst_n && `DBGR_CORE.trace_wfi_wait;
      dbgr_event_at_halt_req[h] = `DBGR_CORE.trace_event_bit;
    end
    halt_req_q = `DBGR_CORE.dbg_halt_req === 1'b1;

    if (`DBGR_CORE.rst_n) begin
      // SLOTS
      // The count of a cycle is taken before its responses free their slots.
      dbgr_busy[h] = int'(slot_busy[0]) + int'(slot_busy[1]);
      if (`DBGR_CORE.dbg_halted && !halted_q) begin
        dbgr_halted_rise[h] = cycle;
        dbgr_busy_at_halted[h] = dbgr_busy[h];
        dbgr_event_at_halted[h] = `DBGR_CORE.trace_event_bit;
      end
      if (`DBGR_CORE.dbg_cmd_abort) begin
        dbgr_abort_cycle[h] = cycle;
        dbgr_busy_at_abort[h] = dbgr_busy[h];
      end
      if (`DBGR_CORE.dbg_done_valid) dbgr_done_cycle[h] = cycle;
      if (`DBGR_CORE.dbg_resume_ack) dbgr_resume_acks[h]++;
      if (`DBGR_CORE.irq_timer && !timer_q) dbgr_timer_rise[h] = cycle;
      if (`DBGR_CORE.event_pulse) dbgr_event_pulse_cycle[h] = cycle;
      for (int s = 0; s < 2; s++) begin
        if (`DBGR_CORE.m_data_rsp_valid[s]) begin
          slot_busy[s] = 1'b0;
          dbgr_rsp_last[h] = cycle;
        end
      end
      if (`DBGR_CORE.m_data_req_valid && `DBGR_CORE.m_data_req_ready) begin
        slot_busy[`DBGR_CORE.m_data_req_tag] = 1'b1;
        dbgr_requests[h]++;
      end
      if (`DBGR_CORE.m_fetch_req_valid && first_fetch_open) begin
        first_fetch_open = 0;
        dbgr_first_fetch[h] = `DBGR_CORE.m_fetch_req_addr;
        dbgr_first_fetch_cycle[h] = cycle;
      end
      if (`DBGR_CORE.trace_wfi_wait && !wfi_q) dbgr_wfi_since[h] = cycle;
      if (!`DBGR_CORE.trace_wfi_wait) dbgr_wfi_since[h] = 0;

      // TRACE
      if (`DBGR_CORE.trace_valid && (`DBGR_CORE.trace_pc < DBGR_PROGRAM_AREA
                                     || `DBGR_CORE.trace_pc >= DBGR_PROGRAM_AREA_END)) begin
        if (first_pc_open) begin
          first_pc_open = 0;
          dbgr_first_pc[h] = `DBGR_CORE.trace_pc;
        end
        if (`DBGR_CORE.trace_trap) begin
          dbgr_trap_cycle[h] = cycle;
          dbgr_trap_pc[h] = `DBGR_CORE.trace_pc;
          dbgr_trap_cause[h] = `DBGR_CORE.trace_cause;
          if (`DBGR_CORE.trace_cause == DBGR_MCAUSE_TIMER) begin
            dbgr_timer_traps[h]++;
            dbgr_timer_trap_cycle[h] = cycle;
            dbgr_timer_trap_pc[h] = `DBGR_CORE.trace_pc;
          end
        end else begin
          dbgr_retired[h]++;
          for (int k = 0; k < 2; k++)
          if (`DBGR_CORE.trace_pc == dbgr_watch_pc[h][k]) dbgr_watch_cycle[h][k] = cycle;
          if (`DBGR_CORE.trace_rd_we && `DBGR_CORE.trace_rd != 0)
            dbgr_regs[h][`DBGR_CORE.trace_rd] = `DBGR_CORE.trace_rd_data;
        end
      end
      for (int s = 0; s < 2; s++)
      if (`DBGR_CORE.trace_lwb_valid[s])
        dbgr_regs[h][`DBGR_CORE.trace_lwb_rd[5*s+:5]] = `DBGR_CORE.trace_lwb_data[32*s+:32];
      if (`DBGR_CORE.trace_vwb_valid)
        dbgr_regs[h][`DBGR_CORE.trace_vwb_rd] = `DBGR_CORE.trace_vwb_data;
    end
    halted_q = `DBGR_CORE.rst_n && `DBGR_CORE.dbg_halted;
    timer_q = `DBGR_CORE.rst_n && `DBGR_CORE.irq_timer;
    wfi_q = `DBGR_CORE.rst_n && `DBGR_CORE.trace_wfi_wait;
  end
  `undef DBGR_CORE
end
`endif

// Cases that read the probes fail in a build that has none
function automatic bit dbgr_probes_present();
`ifdef TRI_GATE_TOP
  tb_error("this case watches tri_core ports, which the gate-level build does not have");
  return 0;
`else
  return 1;
`endif
endfunction

// SYMBOLS
// The program's nm -n table, +syms
logic [31:0] dbgr_symbol[string];

task automatic dbgr_read_symbols();
  string path;
  int fd;
  string line;
  if (!$value$plusargs("syms=%s", path)) begin
    tb_error("no symbol table (+syms)");
    return;
  end
  fd = $fopen(path, "r");
  if (fd == 0) begin
    tb_error($sformatf("cannot open the symbol table %s", path));
    return;
  end
  while ($fgets(
      line, fd
  ) > 0) begin
    logic [31:0] a;
    string kind, name;
    if (line.len() > 0 && line.getc(0) == " ") continue;
    if ($sscanf(line, "%h %s %s", a, kind, name) != 3) begin
      tb_error($sformatf("unparsed symbol line '%s'", line));
      continue;
    end
    dbgr_symbol[name] = a;
  end
  $fclose(fd);
endtask

function automatic logic [31:0] dbgr_sym(string name);
  if (!dbgr_symbol.exists(name)) begin
    tb_error($sformatf("symbol %s not in the table", name));
    return 32'hFFFF_FFFF;
  end
  return dbgr_symbol[name];
endfunction

// DEBUGGER STEPS
function automatic logic [31:0] dbgr_select(int hart);
  return (32'(hart) << DMCONTROL_HARTSELLO) | DBGR_DMACTIVE;
endfunction

task automatic dbgr_control(logic [31:0] value);
  dmi_write(DMI_DMCONTROL, value | DBGR_DMACTIVE);
endtask

// Selects the harts of mask through the window, with hartsel at its lowest hart since
// hartsel is always selected too
task automatic dbgr_window(logic [15:0] mask, logic [31:0] extra = 0);
  int first;
  first = 0;
  while (first < 15 && !mask[first]) first++;
  dmi_write(DMI_HAWINDOWSEL, 0);
  dmi_write(DMI_HAWINDOW, 32'(mask));
  dbgr_control(DBGR_HASEL | (32'(first) << DMCONTROL_HARTSELLO) | extra);
endtask

// dmstatus over the harts of mask, without touching haltreq or ndmreset
task automatic dbgr_status(logic [15:0] mask, output logic [31:0] value,
                           input logic [31:0] keep = 0);
  dbgr_window(mask, keep);
  dmi_read(DMI_DMSTATUS, value);
endtask

task automatic dbgr_read(int hart, logic [15:0] regno, output logic [31:0] value);
  logic [2:0] cmderr;
  dbg_read_reg(hart, regno, value, cmderr);
  if (cmderr != 0)
    tb_error($sformatf("hart %0d: read of register %h ended with cmderr %0d", hart, regno, cmderr));
endtask

task automatic dbgr_write(int hart, logic [15:0] regno, logic [31:0] value);
  logic [2:0] cmderr;
  dbg_write_reg(hart, regno, value, cmderr);
  if (cmderr != 0)
    tb_error($sformatf("hart %0d: write of register %h ended with cmderr %0d", hart, regno, cmderr
             ));
endtask

// Waits for haltsum0 to show the hart halted.
task automatic dbgr_wait_halted(int hart, output bit halted, input int timeout = 20000);
  logic [31:0] sum;
  longint unsigned begin_cycle;
  begin_cycle = cycle;
  do begin
    dmi_read(DMI_HALTSUM0, sum);
    halted = sum[hart];
  end while (!halted && cycle - begin_cycle < timeout);
  if (!halted) tb_error($sformatf("hart %0d not halted after %0d cycles", hart, timeout));
endtask

// Waits past a negative edge until the cycle count reaches the target, so that a host
// transfer queued then leaves at the next clock edge whatever else ran in this one.
task automatic dbgr_wait_cycle(longint unsigned target);
  while (cycle < target) begin
    @(negedge clk);
    #1;
  end
endtask

// Waits for the next retire of pc on watch slot k.
task automatic dbgr_wait_retire(int hart, int k, logic [31:0] pc, output longint unsigned at,
                                input int timeout = 20000);
  longint unsigned begin_cycle;
  begin_cycle = cycle;
  dbgr_watch_pc[hart][k] = pc;
  dbgr_watch_cycle[hart][k] = 0;
  while (dbgr_watch_cycle[hart][k] == 0 && cycle - begin_cycle < timeout) @(posedge clk);
  at = dbgr_watch_cycle[hart][k];
  if (at == 0) tb_error($sformatf("hart %0d never retired %h", hart, pc));
endtask

// Waits for the first trap record of cause at pc after the cycle given.
task automatic dbgr_wait_trap(int hart, logic [31:0] pc, logic [31:0] cause, longint unsigned after,
                              output longint unsigned at, input int timeout = 20000);
  longint unsigned begin_cycle;
  begin_cycle = cycle;
  at = 0;
  while (cycle - begin_cycle < timeout) begin
    if (dbgr_trap_cycle[hart] > after && dbgr_trap_pc[hart] == pc && dbgr_trap_cause[hart] == cause)
    begin
      at = dbgr_trap_cycle[hart];
      break;
    end
    @(posedge clk);
  end
  if (at == 0) tb_error($sformatf("hart %0d never trapped with cause %h at %h", hart, cause, pc));
endtask

// Sends haltreq so that it reaches the core at the target cycle, given the
// latency from the transfer to the core port, waits for the halt and clears
// the request. The latency is updated from what the core saw.
task automatic dbgr_halt_at(int hart, longint unsigned target, inout int latency,
                            output longint unsigned arrival);
  longint unsigned issue;
  bit halted;
  issue = target - latency;
  if (issue <= cycle) begin
    tb_error(
        $sformatf(
        "hart %0d: haltreq for cycle %0d would leave at %0d, now is %0d", hart, target, issue, cycle
        ));
    issue = cycle + 1;
  end
  dbgr_wait_cycle(issue);
  dmi_write(DMI_DMCONTROL, DBGR_HALTREQ | dbgr_select(hart));
  dbgr_wait_halted(hart, halted);
  dmi_write(DMI_DMCONTROL, dbgr_select(hart));
  arrival = dbgr_halt_req_rise[hart];
  if (arrival < issue) tb_error($sformatf("hart %0d: no haltreq seen at the core", hart));
  else latency = int'(arrival - issue);
endtask

// Halts the hart with the debugger's own sequence and returns dpc.
task automatic dbgr_halt(int hart, output logic [31:0] dpc);
  dbg_halt(16'(1 << hart));
  dbgr_read(hart, DBGR_DPC, dpc);
endtask

task automatic dbgr_resume(int hart);
  dbg_resume(16'(1 << hart));
endtask

task automatic dbgr_stop_program();
  host.write32(MBOX_ARG, 32'h1);
  wait_program();
endtask

// A hart outside +harts, which wait_program does not wait for, may still be
// finishing its last pass, so its mailbox is polled until it reports.
task automatic dbgr_expect_pass(int hart, input int timeout = 20000);
  logic [31:0] value;
  longint unsigned begin_cycle;
  begin_cycle = cycle;
  do begin
    repeat (100) @(posedge clk);
    host.read32(MBOX_STATUS + 20'(4 * hart), value);
  end while (value == 0 && cycle - begin_cycle < timeout);
  if (value != MBOX_PASS) tb_error($sformatf("hart %0d reported %h", hart, value));
endtask

// Loads the corner program on the harts of +harts and lets every running hart
// go round its loop a few times.
task automatic dbgr_corner_start(int warm_hart = 0);
  longint unsigned at;
  dbgr_read_symbols();
  dbg_activate();
  start_program();
  host.gap = 0;
  for (int pass = 0; pass < 3; pass++) dbgr_wait_retire(warm_hart, 0, dbgr_sym("loop"), at, 60000);
endtask

function automatic string dbgr_offsets(int offsets[$]);
  string text;
  text = "";
  foreach (offsets[i]) text = {text, $sformatf("%s%0d", i == 0 ? "" : " ", offsets[i])};
  return text;
endfunction

// HALT AGAINST A TRAP
// The loop reaches an ecall SLED nops after its marker. A calibration pass
// gives the ecall's execute cycle from its trap record, two cycles before
// writeback, and the sweep lands haltreq at the core from eight cycles before
// that cycle to six after. The hart acts on haltreq a fixed number of cycles
// after it reaches its port. That delay is taken from the halts that land on
// the nops just before the ecall, two bytes each, so the halt taken in the
// ecall's own execute cycle is known. There the halt must win with dpc at the
// ecall and no trap taken. Later halts find the trap taken and the hart in the
// handler.
task automatic test_dbgr_trap();
  localparam int HART = 0;
  int offsets[$] = '{-8, -3, -2, -1, 0, 1, 2, 3, 6};
  int latency;
  int delta[2];
  int landed[$];
  bit took[$];
  bit ahead[$];
  logic [31:0] dpcs[$];
  logic [31:0] causes[$];
  logic [31:0] epcs[$];
  int delay;
  int exact;
  int trapped;
  logic [31:0] mark, ecall, handler, handler_end;
  longint unsigned mark_cycle, trap_cycle;
  if (!dbgr_probes_present()) return;
  dbgr_corner_start();
  mark = dbgr_sym("dbgr_mark_trap");
  ecall = dbgr_sym("dbgr_ecall");
  handler = dbgr_sym("trap_entry");
  handler_end = dbgr_sym("trap_fail");

  // Calibration
  for (int pass = 0; pass < 2; pass++) begin
    dbgr_wait_retire(HART, 0, mark, mark_cycle);
    dbgr_wait_trap(HART, ecall, DBGR_MCAUSE_ECALL, mark_cycle, trap_cycle);
    delta[pass] = int'(trap_cycle - 2 - mark_cycle);
  end
  if (delta[0] != delta[1])
    tb_error($sformatf(
             "ecall reached execute %0d and %0d cycles after the marker", delta[0], delta[1]));
  tb_info($sformatf("ecall in execute %0d cycles after the marker retires", delta[1]));

  latency = 12;
  foreach (offsets[i]) begin
    logic [31:0] dcsr, dpc, mcause, mepc;
    longint unsigned arrival;
    dbgr_wait_retire(HART, 0, mark, mark_cycle);
    dbgr_halt_at(HART, mark_cycle + delta[1] + longint'(offsets[i]), latency, arrival);
    landed.push_back(int'(arrival) - int'(mark_cycle) - delta[1]);
    took.push_back(dbgr_trap_cycle[HART] > mark_cycle && dbgr_trap_pc[HART] == ecall);
    ahead.push_back(!took[i]);
    dbgr_read(HART, DBGR_DCSR, dcsr);
    dbgr_read(HART, DBGR_DPC, dpc);
    dbgr_read(HART, DBGR_MCAUSE, mcause);
    dbgr_read(HART, DBGR_MEPC, mepc);
    dpcs.push_back(dpc);
    causes.push_back(mcause);
    epcs.push_back(mepc);
    tb_info($sformatf(
            "trap sweep: haltreq at the port %0d cycles from the ecall's cycle, dpc %h, trap %0d",
            landed[i],
            dpc,
            took[i]
            ));
    if (dcsr[8:6] != DBGR_CAUSE_HALTREQ)
      tb_error($sformatf("trap sweep at %0d: dcsr.cause %0d", landed[i], dcsr[8:6]));
    dbgr_resume(HART);
  end

  dbgr_sled_delay(landed, ahead, dpcs, ecall, delay);
  exact = 0;
  trapped = 0;
  foreach (landed[i]) begin
    int at;
    at = landed[i] + delay;
    if (at < 0) begin
      if (took[i] || dpcs[i] != ecall - 32'(DBGR_NOP_BYTES * -at) && dpcs[i] >= (ecall & ~32'h1F))
        tb_error(
            $sformatf(
            "haltreq taken %0d cycles before the ecall: dpc %h, trap %0d", -at, dpcs[i], took[i]));
    end else if (at == 0) begin
      exact++;
      if (took[i] || dpcs[i] != ecall)
        tb_error($sformatf(
                 "haltreq taken in the ecall's cycle: dpc %h, trap %0d, expected dpc %h and no trap",
                 dpcs[i],
                 took[i],
                 ecall
                 ));
    end else begin
      trapped++;
      if (!took[i] || dpcs[i] < handler || dpcs[i] >= handler_end || causes[i] != DBGR_MCAUSE_ECALL
          || epcs[i] != ecall)
        tb_error($sformatf(
                 "haltreq taken %0d cycles after the ecall: trap %0d, dpc %h, mcause %h, mepc %h",
                 at,
                 took[i],
                 dpcs[i],
                 causes[i],
                 epcs[i]
                 ));
    end
  end
  $display(
      "DEBUG haltreq against a trap: port offsets %s, taken %0d cycles after the port, %0d in the ecall's cycle, %0d after the trap",
      dbgr_offsets(offsets), delay, exact, trapped);
  if (exact == 0) tb_error("no haltreq was taken in the ecall's cycle");
  if (trapped == 0) tb_error("no haltreq came after the trap");
  dbgr_stop_program();
endtask

// The cycles from haltreq at the core port to the halt, from the halts that
// landed on the nops in the line of the event instruction. Every such halt
// must give the same figure, and one is needed.
task automatic dbgr_sled_delay(int landed[$], bit early[$], logic [31:0] dpcs[$],
                               logic [31:0] event_pc, output int delay);
  int found;
  delay = 0;
  found = 0;
  foreach (landed[i]) begin
    int d;
    if (!early[i] || dpcs[i] > event_pc || dpcs[i] < (event_pc & ~32'h1F)) continue;
    d = -landed[i] - int'(event_pc - dpcs[i]) / DBGR_NOP_BYTES;
    if (found > 0 && d != delay)
      tb_error($sformatf("halts on the nops give %0d and %0d cycles from the port", delay, d));
    delay = d;
    found++;
  end
  if (found == 0) tb_error($sformatf("no halt landed on the nops before %h", event_pc));
endtask

// Whether pc is a nop of a corner's run, far enough from the marker that an
// interrupt which became pending in a handler has been taken at the mret's target
// before it.
function automatic bit dbgr_in_sled(logic [31:0] pc);
  string corners[$] = '{"trap", "trigger", "loads", "divide"};
  string events[$] = '{"dbgr_ecall", "dbgr_target", "dbgr_load1", "dbgr_divide"};
  foreach (corners[i])
  if (pc >= dbgr_sym({"dbgr_mark_", corners[i]}) + 8 && pc < dbgr_sym(events[i])) return 1;
  return 0;
endfunction

// HALT AGAINST AN INTERRUPT
// The testbench sets mtimecmp ahead of mtime. A calibration interrupt, taken
// in the loop's nops, gives the cycles from irq_timer at the core port to the
// cycle the interrupt is taken, and halts on the nops before the loop's ecall
// give the cycles from haltreq at the port to the halt. The sweep then has
// the hart take haltreq from two cycles before the interrupt's cycle to ten
// after. In and before that cycle the halt wins: no interrupt is taken,
// mip.MTIP reads 1, and the interrupt is taken once the hart resumes. Later,
// the hart halts in the handler with mcause set. The loop's handlers run with
// interrupts off and hold back an interrupt that becomes pending there, so the
// calibration is repeated until its interrupt is taken on a nop, and a halt in
// the interrupt's cycle counts only when it finds the hart on a nop with
// mstatus.MIE set. That offset is tried again until it does.
task automatic test_dbgr_irq();
  localparam int HART = 0;
  localparam int AHEAD = 600;
  localparam int RETRIES = 4;
  localparam int CALIBRATIONS = 10;
  int offsets[$] = '{-2, -1, 0, 1, 2, 3, 10};
  int latency;
  int rise_delay;
  int irq_delay;
  int halt_delay;
  int exact;
  int taken;
  int retries;
  logic [31:0] handler, handler_end;
  logic [19:0] mtimecmp;
  if (!dbgr_probes_present()) return;
  dbgr_corner_start();
  handler = dbgr_sym("trap_entry");
  handler_end = dbgr_sym("trap_fail");
  mtimecmp = SYNC_MTIMECMP + 20'(8 * HART);
  latency = 12;
  dbgr_measure_delay(HART, latency, halt_delay);
  rise_delay = 0;
  irq_delay = -1;
  exact = 0;
  taken = 0;
  retries = 0;
  for (int i = -1; i < offsets.size(); i++) begin
    logic [63:0] now_time, compare;
    longint unsigned now_cycle, due, arrival;
    logic [31:0] dcsr, dpc, mcause, mip, mstatus;
    int timer_traps;
    int landed;
    dbgr_wait_cycle(cycle + 1);
    now_time = dut.mtime;
    now_cycle = cycle;
    compare = now_time + AHEAD;
    due = now_cycle + AHEAD;
    timer_traps = dbgr_timer_traps[HART];
    host.write32(mtimecmp, compare[31:0]);
    host.write32(mtimecmp + 4, compare[63:32]);

    // Calibration, repeated until the interrupt is taken on a nop
    if (i < 0) begin
      while (dbgr_timer_traps[HART] == timer_traps && cycle < due + 2000) @(posedge clk);
      if (dbgr_timer_traps[HART] == timer_traps) begin
        tb_error("the calibration interrupt was not taken");
        break;
      end
      rise_delay = int'(dbgr_timer_rise[HART]) - int'(due);
      repeat (300) @(posedge clk);
      if (!dbgr_in_sled(dbgr_timer_trap_pc[HART])) begin
        if (retries == CALIBRATIONS) begin
          tb_error($sformatf("no calibration interrupt in %0d was taken on a nop", CALIBRATIONS));
          break;
        end
        retries++;
        i--;
        continue;
      end
      irq_delay = int'(dbgr_timer_trap_cycle[HART] - 2 - dbgr_timer_rise[HART]);
      tb_info($sformatf(
              "irq_timer reaches the core %0d cycles after mtime reaches mtimecmp, and the interrupt is taken %0d cycles later",
              rise_delay,
              irq_delay
              ));
      retries = 0;
      continue;
    end

    dbgr_halt_at(HART, due + longint'(rise_delay + irq_delay - halt_delay + offsets[i]), latency,
                 arrival);
    landed = int'(arrival) + halt_delay - int'(due) - rise_delay - irq_delay;
    dbgr_read(HART, DBGR_DCSR, dcsr);
    dbgr_read(HART, DBGR_DPC, dpc);
    dbgr_read(HART, DBGR_MCAUSE, mcause);
    dbgr_read(HART, DBGR_MIP, mip);
    dbgr_read(HART, DBGR_MSTATUS, mstatus);
    tb_info($sformatf(
            "interrupt sweep: haltreq taken %0d cycles from the interrupt's, dpc %h, interrupts %0d",
            landed,
            dpc,
            dbgr_timer_traps[HART] - timer_traps
            ));
    if (dcsr[8:6] != DBGR_CAUSE_HALTREQ)
      tb_error($sformatf("interrupt sweep at %0d: dcsr.cause %0d", landed, dcsr[8:6]));
    if (dbgr_timer_traps[HART] == timer_traps) begin
      if (!(mip & DBGR_MIP_MTIP))
        tb_error($sformatf(
                 "haltreq taken %0d cycles from the interrupt: no interrupt and mip %h", landed, mip
                 ));
      if (landed == 0 && dbgr_in_sled(dpc) && mstatus[3]) exact++;
      else if (landed == 0 && retries < RETRIES) begin
        retries++;
        offsets.push_back(0);
      end
      dbgr_resume(HART);
      while (dbgr_timer_traps[HART] == timer_traps && cycle < due + 4000) @(posedge clk);
      if (dbgr_timer_traps[HART] == timer_traps)
        tb_error(
            $sformatf(
            "haltreq taken %0d cycles from the interrupt: the pending interrupt was lost", landed));
    end else begin
      taken++;
      if (landed <= 0)
        tb_error(
            $sformatf(
            "haltreq taken %0d cycles from the interrupt: the interrupt was taken first", landed));
      if (mcause != DBGR_MCAUSE_TIMER || dpc < handler || dpc >= handler_end)
        tb_error(
            $sformatf(
            "haltreq taken %0d cycles after the interrupt: mcause %h, dpc %h", landed, mcause, dpc
            ));
      dbgr_resume(HART);
    end
    repeat (300) @(posedge clk);
    if (dbgr_timer_traps[HART] != timer_traps + 1)
      tb_error($sformatf(
               "%0d timer interrupts taken for one mtimecmp", dbgr_timer_traps[HART] - timer_traps
               ));
  end
  $display(
      "DEBUG haltreq against an interrupt: offsets %s from the interrupt's cycle, %0d in that cycle with interrupts enabled, %0d after the interrupt was taken",
      dbgr_offsets(offsets), exact, taken);
  if (exact == 0) tb_error("no haltreq was taken in the cycle the interrupt was");
  if (taken == 0) tb_error("no haltreq came after the interrupt");
  dbgr_stop_program();
endtask

// Cycles from haltreq at the core port to the halt, from two halts on the
// nops before the loop's ecall
task automatic dbgr_measure_delay(int hart, inout int latency, output int delay);
  int offsets[2] = '{-4, -3};
  int landed[$];
  bit ahead[$];
  logic [31:0] dpcs[$];
  logic [31:0] mark, ecall, dpc;
  longint unsigned mark_cycle, trap_cycle, arrival;
  int delta;
  mark = dbgr_sym("dbgr_mark_trap");
  ecall = dbgr_sym("dbgr_ecall");
  dbgr_wait_retire(hart, 0, mark, mark_cycle);
  dbgr_wait_trap(hart, ecall, DBGR_MCAUSE_ECALL, mark_cycle, trap_cycle);
  delta = int'(trap_cycle - 2 - mark_cycle);
  for (int pass = -1; pass < 2; pass++) begin
    dbgr_wait_retire(hart, 0, mark, mark_cycle);
    dbgr_halt_at(hart, mark_cycle + longint'(delta + (pass < 0 ? -12 : offsets[pass])), latency,
                 arrival);
    dbgr_read(hart, DBGR_DPC, dpc);
    if (pass >= 0) begin
      landed.push_back(int'(arrival) - int'(mark_cycle) - delta);
      ahead.push_back(!(dbgr_trap_cycle[hart] > mark_cycle && dbgr_trap_pc[hart] == ecall));
      dpcs.push_back(dpc);
    end
    dbgr_resume(hart);
  end
  dbgr_sled_delay(landed, ahead, dpcs, ecall, delay);
  tb_info($sformatf("haltreq taken %0d cycles after it reaches the core port", delay));
endtask

// HALT AGAINST A TRIGGER
// Trigger 0 (action 1) matches the execute address of the loop's target
// instruction. A pass with the trigger off gives the target's execute cycle,
// and halts on the nops before the loop's ecall give the cycles from haltreq
// at the port to the halt. The sweep has the hart take haltreq from seven
// cycles before the target's cycle to three after. From that cycle on the
// trigger wins, with cause 2, dpc at the target and hit0 set. Before it the
// halt wins at the nop then in execute with cause 3, and the trigger then
// halts the resumed hart at the target.
task automatic test_dbgr_trigger();
  localparam int HART = 0;
  int offsets[$] = '{-7, -3, -2, -1, 0, 1, 3};
  int latency;
  int delta;
  int delay;
  int exact;
  int early;
  logic [31:0] mark, target, dpc;
  longint unsigned mark_cycle, target_cycle;
  if (!dbgr_probes_present()) return;
  dbgr_corner_start();
  mark = dbgr_sym("dbgr_mark_trigger");
  target = dbgr_sym("dbgr_target");
  latency = 12;
  dbgr_measure_delay(HART, latency, delay);
  dbgr_wait_retire(HART, 0, mark, mark_cycle);
  dbgr_wait_retire(HART, 1, target, target_cycle);
  delta = int'(target_cycle - 2 - mark_cycle);
  tb_info($sformatf("target in execute %0d cycles after the marker retires", delta));

  exact = 0;
  early = 0;
  dbgr_halt(HART, dpc);
  foreach (offsets[i]) begin
    logic [31:0] dcsr, tdata1;
    longint unsigned arrival;
    int landed;
    bit halted;
    // Leave the stretch between the marker and the target before arming.
    while (dpc >= mark && dpc <= target) begin
      dbgr_resume(HART);
      repeat (300) @(posedge clk);
      dbgr_halt(HART, dpc);
    end
    dbgr_write(HART, DBGR_TSELECT, 0);
    dbgr_write(HART, DBGR_TDATA2, target);
    dbgr_write(HART, DBGR_TDATA1, DBGR_TRIGGER_ARMED);
    dbgr_resume(HART);
    dbgr_wait_retire(HART, 0, mark, mark_cycle);
    dbgr_halt_at(HART, mark_cycle + longint'(delta - delay + offsets[i]), latency, arrival);
    landed = int'(arrival) + delay - int'(mark_cycle) - delta;
    dbgr_read(HART, DBGR_DCSR, dcsr);
    dbgr_read(HART, DBGR_DPC, dpc);
    dbgr_read(HART, DBGR_TDATA1, tdata1);
    tb_info($sformatf(
            "trigger sweep: haltreq taken %0d cycles from the target's cycle, cause %0d, dpc %h",
            landed,
            dcsr[8:6],
            dpc
            ));
    if (landed == 0) exact++;
    if (landed < 0) begin
      early++;
      if (dcsr[8:6] != DBGR_CAUSE_HALTREQ || dpc < mark || dpc >= target
          || dpc >= (target & ~32'h1F) && dpc != target - 32'(DBGR_NOP_BYTES * -landed))
        tb_error(
            $sformatf(
            "haltreq taken %0d cycles before the target: cause %0d, dpc %h", -landed, dcsr[8:6], dpc
            ));
      if (tdata1 & DBGR_HIT0) tb_error("hit0 set by a halt before the target");
      dbgr_resume(HART);
      dbgr_wait_halted(HART, halted);
      dbgr_read(HART, DBGR_DCSR, dcsr);
      dbgr_read(HART, DBGR_DPC, dpc);
      dbgr_read(HART, DBGR_TDATA1, tdata1);
      if (dcsr[8:6] != DBGR_CAUSE_TRIGGER || dpc != target)
        tb_error($sformatf(
                 "after an early halt the trigger halted with cause %0d at %h", dcsr[8:6], dpc));
    end else if (dcsr[8:6] != DBGR_CAUSE_TRIGGER || dpc != target) begin
      tb_error($sformatf(
               "haltreq taken %0d cycles from the target: cause %0d, dpc %h, expected cause 2 at %h",
               landed,
               dcsr[8:6],
               dpc,
               target
               ));
    end
    if (!(tdata1 & DBGR_HIT0))
      tb_error($sformatf("hit0 clear after the trigger halt (tdata1 %h)", tdata1));
    dbgr_write(HART, DBGR_TDATA1, 0);
    dbgr_resume(HART);
    repeat (100) @(posedge clk);
    dbgr_halt(HART, dpc);
  end
  dbgr_resume(HART);
  $display(
      "DEBUG haltreq against a trigger: offsets %s from the target's cycle, %0d in that cycle, %0d before the target",
      dbgr_offsets(offsets), exact, early);
  if (exact == 0) tb_error("no haltreq was taken in the target's cycle");
  if (early == 0) tb_error("no haltreq halted the hart before the target");
  dbgr_stop_program();
endtask

// HALT WITH TWO REMOTE LOADS OUTSTANDING
// The loop loads a word of tile 1 and a word of tile 2 back to back. Before
// every pass the testbench writes new values to both and a marker value into
// their destination registers, and haltreq reaches the core from two cycles
// before the first load's execute cycle to eight after. The hart must report
// halted with no request outstanding, and each destination must hold the new
// value once its load is older than dpc and the marker value otherwise. The
// hart is resumed outside the stretch from the marker to the loads, so it
// runs no load between the marker value and the halt.
task automatic test_dbgr_loads();
  localparam int HART = 0;
  int latency;
  int delta;
  int both;
  logic [31:0] mark, load1, load2, dpc;
  longint unsigned mark_cycle, load_cycle;
  if (!dbgr_probes_present()) return;
  dbgr_corner_start();
  mark = dbgr_sym("dbgr_mark_loads");
  load1 = dbgr_sym("dbgr_load1");
  load2 = dbgr_sym("dbgr_load2");
  dbgr_wait_retire(HART, 0, mark, mark_cycle);
  dbgr_wait_retire(HART, 1, load1, load_cycle);
  delta = int'(load_cycle - 2 - mark_cycle);
  latency = 12;
  both = 0;
  dbgr_halt(HART, dpc);
  for (int offset = -10; offset <= 8; offset += offset < -2 ? 8 : 1) begin
    logic [31:0] a_reg, b_reg, value_a, value_b, marker_a, marker_b;
    longint unsigned arrival;
    int landed;
    while (dpc >= mark && dpc <= load2 + 4) begin
      dbgr_resume(HART);
      repeat (300) @(posedge clk);
      dbgr_halt(HART, dpc);
    end
    value_a = 32'hA000_0000 | 32'(rng.next() & 32'hFFFF);
    value_b = 32'hB000_0000 | 32'(rng.next() & 32'hFFFF);
    marker_a = 32'hA4A4_0000 | 32'(offset & 'hFF);
    marker_b = 32'hA5A5_0000 | 32'(offset & 'hFF);
    host.write32(DBGR_WORD_A, value_a);
    host.write32(DBGR_WORD_B, value_b);
    dbgr_write(HART, REGNO_GPR0 + 14, marker_a);
    dbgr_write(HART, REGNO_GPR0 + 15, marker_b);
    dbgr_resume(HART);
    dbgr_wait_retire(HART, 0, mark, mark_cycle);
    dbgr_halt_at(HART, mark_cycle + delta + longint'(offset), latency, arrival);
    landed = int'(arrival) - int'(mark_cycle) - delta;
    dbgr_read(HART, DBGR_DPC, dpc);
    dbgr_read(HART, REGNO_GPR0 + 14, a_reg);
    dbgr_read(HART, REGNO_GPR0 + 15, b_reg);
    tb_info($sformatf(
            "load sweep: haltreq at %0d from the first load's cycle, %0d outstanding, dpc %h",
            landed,
            dbgr_busy_at_halt_req[HART],
            dpc
            ));
    if (dbgr_busy_at_halt_req[HART] == 2) both++;
    if (dbgr_busy_at_halted[HART] != 0)
      tb_error($sformatf(
               "hart reported halted with %0d requests outstanding", dbgr_busy_at_halted[HART]));
    if (a_reg !== (dpc > load1 ? value_a : marker_a) || b_reg !== (dpc > load2 ? value_b : marker_b))
      tb_error($sformatf(
               "halt at %h after haltreq at %0d: a4 %h and a5 %h, loads of %h and %h",
               dpc,
               landed,
               a_reg,
               b_reg,
               value_a,
               value_b
               ));
  end
  dbgr_resume(HART);
  $display(
      "DEBUG halt with remote loads outstanding: %0d of 12 halt requests met both loads in flight",
      both);
  if (both == 0) tb_error("no haltreq reached the core with both loads outstanding");
  dbgr_stop_program();
endtask

// HALT DURING A DIVIDE
// A pass with no halt gives the cycles the divide spends in execute, from the
// retires of the nop before it and of the divide itself, and halts on the nops
// before the loop's ecall give the cycles from haltreq at the port to the
// halt. The sweep has the hart take haltreq from before the divide enters
// execute to after it leaves. A halt taken while the divide is in execute
// abandons it: dpc is the divide and its destination still holds the marker
// value. After the resume the divide runs again in full and writes the
// quotient. Halts on either side find the divide not yet run or complete.
task automatic test_dbgr_divide();
  localparam int HART = 0;
  localparam logic [31:0] MARKER = 32'hD1D1_D1D1;
  int latency;
  int delay;
  int first;
  int last;
  int during;
  int offsets[$];
  logic [31:0] mark, divide, dpc;
  longint unsigned mark_cycle, before_cycle, divide_cycle;
  if (!dbgr_probes_present()) return;
  dbgr_corner_start();
  mark = dbgr_sym("dbgr_mark_divide");
  divide = dbgr_sym("dbgr_divide");
  latency = 12;
  dbgr_measure_delay(HART, latency, delay);

  // Execute cycles of the divide, counted from the marker's retire
  dbgr_wait_retire(HART, 0, mark, mark_cycle);
  dbgr_watch_pc[HART][0] = divide - DBGR_NOP_BYTES;
  dbgr_watch_cycle[HART][0] = 0;
  dbgr_wait_retire(HART, 1, divide, divide_cycle);
  before_cycle = dbgr_watch_cycle[HART][0];
  if (before_cycle == 0 || before_cycle < mark_cycle) begin
    tb_error("the nop before the divide was not seen to retire");
    return;
  end
  first = int'(before_cycle - 2 - mark_cycle) + 1;
  last = int'(divide_cycle - 2 - mark_cycle);
  tb_info($sformatf("divide in execute from %0d to %0d cycles after the marker retires", first,
                    last));
  if (last - first < 4) tb_error($sformatf("divide in execute for %0d cycles", last - first + 1));
  offsets = '{first - 3, first, (first + last) / 2, last - 1, last, last + 1, last + 3};

  during = 0;
  dbgr_halt(HART, dpc);
  foreach (offsets[i]) begin
    logic [31:0] dcsr, quotient;
    longint unsigned arrival, rerun_cycle;
    int landed;
    while (dpc >= mark && dpc <= divide + 4) begin
      dbgr_resume(HART);
      repeat (300) @(posedge clk);
      dbgr_halt(HART, dpc);
    end
    dbgr_write(HART, REGNO_GPR0 + 17, MARKER);
    dbgr_resume(HART);
    dbgr_wait_retire(HART, 0, mark, mark_cycle);
    dbgr_halt_at(HART, mark_cycle + longint'(offsets[i] - delay), latency, arrival);
    landed = int'(arrival) + delay - int'(mark_cycle);
    dbgr_read(HART, DBGR_DCSR, dcsr);
    dbgr_read(HART, DBGR_DPC, dpc);
    dbgr_read(HART, REGNO_GPR0 + 17, quotient);
    tb_info($sformatf(
            "divide sweep: haltreq taken %0d cycles after the marker (divide %0d to %0d), dpc %h, a7 %h",
            landed,
            first,
            last,
            dpc,
            quotient
            ));
    if (dcsr[8:6] != DBGR_CAUSE_HALTREQ)
      tb_error($sformatf("divide sweep at %0d: dcsr.cause %0d", landed, dcsr[8:6]));
    if (landed >= first && landed <= last) begin
      during++;
      if (dpc != divide || quotient !== MARKER)
        tb_error($sformatf(
                 "haltreq taken %0d cycles into the divide: dpc %h, a7 %h, expected dpc %h and a7 %h",
                 landed - first,
                 dpc,
                 quotient,
                 divide,
                 MARKER
                 ));

      // The abandoned divide runs again in full after the resume
      dbgr_watch_pc[HART][1] = divide;
      dbgr_watch_cycle[HART][1] = 0;
      dbgr_resume(HART);
      rerun_cycle = cycle;
      while (dbgr_watch_cycle[HART][1] == 0 && cycle - rerun_cycle < 2000) @(posedge clk);
      if (dbgr_watch_cycle[HART][1] == 0) tb_error("the divide did not retire after the resume");
      dbgr_halt(HART, dpc);
      dbgr_read(HART, REGNO_GPR0 + 17, quotient);
      if (quotient !== DBGR_QUOTIENT)
        tb_error($sformatf("divide run again after the resume: a7 %h, expected %h", quotient,
                           DBGR_QUOTIENT));
    end else if (quotient !== (dpc > divide ? DBGR_QUOTIENT : MARKER)) begin
      tb_error($sformatf("halt at %h: a7 %h", dpc, quotient));
    end
  end
  dbgr_resume(HART);
  $display(
      "DEBUG halt during a divide: divide in execute from %0d to %0d, offsets %s, %0d during the divide",
      first, last, dbgr_offsets(offsets), during);
  if (during == 0) tb_error("no haltreq was taken during the divide");
  dbgr_stop_program();
endtask

// HALT BEHIND A FAULTING INDEXED VECTOR LOAD
// Element 3 of the loop's vluxei32.v falls on the register block. Between the
// cycle the load leaves execute and the cycle its trap is taken, a halt
// request must let the trap happen first: the hart halts at the handler's
// first instruction with mcause 5, mepc at the load, mtval the element's
// address and vstart 3.
task automatic test_dbgr_vector();
  localparam int HART = 0;
  int latency;
  int issued;
  int taken;
  int during;
  logic [31:0] mark, vector, handler, dpc;
  longint unsigned mark_cycle, vector_cycle, trap_cycle;
  if (!dbgr_probes_present()) return;
  dbgr_corner_start();
  mark = dbgr_sym("dbgr_mark_vector");
  vector = dbgr_sym("dbgr_vector");
  handler = dbgr_sym("trap_entry");
  dbgr_wait_retire(HART, 0, mark, mark_cycle);
  dbgr_wait_retire(HART, 1, vector, vector_cycle);
  dbgr_wait_trap(HART, vector, DBGR_MCAUSE_LOAD_FAULT, vector_cycle, trap_cycle);
  issued = int'(vector_cycle - 2 - mark_cycle);
  taken = int'(trap_cycle - 2 - mark_cycle);
  tb_info($sformatf(
          "vector load leaves execute %0d and its trap is taken %0d cycles after the marker",
          issued,
          taken
          ));
  if (taken - issued > 24) tb_error($sformatf("trap %0d cycles after the load", taken - issued));
  latency = 12;
  during = 0;
  dbgr_halt(HART, dpc);
  for (
      int offset = issued - 10;
      offset <= taken + 2;
      offset += offset < issued - 2 ? 8 : offset >= issued + 2 && offset < taken - 4 ? 3 : 1
  ) begin
    logic [31:0] dcsr, mcause, mepc, mtval, vstart;
    longint unsigned arrival;
    int landed;
    bit took;
    while (dpc >= mark && dpc <= vector + 4 || dpc >= handler && dpc < dbgr_sym(
        "trap_fail"
    )) begin
      dbgr_resume(HART);
      repeat (300) @(posedge clk);
      dbgr_halt(HART, dpc);
    end
    dbgr_resume(HART);
    dbgr_wait_retire(HART, 0, mark, mark_cycle);
    dbgr_halt_at(HART, mark_cycle + longint'(offset), latency, arrival);
    landed = int'(arrival) - int'(mark_cycle);
    took = dbgr_trap_cycle[HART] > mark_cycle && dbgr_trap_pc[HART] == vector;
    dbgr_read(HART, DBGR_DCSR, dcsr);
    dbgr_read(HART, DBGR_DPC, dpc);
    tb_info($sformatf(
            "vector sweep: haltreq at %0d from the marker (load %0d, trap %0d), dpc %h",
            landed,
            issued,
            taken,
            dpc
            ));
    if (dcsr[8:6] != DBGR_CAUSE_HALTREQ)
      tb_error($sformatf("vector sweep at %0d: dcsr.cause %0d", landed, dcsr[8:6]));
    if (landed > issued && landed <= taken) begin
      during++;
      dbgr_read(HART, DBGR_MCAUSE, mcause);
      dbgr_read(HART, DBGR_MEPC, mepc);
      dbgr_read(HART, DBGR_MTVAL, mtval);
      dbgr_read(HART, DBGR_VSTART, vstart);
      if (!took || dpc != handler || mcause != DBGR_MCAUSE_LOAD_FAULT || mepc != vector
          || mtval != DBGR_FAULT_ADDR || vstart != DBGR_FAULT_ELEMENT)
        tb_error($sformatf(
                 "haltreq with the vector load in flight: trap %0d, dpc %h, mcause %h, mepc %h, mtval %h, vstart %0d",
                 took,
                 dpc,
                 mcause,
                 mepc,
                 mtval,
                 vstart
                 ));
    end else if (landed < issued && took) begin
      tb_error($sformatf(
               "haltreq before the vector load left execute, yet its trap was taken (dpc %h)", dpc
               ));
    end
  end
  dbgr_resume(HART);
  $display(
      "DEBUG halt behind a faulting indexed load: %0d halt requests while the load was in flight",
      during);
  if (during == 0) tb_error("no haltreq reached the core while the vector load was in flight");
  dbgr_stop_program();
endtask

// REQUESTS THAT MEET AND A HART WAITING FOR FETCH_EN
// Hart 5 has a BOOT_ADDR but no FETCH_EN bit. It halts at once with dpc at
// BOOT_ADDR and starts there when resumed. A write with haltreq and resumereq
// halts hart 0 and leaves it halted, and the same write to the halted hart
// does not resume it.
task automatic test_dbgr_requests();
  localparam int HART = 0;
  localparam int WAITING = 5;
  logic [31:0] dcsr, dpc, status;
  longint unsigned acks, retired;
  bit halted;
  if (!dbgr_probes_present()) return;
  dbgr_corner_start();
  host.write32(CTRL_BOOT_ADDR + 20'(4 * WAITING), entry);

  // Hart waiting for FETCH_EN
  dbgr_halt(WAITING, dpc);
  dbgr_read(WAITING, DBGR_DCSR, dcsr);
  if (dcsr[8:6] != DBGR_CAUSE_HALTREQ || dpc != entry)
    tb_error($sformatf("hart %0d halted before FETCH_EN: cause %0d, dpc %h", WAITING, dcsr[8:6], dpc
             ));
  if (dbgr_retired[WAITING] != 0 || dbgr_first_fetch_cycle[WAITING] != 0)
    tb_error($sformatf("hart %0d fetched or retired before it was resumed", WAITING));

  // haltreq and resumereq in one write to a running hart
  acks = dbgr_resume_acks[HART];
  dmi_write(DMI_DMCONTROL, DBGR_HALTREQ | DBGR_RESUMEREQ | dbgr_select(HART));
  dbgr_wait_halted(HART, halted);
  retired = dbgr_retired[HART];
  repeat (300) @(posedge clk);
  dmi_read(DMI_DMSTATUS, status);
  if (!status[DMSTATUS_ALLHALTED_BIT] || dbgr_retired[HART] != retired || dbgr_resume_acks[HART] != acks)
    tb_error($sformatf(
             "haltreq with resumereq: hart %0d did not stay halted (dmstatus %h)", HART, status));
  dmi_write(DMI_DMCONTROL, dbgr_select(HART));

  // The same write to the halted hart
  dmi_write(DMI_DMCONTROL, DBGR_HALTREQ | DBGR_RESUMEREQ | dbgr_select(HART));
  dmi_read(DMI_DMSTATUS, status);
  if (!status[DMSTATUS_ALLHALTED_BIT])
    tb_error($sformatf("halted hart shows dmstatus %h after haltreq with resumereq", status));
  repeat (300) @(posedge clk);
  dmi_read(DMI_DMSTATUS, status);
  if (!status[DMSTATUS_ALLHALTED_BIT] || dbgr_retired[HART] != retired || dbgr_resume_acks[HART] != acks)
    tb_error($sformatf(
             "halted hart resumed by a write with haltreq and resumereq (dmstatus %h)", status));
  dmi_write(DMI_DMCONTROL, dbgr_select(HART));
  dbgr_resume(HART);
  if (dbgr_resume_acks[HART] != acks + 1) tb_error("hart 0 did not resume once");

  // The waiting hart starts at dpc without its FETCH_EN bit
  dbgr_resume(WAITING);
  repeat (3000) @(posedge clk);
  if (dbgr_first_pc[WAITING] != entry || dbgr_first_fetch[WAITING] != (entry & ~32'h1F))
    tb_error($sformatf(
             "hart %0d resumed with first fetch %h and first retire %h, expected %h",
             WAITING,
             dbgr_first_fetch[WAITING],
             dbgr_first_pc[WAITING],
             entry
             ));
  expect_reg(CTRL_FETCH_EN, 32'(hart_mask), '1, "FETCH_EN after the resume");
  dbgr_stop_program();
  dbgr_expect_pass(WAITING);
endtask

// HALT IN WFI INSIDE THE KERNEL'S BARRIER LOOP
// While the interpolation kernel runs, the testbench halts harts that have
// waited in WFI for a while. A halt that found its hart in WFI must complete
// the WFI: cause 3, the instruction before dpc is the WFI, and the event bit
// is unchanged unless an event arrived meanwhile. Each hart stays halted for
// a while and is resumed, and the kernel's output still matches NumPy.
task automatic test_dbgr_kernel_wfi();
  localparam int WANTED = 3;
  localparam int WAIT_CYCLES = 30;
  int in_wfi;
  int attempts;
  if (!dbgr_probes_present()) return;
  dbg_activate();
  start_program();
  in_wfi = 0;
  attempts = 0;
  fork
    wait_program();
    begin
      while (in_wfi < WANTED && attempts < 40 && !program_done) begin
        int hart;
        logic [31:0] dcsr, dpc, previous;
        bit halted;
        hart = -1;
        while (hart < 0 && !program_done) begin
          @(posedge clk);
          for (int h = 0; h < 16; h++)
          if (dbgr_wfi_since[h] != 0 && cycle - dbgr_wfi_since[h] >= WAIT_CYCLES) hart = h;
        end
        if (hart < 0) break;
        attempts++;
        dmi_write(DMI_DMCONTROL, DBGR_HALTREQ | dbgr_select(hart));
        dbgr_wait_halted(hart, halted);
        dmi_write(DMI_DMCONTROL, dbgr_select(hart));
        dbgr_read(hart, DBGR_DCSR, dcsr);
        dbgr_read(hart, DBGR_DPC, dpc);
        if (dbgr_wfi_at_halt_req[hart]) begin
          in_wfi++;
          previous = {
            mem.read_byte(dpc - 1),
            mem.read_byte(dpc - 2),
            mem.read_byte(dpc - 3),
            mem.read_byte(dpc - 4)
          };
          if (dcsr[8:6] != DBGR_CAUSE_HALTREQ || previous != DBGR_WFI)
            tb_error(
                $sformatf(
                "hart %0d halted in WFI: cause %0d, dpc %h after %h", hart, dcsr[8:6], dpc, previous
                ));
          if (dbgr_event_pulse_cycle[hart] < dbgr_halt_req_rise[hart]
              && dbgr_event_at_halted[hart] != dbgr_event_at_halt_req[hart])
            tb_error($sformatf(
                     "hart %0d: event bit %0d before the halt and %0d once halted",
                     hart,
                     dbgr_event_at_halt_req[hart],
                     dbgr_event_at_halted[hart]
                     ));
          tb_info($sformatf("hart %0d halted in WFI, dpc %h", hart, dpc));
        end
        repeat (1500) @(posedge clk);
        dbgr_resume(hart);
      end
    end
  join
  if (exp_word_addr.size() > 0) check_words();
  else tb_error("no kernel expectation (+expect)");
  report_monitors();
  $display("DEBUG halt in the kernel's barrier WFI: %0d of %0d halts found the hart in WFI",
           in_wfi, attempts);
  if (in_wfi < WANTED) tb_error($sformatf("only %0d halts in WFI, %0d wanted", in_wfi, WANTED));
endtask

// DMACTIVE DROPPED DURING A COMMAND
// Hart 5 runs a program buffer that loads a word of tile 3 in a loop while
// harts 8 to 15 hammer that word's bank. The debugger writes dmactive 0. The
// module aborts the program, and dmactive must read 1 until hart 5 has drained
// and reported. Once it reads 0 the registers are back at their reset values.
// After dmactive 1, a command to hart 6 of the same tile returns hart 6's own
// register, and hart 5 answers commands again.
task automatic dbgr_dmactive_case(bit vector);
  localparam int RUNNER = 5;
  localparam int NEIGHBOUR = 6;
  localparam int COUNT = 100000;
  localparam int ATTEMPTS = 6;
  logic [31:0] program_words[8];
  logic [31:0] saved[3];
  logic [31:0] runner_value, neighbour_value, value, command;
  logic [2:0] cmderr;
  longint unsigned drop_cycle, zero_cycle, before_abort;
  int ones_after_abort;
  int reads;
  bit seen_zero;
  if (!dbgr_probes_present()) return;
  dbgr_corner_start(RUNNER);
  repeat (2000) @(posedge clk);
  if (dbgr_requests[8] == 0) tb_error("the hammering harts issue no loads");
  dbg_halt(16'((1 << RUNNER) | (1 << NEIGHBOUR)));
  runner_value = rng.next();
  neighbour_value = rng.next();
  // The loop's temporaries, which the program buffer uses
  for (int r = 0; r < 3; r++) dbgr_read(RUNNER, REGNO_GPR0 + 16'(5 + r), saved[r]);
  dbgr_write(RUNNER, REGNO_GPR0 + 31, runner_value);
  dbgr_write(NEIGHBOUR, REGNO_GPR0 + 31, neighbour_value);
  dbgr_write(RUNNER, REGNO_GPR0 + 7, vector ? DBGR_REMOTE_ROW : DBGR_HAMMER);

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
  // A scalar attempt counts once the abort finds a load outstanding.
  for (int attempt = 0; attempt < ATTEMPTS; attempt++) begin
    dmi_write(DMI_DMCONTROL, dbgr_select(RUNNER));
    foreach (program_words[i]) dmi_write(DMI_PROGBUF0 + 7'(i), program_words[i]);
    dmi_write(DMI_DATA0, COUNT);
    command = DBGR_ACCESS_WRITE | DBGR_POSTEXEC | 32'(REGNO_GPR0 + 6);
    dmi_write(DMI_COMMAND, command);
    repeat (400 + 7 * attempt) @(posedge clk);
    dmi_read(DMI_ABSTRACTCS, value);
    if (!value[ABSTRACTCS_BUSY_BIT]) tb_error("the program buffer loop is not running");
    before_abort = dbgr_requests[RUNNER];

    // Drop dmactive and read dmcontrol until it shows 0
    drop_cycle = cycle;
    dmi_write(DMI_DMCONTROL, 0);
    ones_after_abort = 0;
    reads = 0;
    seen_zero = 0;
    zero_cycle = 0;
    while (!seen_zero && cycle - drop_cycle < 20000) begin
      dmi_read(DMI_DMCONTROL, value);
      reads++;
      if (!value[0]) begin
        seen_zero = 1;
        zero_cycle = cycle;
      end else if (dbgr_abort_cycle[RUNNER] > drop_cycle) ones_after_abort++;
    end
    tb_info($sformatf(
            "dmactive read 1 %0d times, %0d of them after the abort reached hart %0d",
            reads - 1,
            ones_after_abort,
            RUNNER
            ));
    if (!seen_zero) tb_error("dmactive never read 0 after the write of 0");
    if (dbgr_abort_cycle[RUNNER] <= drop_cycle)
      tb_error($sformatf("no abort reached hart %0d", RUNNER));
    if (dbgr_done_cycle[RUNNER] <= dbgr_abort_cycle[RUNNER] || dbgr_done_cycle[RUNNER] >= zero_cycle)
      tb_error($sformatf(
               "hart %0d: abort at %0d, done at %0d, dmactive read 0 at %0d",
               RUNNER,
               dbgr_abort_cycle[RUNNER],
               dbgr_done_cycle[RUNNER],
               zero_cycle
               ));
    if (!vector && dbgr_rsp_last[RUNNER] > dbgr_done_cycle[RUNNER])
      tb_error($sformatf(
               "hart %0d reported done at %0d with a response at %0d",
               RUNNER,
               dbgr_done_cycle[RUNNER],
               dbgr_rsp_last[RUNNER]
               ));
    if (!vector && dbgr_requests[RUNNER] == before_abort)
      tb_error("the program buffer issued no loads");
    $display(
        "DEBUG dmactive 0 during a program-buffer %s load: %0d requests outstanding at the abort, done %0d cycles after it, dmactive read 1 %0d times after it",
        vector ? "vector" : "remote", dbgr_busy_at_abort[RUNNER],
        dbgr_done_cycle[RUNNER] - dbgr_abort_cycle[RUNNER], ones_after_abort);

    // Registers at their reset values, and writes other than dmactive 1 ignored
    dmi_write(DMI_DATA0, 32'h1234_5678);
    dmi_read(DMI_DATA0, value);
    if (value != 0) tb_error($sformatf("data0 %h while dmactive is 0", value));
    dmi_read(DMI_PROGBUF0, value);
    if (value != 0) tb_error($sformatf("progbuf0 %h while dmactive is 0", value));
    dmi_read(DMI_ABSTRACTCS, value);
    if (value[ABSTRACTCS_BUSY_BIT] || value[ABSTRACTCS_CMDERR+:3] != 0)
      tb_error($sformatf("abstractcs %h while dmactive is 0", value));

    dbg_activate();
    dmi_read(DMI_HALTSUM0, value);
    if (value[RUNNER] !== 1'b1 || value[NEIGHBOUR] !== 1'b1)
      tb_error($sformatf("haltsum0 %h after the abort", value));
    dbgr_read(NEIGHBOUR, REGNO_GPR0 + 31, value);
    if (value !== neighbour_value)
      tb_error($sformatf("hart %0d x31 %h, expected %h", NEIGHBOUR, value, neighbour_value));
    dbgr_read(RUNNER, REGNO_GPR0 + 31, value);
    if (value !== runner_value)
      tb_error($sformatf("hart %0d x31 %h, expected %h", RUNNER, value, runner_value));
    if (vector || dbgr_busy_at_abort[RUNNER] > 0) break;
  end
  if (!vector && dbgr_busy_at_abort[RUNNER] == 0)
    tb_error($sformatf("no abort in %0d attempts found a load outstanding", ATTEMPTS));
  for (int r = 0; r < 3; r++) dbgr_write(RUNNER, REGNO_GPR0 + 16'(5 + r), saved[r]);
  if (vector) begin
    program_words = '{
        DBGR_VSETIVLI_4_E32_M1,
        DBGR_EBREAK,
        DBGR_EBREAK,
        DBGR_EBREAK,
        DBGR_EBREAK,
        DBGR_EBREAK,
        DBGR_EBREAK,
        DBGR_EBREAK
    };
    dbg_exec_progbuf(RUNNER, program_words, cmderr);
    if (cmderr != 0) tb_error($sformatf("restoring vtype ended with cmderr %0d", cmderr));
  end
  dbg_resume(16'((1 << RUNNER) | (1 << NEIGHBOUR)));
  repeat (1000) @(posedge clk);
  dbgr_stop_program();
endtask

task automatic test_dbgr_dmactive();
  dbgr_dmactive_case(0);
endtask

task automatic test_dbgr_dmactive_vector();
  dbgr_dmactive_case(1);
endtask

// DEBUG RESET CHECKS
// Every hart leaves reset in one cycle, at least TRI_DBG_RESET_CYCLES after
// the last one entered it and after the cycle given, and a hart that fetches
// starts at BOOT_ADDR. The tile caches are empty then, so the first retire is
// waited for.
task automatic dbgr_check_release(longint unsigned not_before, logic [15:0] fetching,
                                  output longint unsigned release_cycle);
  longint unsigned last_fall;
  release_cycle = dbgr_reset_rise[0];
  last_fall = 0;
  for (int h = 0; h < 16; h++) begin
    if (dbgr_reset_fall[h] > last_fall) last_fall = dbgr_reset_fall[h];
    if (dbgr_reset_rise[h] != release_cycle)
      tb_error($sformatf(
               "hart %0d left reset at %0d, hart 0 at %0d", h, dbgr_reset_rise[h], release_cycle));
  end
  if (release_cycle <= last_fall || release_cycle - last_fall < `TRI_DBG_RESET_CYCLES)
    tb_error($sformatf("harts held in reset from %0d to %0d", last_fall, release_cycle));
  if (release_cycle < not_before)
    tb_error($sformatf("harts released at %0d, before %0d", release_cycle, not_before));
  for (int h = 0; h < 16; h++) begin
    longint unsigned begin_cycle;
    if (!fetching[h]) continue;
    begin_cycle = cycle;
    while (dbgr_first_pc[h] == 0 && cycle - begin_cycle < 5000) @(posedge clk);
    if (dbgr_first_fetch[h] != (entry & ~32'h1F) || dbgr_first_fetch_cycle[h] < release_cycle)
      tb_error($sformatf(
               "hart %0d: first fetch %h at %0d after the release at %0d",
               h,
               dbgr_first_fetch[h],
               dbgr_first_fetch_cycle[h],
               release_cycle
               ));
    if (dbgr_first_pc[h] != entry)
      tb_error($sformatf("hart %0d: first instruction after the reset at %h", h, dbgr_first_pc[h]));
  end
  tb_info($sformatf("harts held in reset from %0d to %0d", last_fall, release_cycle));
endtask

// Reads dmstatus over the selected harts until ndmresetpending falls. A read
// that shows the sequence pending must show every hart unavailable, and one
// that shows it over must show havereset set for all and no hart unavailable.
// The module and the cores see the release through the link's registers, so
// only reads more than LINK_MARGIN cycles from the cycle the cores leave reset
// are held to the side they fell on. The cores must leave reset after the
// cycle given. Returns the number of reads that showed the sequence pending.
task automatic dbgr_watch_sequence(longint unsigned since, output int pending_reads,
                                   input int timeout = 40000);
  localparam int LINK_MARGIN = 8;
  longint unsigned begin_cycle;
  logic [31:0] status;
  bit done;
  begin_cycle = cycle;
  pending_reads = 0;
  done = 0;
  while (!done && cycle - begin_cycle < timeout) begin
    longint unsigned issued;
    issued = cycle;
    dmi_read(DMI_DMSTATUS, status);
    if (status[DMSTATUS_NDMRESETPENDING_BIT]) begin
      pending_reads++;
      if (!status[DMSTATUS_ALLUNAVAIL_BIT])
        tb_error($sformatf("dmstatus %h: ndmresetpending without every hart unavailable", status));
      if (dbgr_reset_rise[0] > since && issued > dbgr_reset_rise[0] + LINK_MARGIN)
        tb_error($sformatf("dmstatus %h read after the release at %0d", status, dbgr_reset_rise[0]
                 ));
    end else begin
      done = 1;
      if (dbgr_reset_rise[0] <= since || cycle + LINK_MARGIN < dbgr_reset_rise[0])
        tb_error($sformatf("ndmresetpending read 0 at %0d, before the harts left reset", cycle));
      if (status[DMSTATUS_ANYUNAVAIL_BIT] || !status[DMSTATUS_ALLHAVERESET_BIT])
        tb_error($sformatf("dmstatus %h after the debug reset", status));
    end
  end
  if (!done) tb_error($sformatf("ndmresetpending still 1 after %0d cycles", timeout));
endtask

// A write of ndmreset 1 and one of 0 sent on the next cycle. The task returns
// once the first has its response, so that dmstatus can be read while the
// sequence runs, and the cycles of both AW handshakes are in dbgr_dmi_aw_cycle
// from the index returned.
task automatic dbgr_ndmreset_pulse(logic [31:0] keep, output int from);
  bit first_done;
  from = dbgr_dmi_aw_cycle.size();
  first_done = 0;
  fork
    begin
      dmi_write(DMI_DMCONTROL, DBGR_NDMRESET | DBGR_DMACTIVE | keep);
      first_done = 1;
    end
    begin
      @(negedge clk);
      #1;
      dmi_write(DMI_DMCONTROL, DBGR_DMACTIVE | keep);
    end
  join_none
  wait (first_done);
endtask

// NDMRESET HELD, THEN CLEARED
// All sixteen harts run the corner program, and harts 2 and 7 are halted.
// With ndmreset held, every hart is unavailable, a command gets cmderr 4, and
// the harts stay in reset until ndmreset is written 0. They then start at
// BOOT_ADDR together, running, harts 2 and 7 too, with havereset set. An
// ackhavereset to harts 0 to 7 clears theirs only.
task automatic test_dbgr_reset_held();
  localparam logic [15:0] HALTED_BEFORE = 16'h0084;
  logic [31:0] status, value, keep;
  longint unsigned cleared, release_cycle;
  int pending_reads;
  if (!dbgr_probes_present()) return;
  dbgr_corner_start();
  repeat (2000) @(posedge clk);
  dbg_halt(HALTED_BEFORE);
  dbgr_window(16'hFFFF, DBGR_ACKHAVERESET);
  dmi_read(DMI_DMSTATUS, status);
  if (status[DMSTATUS_ANYHAVERESET_BIT])
    tb_error($sformatf("havereset set after ackhavereset: %h", status));

  keep = DBGR_HASEL | DBGR_NDMRESET;
  dbgr_control(keep);
  repeat (600) @(posedge clk);
  dmi_read(DMI_DMSTATUS, status);
  if (!status[DMSTATUS_NDMRESETPENDING_BIT] || !status[DMSTATUS_ALLUNAVAIL_BIT])
    tb_error($sformatf("dmstatus %h with ndmreset held", status));
  for (int h = 0; h < 16; h++)
    if (dbgr_reset_fall[h] == 0 || dbgr_reset_rise[h] > dbgr_reset_fall[h])
      tb_error($sformatf("hart %0d not in reset with ndmreset held", h));

  // A command and resumereq for an unavailable hart
  dmi_write(DMI_DMCONTROL, DBGR_NDMRESET | dbgr_select(3));
  dmi_write(DMI_COMMAND, DBGR_ACCESS_READ | 32'(REGNO_GPR0 + 8));
  do begin
    dmi_read(DMI_ABSTRACTCS, value);
  end while (value[ABSTRACTCS_BUSY_BIT]);
  if (value[ABSTRACTCS_CMDERR+:3] != 3'd4)
    tb_error($sformatf("command to a hart in reset: abstractcs %h", value));
  dmi_write(DMI_ABSTRACTCS, DBGR_CMDERR_CLEAR);
  dmi_write(DMI_DMCONTROL, DBGR_NDMRESET | DBGR_RESUMEREQ | dbgr_select(3));

  dbgr_window(16'hFFFF, keep);
  cleared = cycle;
  dbgr_control(DBGR_HASEL);
  dbgr_watch_sequence(cleared, pending_reads);
  dbgr_check_release(cleared, hart_mask, release_cycle);
  repeat (500) @(posedge clk);
  dmi_read(DMI_DMSTATUS, status);
  if (!status[DMSTATUS_ALLRUNNING_BIT] || status[DMSTATUS_ANYHALTED_BIT])
    tb_error($sformatf("dmstatus %h after the reset: every hart should run", status));

  // ackhavereset for harts 0 to 7
  dbgr_window(16'h00FF, DBGR_ACKHAVERESET);
  dbgr_status(16'h00FF, status);
  if (status[DMSTATUS_ANYHAVERESET_BIT])
    tb_error($sformatf("harts 0 to 7 after ackhavereset: %h", status));
  dbgr_status(16'hFF00, status);
  if (!status[DMSTATUS_ALLHAVERESET_BIT])
    tb_error($sformatf("harts 8 to 15 after ackhavereset to 0 to 7: %h", status));
  $display(
      "DEBUG ndmreset held: %0d pending reads, harts released %0d cycles after ndmreset 0 was sent",
      pending_reads, release_cycle - cleared);
  dbgr_stop_program();
endtask

// Builds a chain of descriptors at desc (scratchpad offset), each moving rows
// of row_bytes from src to dst with the rows of all descriptors back to back.
task automatic dbgr_dma_chain(int channel, logic [19:0] desc, int descriptors, int rows,
                              int row_bytes, bit dir, logic [31:0] src, logic [31:0] dst);
  for (int d = 0; d < descriptors; d++) begin
    logic [7:0] bytes[$];
    logic [31:0] words[8];
    logic [31:0] offset;
    offset = 32'(d * rows * row_bytes);
    words[0] = src + offset;
    words[1] = dst + offset;
    words[2] = (32'(rows) << 16) | 32'(row_bytes);
    words[3] = 32'(row_bytes);
    words[4] = 32'(row_bytes);
    words[5] = 32'(dir);
    words[6] = d + 1 < descriptors ? (32'(desc) + 32'(32 * (d + 1))) | 32'h1 : 32'h0;
    words[7] = 0;
    foreach (words[i]) for (int k = 0; k < 4; k++) bytes.push_back(words[i][8*k+:8]);
    host.write_block(desc + 20'(32 * d), bytes);
  end
endtask

// NDMRESET PULSE IN MID-TRAFFIC
// Every hart runs dbgr_traffic.S, the host runs its own bursts, and both DMA
// channels run chains, one into the scratchpad and one out of it. When every
// hart is in its passes and has requests outstanding, the debugger writes
// ndmreset 1 and then 0 on the next cycle. The sequence still runs to its end:
// ndmresetpending reads 1 throughout, every hart restarts at BOOT_ADDR with
// havereset set, and the program's final image, the DMA images and the host's
// data are checked, with the latency and response checks of the core ports on.
task automatic test_dbgr_reset_pulse();
  localparam logic [31:0] DMA_SOURCE = 32'h9000_0000;
  localparam logic [31:0] DMA_OUT = 32'h9100_0000;
  localparam logic [19:0] DMA_IN = 20'h4_0000;
  localparam logic [19:0] DMA_FROM = 20'h1_0000;
  localparam logic [19:0] DMA_DESC0 = 20'h4_F000;
  localparam logic [19:0] DMA_DESC1 = 20'h4_F400;
  localparam int DESCRIPTORS = 8;
  localparam int ROWS = 4;
  localparam int ROW_BYTES = 384;
  localparam int BUSY_HARTS = 4;
  localparam int VECTOR_HART = 9;
  localparam int BYTES = DESCRIPTORS * ROWS * ROW_BYTES;
  logic [7:0] from_bytes[$];
  logic [31:0] status, value;
  longint unsigned release_cycle, pulse_cycle;
  int writes;
  int pending_reads;
  int busy_harts;
  int host_outstanding;
  bit ready;
  longint unsigned store_cycle;
  if (!dbgr_probes_present()) return;
  dbgr_read_symbols();
  dbg_activate();
  dbgr_window(16'hFFFF, DBGR_ACKHAVERESET);

  // DMA sources
  for (int k = 0; k < BYTES; k += 4) mem.write_word(DMA_SOURCE + 32'(k), rng.next());
  for (int k = 0; k < BYTES; k++) from_bytes.push_back(8'(rng.next()));
  host.write_block(DMA_FROM, from_bytes);
  dbgr_dma_chain(0, DMA_DESC0, DESCRIPTORS, ROWS, ROW_BYTES, 0, DMA_SOURCE,
                 WINDOW_BASE | 32'(DMA_IN));
  dbgr_dma_chain(1, DMA_DESC1, DESCRIPTORS, ROWS, ROW_BYTES, 1, WINDOW_BASE | 32'(DMA_FROM),
                 DMA_OUT);

  start_program();
  fork
    if (host_traffic_on) host_traffic_loop();
    begin
      // Every hart in its passes
      ready = 0;
      while (!ready && cycle < 200000) begin
        repeat (50) @(posedge clk);
        ready = 1;
        for (int h = 0; h < 16; h++) if (dbgr_retired[h] < 400) ready = 0;
      end
      if (!ready) tb_error("the harts never reached their passes");
      dma_start(0, 32'(DMA_DESC0));
      dma_start(1, 32'(DMA_DESC1));
      repeat (100) @(posedge clk);
      for (int c = 0; c < 2; c++) begin
        host.read32(dma_reg(c, DMA_STATUS), value);
        if (!value[0]) tb_error($sformatf("DMA channel %0d idle before the pulse", c));
      end
      // The pulse follows a vector store of VECTOR_HART to the shared bank, with
      // most harts waiting for responses
      do begin
        dbgr_wait_retire(VECTOR_HART, 0, dbgr_sym("dbgr_vector_store"), store_cycle);
        busy_harts = 0;
        for (int h = 0; h < 16; h++) if (dbgr_busy[h] > 0) busy_harts++;
      end while (busy_harts < BUSY_HARTS && store_cycle != 0 && cycle < 200000);
      if (busy_harts < BUSY_HARTS) tb_error("never saw the harts with requests outstanding");
      host_outstanding = host.outstanding();
      pulse_cycle = cycle;
      dbgr_ndmreset_pulse(DBGR_HASEL, writes);
      dbgr_watch_sequence(pulse_cycle, pending_reads);
      dbgr_check_release(0, hart_mask, release_cycle);
      for (int h = 0; h < 16; h++) begin
        host.read32(MBOX_STATUS + 20'(4 * h), value);
        if (value != 0) tb_error($sformatf("hart %0d had finished before the debug reset", h));
      end
      $display(
          "DEBUG ndmreset pulse: writes of 1 and 0 accepted %0d cycles apart, %0d cycles after a vector store of hart %0d left writeback, %0d harts with requests outstanding, %0d host transfers in flight, %0d pending reads, release %0d cycles after the first write",
          dbgr_dmi_aw_cycle[writes+1] - dbgr_dmi_aw_cycle[writes],
          dbgr_dmi_aw_cycle[writes] - store_cycle, VECTOR_HART, busy_harts, host_outstanding,
          pending_reads, release_cycle - dbgr_dmi_aw_cycle[writes]);
      if (pending_reads == 0) tb_error("no read showed ndmresetpending 1");
      wait_program();
    end
  join

  // DMA chains
  for (int c = 0; c < 2; c++) begin
    dma_wait(c, 200000, status);
    if (status[15:8] != DMA_CODE_OK) tb_error($sformatf("DMA channel %0d STATUS %h", c, status));
    for (int d = 0; d < DESCRIPTORS; d++) begin
      host.read32((c == 0 ? DMA_DESC0 : DMA_DESC1) + 20'(32 * d + 28), value);
      if (value != DMA_CODE_OK)
        tb_error($sformatf("DMA channel %0d descriptor %0d status %h", c, d, value));
    end
  end
  for (int k = 0; k < BYTES; k += 4) begin
    logic [31:0] got;
    exp_word_addr.push_back(WINDOW_BASE | 32'(DMA_IN) + 32'(k));
    exp_word_value.push_back(mem.read_word(DMA_SOURCE + 32'(k)));
    got = mem.read_word(DMA_OUT + 32'(k));
    if (got !== {from_bytes[k+3], from_bytes[k+2], from_bytes[k+1], from_bytes[k]})
      tb_error($sformatf("external word %h: %h after the DMA", DMA_OUT + 32'(k), got));
  end

  // The program's final image
  for (int h = 0; h < 16; h++) begin
    for (int i = 0; i < 64; i++) begin
      exp_word_addr.push_back(WINDOW_BASE | 32'(DBGR_SCALAR) + 32'(256 * h + 4 * i));
      exp_word_value.push_back((32'(h) << 16) | (32'(DBGR_PASSES - 1) << 8) | 32'(i));
    end
    if (ENABLE_VECTOR)
      for (int i = 0; i < 16; i++) begin
        exp_word_addr.push_back(WINDOW_BASE | 32'(DBGR_VECTOR) + 32'(2048 * h + 128 * i));
        exp_word_value.push_back(32'(i) + (32'(h) << 8) + (32'(DBGR_PASSES - 1) << 16));
      end
    for (int i = 0; i < 16; i++) begin
      exp_word_addr.push_back(WINDOW_BASE | 32'(DBGR_RESULT) + 32'(64 * h + 4 * i));
      exp_word_value.push_back((32'(h) << 24) + 32'(32'h1111 * i));
    end
  end
  check_words();
  report_monitors();
endtask

// HALT ON RESET
// Harts 1, 9 and 12 have the halt-on-reset flag, and hart 12 has no FETCH_EN
// bit. Hart 4 is halted before the reset. After a pulse of ndmreset, harts 1,
// 9 and 12 are halted with cause 5 and dpc at BOOT_ADDR and have retired
// nothing, and hart 4 runs. ackhavereset to harts 1 and 9 clears theirs only.
// Once the flags are cleared, a second reset halts nobody, and hart 12 is
// started with its FETCH_EN bit.
task automatic test_dbgr_reset_halt();
  localparam logic [15:0] FLAGGED = 16'h1202;
  localparam int NO_FETCH = 12;
  localparam int HALTED_BEFORE = 4;
  logic [31:0] status, dcsr, dpc;
  longint unsigned release_cycle, pulse_cycle;
  int writes;
  int pending_reads;
  if (!dbgr_probes_present()) return;
  dbgr_corner_start();
  host.write32(CTRL_BOOT_ADDR + 20'(4 * NO_FETCH), entry);
  repeat (2000) @(posedge clk);
  dbg_halt(16'(1 << HALTED_BEFORE));
  dbgr_window(16'hFFFF, DBGR_ACKHAVERESET);
  dbgr_window(FLAGGED, DBGR_SETRESETHALTREQ);
  dmi_read(DMI_DMSTATUS, status);
  if (!status[DMSTATUS_HASRESETHALTREQ_BIT])
    tb_error($sformatf("hasresethaltreq clear: dmstatus %h", status));

  dbgr_window(16'hFFFF);
  pulse_cycle = cycle;
  dbgr_ndmreset_pulse(DBGR_HASEL, writes);
  dbgr_watch_sequence(pulse_cycle, pending_reads);
  dbgr_check_release(0, hart_mask & ~FLAGGED, release_cycle);
  repeat (500) @(posedge clk);
  for (int h = 0; h < 16; h++) begin
    if (!FLAGGED[h]) continue;
    dbgr_read(h, DBGR_DCSR, dcsr);
    dbgr_read(h, DBGR_DPC, dpc);
    if (dcsr[8:6] != DBGR_CAUSE_RESET || dpc != entry || dbgr_first_pc[h] != 0)
      tb_error($sformatf("hart %0d after the reset: cause %0d, dpc %h", h, dcsr[8:6], dpc));
  end
  for (int h = 0; h < 16; h++) begin
    bit flagged;
    flagged = FLAGGED[h];
    dbgr_status(16'(1 << h), status);
    if (flagged && !status[DMSTATUS_ALLHALTED_BIT] || !flagged && h != NO_FETCH && !status[DMSTATUS_ALLRUNNING_BIT])
      tb_error($sformatf("hart %0d after the reset: dmstatus %h", h, status));
  end
  expect_reg(CTRL_FETCH_EN, 32'(hart_mask), '1, "FETCH_EN after the debug reset");

  // ackhavereset for harts 1 and 9 only
  dbgr_window(16'h0202, DBGR_ACKHAVERESET);
  dbgr_status(16'h0202, status);
  if (status[DMSTATUS_ANYHAVERESET_BIT])
    tb_error($sformatf("harts 1 and 9 after ackhavereset: %h", status));
  dbgr_status(16'hFDFD, status);
  if (!status[DMSTATUS_ALLHAVERESET_BIT])
    tb_error($sformatf("other harts after ackhavereset to 1 and 9: %h", status));

  // Flags cleared, flagged harts resumed, and a second reset halts nobody
  dbgr_window(FLAGGED, DBGR_CLRRESETHALTREQ);
  dbg_resume(FLAGGED);
  repeat (2000) @(posedge clk);
  if (dbgr_first_pc[NO_FETCH] != entry)
    tb_error($sformatf("hart %0d resumed at %h", NO_FETCH, dbgr_first_pc[NO_FETCH]));
  dbgr_window(16'hFFFF);
  pulse_cycle = cycle;
  dbgr_ndmreset_pulse(DBGR_HASEL, writes);
  dbgr_watch_sequence(pulse_cycle, pending_reads);
  repeat (500) @(posedge clk);
  dbgr_status(hart_mask, status);
  if (status[DMSTATUS_ANYHALTED_BIT])
    tb_error($sformatf("a hart halted after a reset with no flag: %h", status));
  host.write32(CTRL_FETCH_EN, 32'(hart_mask) | (32'h1 << NO_FETCH));
  repeat (2000) @(posedge clk);
  $display(
      "DEBUG halt on reset: harts %h halted with cause 5 at BOOT_ADDR, hart %0d without FETCH_EN",
      FLAGGED, NO_FETCH);
  dbgr_stop_program();
  dbgr_expect_pass(NO_FETCH);
endtask

// THE FIRST CYCLE AFTER A DEBUG RESET
// ndmreset is held until every hart is in reset and then written 0. Over six
// resets, a haltreq for hart 1 reaches its core from two cycles before the
// release to three after, and a dmstatus read is sent with it. Hart 1 must halt
// at BOOT_ADDR with cause 3 having retired nothing, the read must show either
// side of the release consistently, and harts 0, 2 and 3 present their first
// fetch at BOOT_ADDR in the cycle after the release.
task automatic test_dbgr_reset_edge();
  localparam int HART = 1;
  int offsets[$] = '{-2, -1, 0, 1, 2, 3};
  int latency;
  int delay;
  int release_delay;
  int exact;
  longint unsigned release_cycle;
  if (!dbgr_probes_present()) return;
  dbgr_corner_start();
  latency = 12;
  dbgr_measure_delay(HART, latency, delay);
  release_delay = -1;
  exact = 0;
  for (int round = -1; round < offsets.size(); round++) begin
    longint unsigned cleared, target, arrival, issue;
    logic [31:0] status, dcsr, dpc;
    bit halted;
    int landed;
    dbgr_window(hart_mask);
    dbgr_control(DBGR_HASEL | DBGR_NDMRESET);
    while (cycle < 200000) begin
      bit all_in;
      @(posedge clk);
      all_in = 1;
      for (int h = 0; h < 16; h++) if (dbgr_reset_rise[h] > dbgr_reset_fall[h]) all_in = 0;
      if (all_in) break;
    end
    repeat (40) @(posedge clk);
    dbgr_wait_cycle(cycle + 1);
    cleared = cycle;
    if (round < 0) begin
      dbgr_control(DBGR_HASEL);
      while (dbgr_reset_rise[0] < cleared) @(posedge clk);
      release_delay = int'(dbgr_reset_rise[0] - cleared);
      tb_info($sformatf("harts released %0d cycles after ndmreset 0 was sent", release_delay));
      repeat (500) @(posedge clk);
      continue;
    end
    target = cleared + longint'(release_delay) + longint'(offsets[round]);
    issue = target - latency;
    fork
      dbgr_control(DBGR_HASEL);
      begin
        dbgr_wait_cycle(issue);
        fork
          dmi_write(DMI_DMCONTROL, DBGR_HALTREQ | dbgr_select(HART));
          dmi_read(DMI_DMSTATUS, status);
        join
      end
    join
    dbgr_wait_halted(HART, halted);
    dmi_write(DMI_DMCONTROL, dbgr_select(HART));
    release_cycle = dbgr_reset_rise[0];
    arrival = dbgr_halt_req_rise[HART];
    if (arrival > release_cycle) latency = int'(arrival - issue);
    landed = int'(arrival) - int'(release_cycle);
    if (landed == 0) exact++;
    dbgr_read(HART, DBGR_DCSR, dcsr);
    dbgr_read(HART, DBGR_DPC, dpc);
    tb_info($sformatf(
            "reset round %0d: haltreq at %0d from the release, dmstatus %h", round, landed, status
            ));
    if (dcsr[8:6] != DBGR_CAUSE_HALTREQ || dpc != entry || dbgr_first_pc[HART] != 0)
      tb_error($sformatf(
               "haltreq %0d cycles from the release: cause %0d, dpc %h", landed, dcsr[8:6], dpc));
    if (status[DMSTATUS_NDMRESETPENDING_BIT] ? !status[DMSTATUS_ALLUNAVAIL_BIT] : status[DMSTATUS_ANYUNAVAIL_BIT])
      tb_error($sformatf("dmstatus %h read at the release", status));
    for (int h = 0; h < 16; h++) begin
      if (!hart_mask[h] || h == HART) continue;
      if (dbgr_first_fetch[h] != (entry & ~32'h1F) || dbgr_first_fetch_cycle[h] != release_cycle + 1)
        tb_error($sformatf(
                 "hart %0d: first fetch %h at %0d, release at %0d",
                 h,
                 dbgr_first_fetch[h],
                 dbgr_first_fetch_cycle[h],
                 release_cycle
                 ));
    end
    dbgr_resume(HART);
    repeat (500) @(posedge clk);
  end
  $display("DEBUG first cycle after a debug reset: haltreq offsets %s, %0d in the first cycle",
           dbgr_offsets(offsets), exact);
  if (exact == 0) tb_error("no haltreq reached a core in its first cycle out of reset");
  dbgr_stop_program();
endtask

// HALT, REGISTERS, STEP AND RESUME
// Hart 0 runs dbgr_step.S. The debugger halts it, reads every register and
// compares it with the register file the trace has written, steps three
// instructions and resumes. Each step retires exactly the instruction at dpc,
// halts with cause 4, and the first instruction after the resume is at dpc.
// The commits are compared with Spike.
task automatic test_dbgr_step();
  localparam int HART = 0;
  localparam int STEPS = 3;
  logic [31:0] dpc, dcsr, value;
  if (!dbgr_probes_present()) return;
  dbg_activate();
  start_program();
  fork
    wait_program();
    begin
      while (dbgr_retired[HART] < 1500 && !program_done) @(posedge clk);
      dbgr_halt(HART, dpc);
      dbgr_check_registers(HART);
      for (int s = 0; s < STEPS; s++) begin
        longint unsigned retired;
        logic [31:0] step_pc;
        bit halted;
        dbgr_read(HART, DBGR_DCSR, dcsr);
        dbgr_write(HART, DBGR_DCSR, dcsr | DBGR_DCSR_STEP);
        retired = dbgr_retired[HART];
        step_pc = dpc;
        dbgr_watch_pc[HART][0] = dpc;
        dbgr_watch_cycle[HART][0] = 0;
        dbgr_resume(HART);
        dbgr_wait_halted(HART, halted);
        dbgr_read(HART, DBGR_DCSR, dcsr);
        dbgr_read(HART, DBGR_DPC, dpc);
        tb_info($sformatf("step %0d: %h to %h", s, step_pc, dpc));
        if (dcsr[8:6] != DBGR_CAUSE_STEP) tb_error($sformatf("step %0d: cause %0d", s, dcsr[8:6]));
        if (dbgr_retired[HART] != retired + 1 || dbgr_watch_cycle[HART][0] == 0)
          tb_error(
              $sformatf(
              "step %0d from %h retired %0d instructions", s, step_pc, dbgr_retired[HART] - retired
              ));
        dbgr_check_registers(HART);
      end
      dbgr_write(HART, DBGR_DCSR, dcsr & ~DBGR_DCSR_STEP);
      dbgr_watch_pc[HART][0] = dpc;
      dbgr_watch_cycle[HART][0] = 0;
      value = dbgr_retired[HART];
      dbgr_resume(HART);
      repeat (200) @(posedge clk);
      if (dbgr_watch_cycle[HART][0] == 0)
        tb_error($sformatf("no retire at %h after the resume", dpc));
      $display("DEBUG halt, step and resume: %0d steps from the halt at %0d retired instructions",
               STEPS, value);
    end
  join
endtask

// Every register read by an abstract command against the trace's register file
task automatic dbgr_check_registers(int hart);
  int mismatches;
  mismatches = 0;
  for (int r = 1; r < 32; r++) begin
    logic [31:0] value;
    dbgr_read(hart, REGNO_GPR0 + 16'(r), value);
    if (value !== dbgr_regs[hart][r]) begin
      mismatches++;
      tb_error($sformatf("hart %0d x%0d %h, the trace wrote %h", hart, r, value, dbgr_regs[hart][r]
               ));
    end
  end
  tb_info($sformatf("hart %0d: 31 registers read, %0d mismatches", hart, mismatches));
endtask
