// DEBUG CONSTANTS
localparam logic [11:0] CSR_MSTATUS = 12'h300;
localparam logic [11:0] CSR_MISA = 12'h301;
localparam logic [11:0] CSR_MTVEC = 12'h305;
localparam logic [11:0] CSR_MSCRATCH = 12'h340;
localparam logic [11:0] CSR_MEPC = 12'h341;
localparam logic [11:0] CSR_SATP = 12'h180;  // no S mode, so not implemented
localparam logic [11:0] CSR_MINSTRET = 12'hB02;
localparam logic [11:0] CSR_MHARTID = 12'hF14;
localparam logic [31:0] MISA_VALUE = 32'h4010_1105;
localparam logic [31:0] HARTINFO_VALUE = 32'h0020_27C0;  // nscratch 2, datasize 2, dataaddr 0x7C0
localparam logic [31:0] ABSTRACTCS_IDLE = 32'h0800_0002;  // progbufsize 8, datacount 2
localparam logic [31:0] SBCS_RESET = 32'h2004_0407;  // sbversion 1, sbaccess 2, sbasize 32
// anyhalted to allnonexistent
localparam logic [31:0] DMSTATUS_STATE_MASK = 32'h0000_FF00;
localparam logic [31:0] DCSR_DEBUGVER = 32'h4000_0000;
localparam int DCSR_STOPCOUNT = 10;
localparam int DCSR_CAUSE = 6;
localparam logic [1:0] PRV_M = 2'd3;
localparam logic [31:0] INSN_EBREAK = 32'h0010_0073;
localparam logic [31:0] INSN_NOP = 32'h0000_0013;

function automatic logic [15:0] csr_regno(logic [11:0] csr);
  return 16'(csr);
endfunction

function automatic logic [15:0] gpr_regno(int r);
  return REGNO_GPR0 + 16'(r);
endfunction

// Halt and resume of one hart through hartsel alone
task automatic halt_one(int hart, int timeout = 20000);
  bit seen;
  logic [31:0] status;
  dmi_write(DMI_DMCONTROL, debug_port().control(hart, 0) | (32'(1) << DMCONTROL_HALTREQ_BIT));
  debug_port().wait_status(DMSTATUS_ALLHALTED_BIT, $sformatf("allhalted for hart %0d", hart),
                           timeout, seen, status);
  dmi_write(DMI_DMCONTROL, debug_port().control(hart, 0));
endtask

task automatic resume_one(int hart, int timeout = 20000);
  bit seen;
  logic [31:0] status;
  dmi_write(DMI_DMCONTROL, debug_port().control(hart, 0) | (32'(1) << DMCONTROL_RESUMEREQ_BIT));
  debug_port().wait_status(DMSTATUS_ALLRESUMEACK_BIT, $sformatf("allresumeack for hart %0d", hart),
                           timeout, seen, status);
endtask

task automatic expect_dmi(logic [6:0] addr, logic [31:0] value, logic [31:0] mask, string what);
  logic [31:0] got;
  dmi_read(addr, got);
  if ((got & mask) !== (value & mask))
    tb_error($sformatf(
             "DMI %02h (%s): read %h, expected %h under mask %h", addr, what, got, value, mask));
endtask

task automatic expect_cmderr(logic [31:0] command, logic [2:0] expected, string what);
  logic [2:0] cmderr;
  dbg_command(command, cmderr);
  if (cmderr !== expected)
    tb_error($sformatf(
             "%s: command %h gave cmderr %0d, expected %0d", what, command, cmderr, expected));
endtask

task automatic expect_csr(int hart, logic [11:0] csr, logic [31:0] value, logic [31:0] mask,
                          string what);
  logic [31:0] got;
  logic [2:0] cmderr;
  dbg_read_reg(hart, csr_regno(csr), got, cmderr);
  if (cmderr !== CMDERR_NONE)
    tb_error($sformatf("%s: read of CSR %h gave cmderr %0d", what, csr, cmderr));
  else if ((got & mask) !== (value & mask))
    tb_error($sformatf("%s: CSR %h read %h, expected %h under mask %h", what, csr, got, value, mask
             ));
endtask

// Reads x1 to x31 and reports each that differs from regs
task automatic expect_gprs(int hart, logic [31:0] regs[32], string what);
  logic [31:0] now[32];
  logic [2:0] cmderr;
  int wrong;
  debug_port().read_gprs(hart, now, cmderr);
  if (cmderr !== CMDERR_NONE) tb_error($sformatf("%s: GPR read gave cmderr %0d", what, cmderr));
  wrong = 0;
  for (int r = 1; r < 32; r++) begin
    if (now[r] !== regs[r]) begin
      wrong++;
      if (wrong <= 4)
        tb_error($sformatf("%s: hart %0d x%0d reads %h, expected %h", what, hart, r, now[r], regs[r]
                 ));
    end
  end
endtask

// HALTS AGAINST SPIKE
// The debugger halts the running program at seeded random times and logs minstret, dpc, dcsr
// and x1 to x31 of every halted hart for tri_spike.py, which compares them with Spike's state
// after as many commits. A halt stops one hart through hartsel or every hart of the run through
// hawindow (+halt_all percent of the halts). +halts halts are spread over the run at
// +halt_gap cycles on average, and +halts_parked more follow once every hart has reported.
task automatic log_halted(int fd, int hart);
  logic [31:0] minstret, dpc, dcsr;
  logic [31:0] regs[32];
  logic [2:0] cmderr[4];
  string line;
  dbg_read_reg(hart, csr_regno(CSR_MINSTRET), minstret, cmderr[0]);
  dbg_read_reg(hart, csr_regno(`TRI_CSR_DPC), dpc, cmderr[1]);
  dbg_read_reg(hart, csr_regno(`TRI_CSR_DCSR), dcsr, cmderr[2]);
  debug_port().read_gprs(hart, regs, cmderr[3]);
  foreach (cmderr[i])
    if (cmderr[i] !== CMDERR_NONE)
      tb_error($sformatf(
               "hart %0d: register read %0d at the halt gave cmderr %0d", hart, i, cmderr[i]));
  line = $sformatf("halt %0h %h %h %h", hart, minstret, dpc, dcsr);
  for (int r = 1; r < 32; r++) line = {line, $sformatf(" %h", regs[r])};
  $fdisplay(fd, "%s", line);
  tb_info($sformatf("hart %0d halted at minstret %0d, dpc %h", hart, minstret, dpc));
endtask

task automatic halt_and_log(int fd, tb_rng halt_rng, int all_percent);
  logic [15:0] mask;
  int hart;
  int pick;
  bit window;
  hart = 0;
  window = halt_rng.percent(all_percent);
  if (window) begin
    mask = hart_mask;
    dbg_halt(mask);
  end else begin
    pick = int'(halt_rng.below($countones(hart_mask)));
    for (int h = 0; h < 16; h++) begin
      if (hart_mask[h] && pick == 0) hart = h;
      if (hart_mask[h]) pick--;
    end
    mask = 16'(1) << hart;
    halt_one(hart);
  end
  expect_dmi(DMI_HALTSUM0, 32'(mask), '1, "haltsum0 with the halted harts");
  for (int h = 0; h < 16; h++) if (mask[h]) log_halted(fd, h);
  if (window) dbg_resume(mask);
  else resume_one(hart);
endtask

task automatic test_dbg_halt();
  string path;
  int fd;
  int halts, parked, gap, all_percent;
  int running_halts, parked_halts;
  longint unsigned halt_seed;
  tb_rng halt_rng;
  path = "";
  halts = 4;
  parked = 1;
  gap = 20000;
  all_percent = 0;
  halt_seed = 1;
  void'($value$plusargs("halt_log=%s", path));
  void'($value$plusargs("halts=%d", halts));
  void'($value$plusargs("halts_parked=%d", parked));
  void'($value$plusargs("halt_gap=%d", gap));
  void'($value$plusargs("halt_all=%d", all_percent));
  void'($value$plusargs("halt_seed=%d", halt_seed));
  if (path == "") begin
    tb_error("dbg_halt needs +halt_log");
    return;
  end
  fd = $fopen(path, "w");
  if (fd == 0) begin
    tb_error($sformatf("cannot open %s", path));
    return;
  end
  halt_rng = new(halt_seed);
  running_halts = 0;
  parked_halts = 0;

  start_program();
  dbg_activate();
  fork
    wait_program();
    begin
      while (running_halts < halts && !program_done) begin
        repeat (gap / 2 + int'(halt_rng.below(gap))) @(posedge clk);
        if (program_done) break;
        halt_and_log(fd, halt_rng, all_percent);
        running_halts++;
      end
      wait (program_done);
      while (parked_halts < parked) begin
        repeat (int'(halt_rng.below(gap / 4 + 1))) @(posedge clk);
        halt_and_log(fd, halt_rng, all_percent);
        parked_halts++;
      end
    end
  join
  $fclose(fd);
  tb_info(
      $sformatf(
      "%0d halts while the program ran, %0d after every hart reported", running_halts, parked_halts
      ));
  if (running_halts == 0) tb_error("the program ended before the first halt");
endtask

// ABSTRACT COMMANDS
// dbg_regs runs on harts 0 and 1. Hart 0 is halted in its spin loop and takes the commands,
// while hart 1 keeps spinning until both are sent to the program's dump routine at the end.
localparam logic [19:0] DBG_INFO = 20'h0_6000;
localparam logic [19:0] DBG_DUMP = 20'h0_7000;
localparam logic [19:0] DBG_FLAG = 20'h0_6F00;
localparam int DBG_INFO_BYTES = 64;
localparam int DBG_DUMP_BYTES = 128;
localparam int INFO_MISA = 0;
localparam int INFO_MSTATUS = 1;
localparam int INFO_MTVEC = 2;
localparam int INFO_MHARTID = 3;
localparam int INFO_SPIN = 4;
localparam int INFO_DUMP = 5;
localparam int INFO_READY = 6;
localparam logic [31:0] INFO_READY_VALUE = 32'h600D;

// x1 to x31 as dbg_regs loads them, and the debugger's own pattern
function automatic logic [31:0] dbg_initial(int r);
  return 32'h5A5A_0000 + 32'h101 * 32'(r);
endfunction

function automatic logic [31:0] dbg_pattern(int r);
  return 32'hC300_0000 ^ (32'h0101_0101 * 32'(r)) ^ (32'(r) << 27);
endfunction

// DMI addresses that read 0 and ignore writes
task automatic check_dm_unused();
  logic [6:0] unused[$];
  logic [31:0] value;
  for (int a = 'h06; a <= 'h0F; a++) unused.push_back(7'(a));  // data2 to data11
  unused.push_back(7'h13);  // haltsum1
  for (int a = 'h19; a <= 'h1D; a++) unused.push_back(7'(a));  // confstrptr0 to 3, nextdm
  for (int a = 'h28; a <= 'h2F; a++) unused.push_back(7'(a));  // progbuf8 to progbuf15
  unused.push_back(7'h30);  // authdata
  unused.push_back(7'h32);  // dmcs2
  unused.push_back(7'h34);  // haltsum2
  unused.push_back(7'h35);  // haltsum3
  for (int a = 'h3A; a <= 'h3B; a++) unused.push_back(7'(a));  // sbaddress1 and 2
  unused.push_back(7'h37);  // sbaddress3
  for (int a = 'h3D; a <= 'h3F; a++) unused.push_back(7'(a));  // sbdata1 to 3
  unused.push_back(7'h41);
  unused.push_back(7'h7F);
  foreach (unused[i]) begin
    dmi_write(unused[i], 32'hFFFF_FFFF);
    expect_dmi(unused[i], 32'h0, '1, "unused DMI address");
  end

  // Offsets of the block above DMI address 0x7F, the program area's included
  begin
    logic [19:0] offsets[4];
    offsets = '{20'h8_3200, 20'h8_3800, 20'h8_383C, 20'h8_3FFC};
    foreach (offsets[i]) begin
      host.write32(offsets[i], 32'hFFFF_FFFF);
      host.read32(offsets[i], value);
      if (value !== 32'h0) tb_error($sformatf("debug block offset %h reads %h", offsets[i], value));
    end
  end
endtask

// Registers with fixed values, read and written on hart 0 while hart 1 runs
task automatic check_dm_registers();
  logic [31:0] status;
  logic [31:0] value;
  status = (32'(1) << DMSTATUS_IMPEBREAK_BIT) | (32'(1) << DMSTATUS_ALLHAVERESET_BIT)
      | (32'(1) << DMSTATUS_ANYHAVERESET_BIT) | (32'(1) << DMSTATUS_ALLRUNNING_BIT)
      | (32'(1) << DMSTATUS_ANYRUNNING_BIT) | (32'(1) << DMSTATUS_AUTHENTICATED_BIT)
      | (32'(1) << DMSTATUS_HASRESETHALTREQ_BIT) | 32'(DMSTATUS_VERSION_1_0);
  // resumeack has no value before the first resume
  expect_dmi(DMI_DMSTATUS, status, ~(32'h3 << DMSTATUS_ANYRESUMEACK_BIT),
             "dmstatus of running hart 0");
  expect_dmi(DMI_HARTINFO, HARTINFO_VALUE, '1, "hartinfo");
  expect_dmi(DMI_ABSTRACTCS, ABSTRACTCS_IDLE, '1, "abstractcs");
  expect_dmi(DMI_HALTSUM0, 32'h0, '1, "haltsum0 with every hart running");
  expect_dmi(DMI_SBCS, SBCS_RESET, '1, "sbcs");
  expect_dmi(DMI_DMCONTROL, debug_port().control(0, 0), '1, "dmcontrol");

  // hartsel keeps five bits and hartselhi reads 0
  dmi_write(DMI_DMCONTROL, debug_port().control(32'hF_FFFF, 0));
  expect_dmi(DMI_DMCONTROL, debug_port().control(31, 0), '1,
             "dmcontrol with every hartsel bit set");
  dbg_select(0);

  dmi_write(DMI_HAWINDOWSEL, 32'h7FFF);
  expect_dmi(DMI_HAWINDOWSEL, 32'h0, '1, "hawindowsel");
  dmi_write(DMI_HAWINDOW, 32'hFFFF_FFFF);
  expect_dmi(DMI_HAWINDOW, 32'h0000_FFFF, '1, "hawindow");
  dmi_write(DMI_HAWINDOW, 32'h0);
  dmi_write(DMI_ABSTRACTAUTO, 32'hFFFF_FFFF);
  expect_dmi(DMI_ABSTRACTAUTO, 32'h00FF_0003, '1, "abstractauto");
  dmi_write(DMI_ABSTRACTAUTO, 32'h0);
  dmi_write(DMI_COMMAND, 32'h0);
  expect_dmi(DMI_COMMAND, 32'h0, '1, "command");
  // The command above went to a running hart
  expect_dmi(DMI_ABSTRACTCS, 32'(CMDERR_HALT_RESUME) << ABSTRACTCS_CMDERR,
             32'h7 << ABSTRACTCS_CMDERR, "cmderr after a command to a running hart");
  dmi_write(DMI_ABSTRACTCS, 32'h7 << ABSTRACTCS_CMDERR);
  expect_dmi(DMI_ABSTRACTCS, ABSTRACTCS_IDLE, '1, "abstractcs after cmderr is cleared");

  // data and program buffer words
  for (int i = 0; i < 2; i++) dmi_write(DMI_DATA0 + 7'(i), dbg_pattern(40 + i));
  for (int i = 0; i < 8; i++) dmi_write(DMI_PROGBUF0 + 7'(i), dbg_pattern(50 + i));
  for (int i = 0; i < 2; i++) expect_dmi(DMI_DATA0 + 7'(i), dbg_pattern(40 + i), '1, "data");
  for (int i = 0; i < 8; i++) expect_dmi(DMI_PROGBUF0 + 7'(i), dbg_pattern(50 + i), '1, "progbuf");

  check_dm_unused();
endtask

// Commands that must fail without changing a register
task automatic check_command_errors(ref logic [31:0] regs[32]);
  logic [31:0] value;
  logic [2:0] cmderr;

  // Read-only and nonexistent CSRs
  dbg_write_reg(0, csr_regno(CSR_MHARTID), 32'hF00D, cmderr);
  if (cmderr !== CMDERR_EXCEPTION) tb_error($sformatf("write of mhartid gave cmderr %0d", cmderr));
  expect_csr(0, CSR_MHARTID, 32'h0, '1, "mhartid after a write");
  expect_gprs(0, regs, "after a write of mhartid");
  dmi_write(DMI_DATA0, 32'h1357_2468);
  expect_cmderr(debug_port().access_register(csr_regno(CSR_SATP), 0), CMDERR_EXCEPTION,
                "read of a nonexistent CSR");
  expect_dmi(DMI_DATA0, 32'h1357_2468, '1, "data0 after a failed CSR read");
  expect_cmderr(debug_port().access_register(csr_regno(CSR_SATP), 1), CMDERR_EXCEPTION,
                "write of a nonexistent CSR");
  expect_gprs(0, regs, "after a nonexistent CSR");

  // Unsupported sizes, types and register numbers. data0 holds a value that a wrongly
  // performed write would leave in x1.
  dmi_write(DMI_DATA0, 32'h1357_2468);
  for (int size = 0; size < 4; size++) begin
    logic [31:0] command;
    if (size == 2) continue;
    command = debug_port().access_register(gpr_regno(1), 0);
    command[COMMAND_AARSIZE+:3] = 3'(size);
    expect_cmderr(command, CMDERR_NOT_SUPPORTED, $sformatf("read with aarsize %0d", size));
    command[COMMAND_WRITE_BIT] = 1'b1;
    expect_cmderr(command, CMDERR_NOT_SUPPORTED, $sformatf("write with aarsize %0d", size));
  end
  for (int cmdtype = 1; cmdtype <= 2; cmdtype++)
    expect_cmderr((32'(cmdtype) << COMMAND_CMDTYPE) | debug_port().access_register(gpr_regno(1), 1),
                  CMDERR_NOT_SUPPORTED, $sformatf("cmdtype %0d", cmdtype));
  expect_cmderr(debug_port().access_register(16'h1020, 0), CMDERR_NOT_SUPPORTED, "regno 0x1020");
  expect_cmderr(debug_port().access_register(16'hC000, 1), CMDERR_NOT_SUPPORTED, "regno 0xC000");
  // With transfer 0 neither aarsize nor regno is checked
  expect_cmderr(32'hC000, CMDERR_NONE, "transfer 0 with aarsize 0 and regno 0xC000");
  expect_dmi(DMI_DATA0, 32'h1357_2468, '1, "data0 after the failed commands");
  expect_gprs(0, regs, "after the unsupported commands");
endtask

// While a program-buffer loop waits for a scratchpad flag, every access that busy forbids
// sets cmderr 1 and is ignored. t0 and t1 are used by the loop and restored after it.
task automatic check_busy(ref logic [31:0] regs[32]);
  logic [31:0] words[8];
  logic [31:0] value;
  logic [31:0] abstractcs;
  logic [2:0] cmderr;
  localparam logic [31:0] WAIT_LOAD = 32'h0003_2283;  // lw t0, 0(t1)
  localparam logic [31:0] WAIT_BRANCH = 32'hFE02_8EE3;  // beqz t0, back to the load
  localparam logic [31:0] HELD = 32'h2468_ACE0;
  localparam logic [31:0] REFUSED = 32'hBAD0_BAD0;
  host.write32(DBG_FLAG, 32'h0);
  dbg_write_reg(0, gpr_regno(6), WINDOW_BASE | 32'(DBG_FLAG), cmderr);
  if (cmderr !== CMDERR_NONE) tb_error($sformatf("write of t1 gave cmderr %0d", cmderr));
  words = '{
      WAIT_LOAD,
      WAIT_BRANCH,
      INSN_EBREAK,
      INSN_EBREAK,
      INSN_EBREAK,
      INSN_EBREAK,
      INSN_EBREAK,
      INSN_EBREAK
  };
  for (int i = 0; i < 8; i++) dmi_write(DMI_PROGBUF0 + 7'(i), words[i]);
  dmi_write(DMI_DATA0, HELD);
  dmi_write(DMI_COMMAND, debug_port().access_register(REGNO_GPR0, 0, 0, 1));

  expect_dmi(DMI_ABSTRACTCS, ABSTRACTCS_IDLE | (32'(1) << ABSTRACTCS_BUSY_BIT), '1,
             "abstractcs while the loop runs");
  dmi_write(DMI_COMMAND, debug_port().access_register(gpr_regno(1), 1));
  expect_dmi(DMI_ABSTRACTCS,
             (32'(1) << ABSTRACTCS_BUSY_BIT) | (32'(CMDERR_BUSY) << ABSTRACTCS_CMDERR),
             32'h7 << ABSTRACTCS_CMDERR | 32'(1) << ABSTRACTCS_BUSY_BIT,
             "cmderr after a command during busy");
  dmi_write(DMI_DATA0, REFUSED);
  expect_dmi(DMI_DATA0, HELD, '1, "data0 read during busy");
  dmi_write(DMI_PROGBUF0 + 7'd7, INSN_NOP);
  expect_dmi(DMI_PROGBUF0 + 7'd7, INSN_EBREAK, '1, "progbuf7 read during busy");
  dmi_write(DMI_ABSTRACTAUTO, 32'h1);
  dmi_write(DMI_ABSTRACTCS, 32'h7 << ABSTRACTCS_CMDERR);
  // Every access above must have fallen inside busy
  expect_dmi(DMI_ABSTRACTCS,
             (32'(1) << ABSTRACTCS_BUSY_BIT) | (32'(CMDERR_BUSY) << ABSTRACTCS_CMDERR),
             32'h7 << ABSTRACTCS_CMDERR | 32'(1) << ABSTRACTCS_BUSY_BIT,
             "abstractcs after the accesses during busy");

  host.write32(DBG_FLAG, 32'h1);
  debug_port().wait_idle(DBG_POLL_TIMEOUT, abstractcs);
  if (abstractcs[ABSTRACTCS_CMDERR+:3] !== CMDERR_BUSY)
    tb_error($sformatf("cmderr %0d after the loop, expected 1", abstractcs[ABSTRACTCS_CMDERR+:3]));
  expect_dmi(DMI_ABSTRACTAUTO, 32'h0, '1, "abstractauto written during busy");
  expect_dmi(DMI_DATA0, HELD, '1, "data0 after the loop");
  expect_dmi(DMI_PROGBUF0 + 7'd7, INSN_EBREAK, '1, "progbuf7 after the loop");

  // A command is ignored while cmderr is not 0
  dmi_write(DMI_DATA0, REFUSED);
  dmi_write(DMI_COMMAND, debug_port().access_register(gpr_regno(1), 1));
  debug_port().wait_idle(DBG_POLL_TIMEOUT, abstractcs);
  dmi_write(DMI_ABSTRACTCS, 32'h7 << ABSTRACTCS_CMDERR);
  expect_dmi(DMI_ABSTRACTCS, ABSTRACTCS_IDLE, '1, "abstractcs after cmderr is cleared");

  regs[5] = 32'h1;  // the flag the loop loaded
  regs[6] = WINDOW_BASE | 32'(DBG_FLAG);
  expect_gprs(0, regs, "after the busy loop");
  for (int r = 5; r <= 6; r++) begin
    regs[r] = dbg_pattern(r);
    dbg_write_reg(0, gpr_regno(r), regs[r], cmderr);
    if (cmderr !== CMDERR_NONE) tb_error($sformatf("write of x%0d gave cmderr %0d", r, cmderr));
  end
endtask

// aarpostincrement with autoexecdata: one data0 read per register after the first command
task automatic check_streaming(logic [31:0] regs[32]);
  logic [31:0] value;
  logic [31:0] abstractcs;
  expect_cmderr(debug_port().access_register(gpr_regno(1), 0, 1, 0, 1), CMDERR_NONE,
                "read of x1 with aarpostincrement");
  dmi_write(DMI_ABSTRACTAUTO, 32'(1) << ABSTRACTAUTO_DATA);
  for (int r = 1; r < 32; r++) begin
    debug_port().wait_idle(DBG_POLL_TIMEOUT, abstractcs);
    // The read of x31 must not start a read of regno 0x1020
    if (r == 31) dmi_write(DMI_ABSTRACTAUTO, 32'h0);
    dmi_read(DMI_DATA0, value);
    if (value !== regs[r]) tb_error($sformatf("streamed x%0d: %h, expected %h", r, value, regs[r]));
  end
  expect_dmi(DMI_ABSTRACTCS, ABSTRACTCS_IDLE, '1, "abstractcs after the streamed reads");
endtask

// A resumereq marks the hart resuming at once: from the write on, dmstatus never shows it
// halted, and resumeack only together with running. A command in the same burst as the
// resumereq finds the hart resuming.
task automatic check_resume_at_once(logic [31:0] regs[32]);
  logic [31:0] status;
  logic [31:0] abstractcs;
  logic [7:0] bytes[$];
  logic [31:0] words[8];
  logic [1:0] resp;
  int resuming;
  int saved_gap, saved_stall;
  bit seen;
  saved_gap = host.gap;
  saved_stall = host.stall;
  host.gap = 0;
  host.stall = 0;
  resuming = 0;
  for (int round = 0; round < 4; round++) begin
    int polls;
    polls = 0;
    dmi_write(DMI_DMCONTROL, debug_port().control(0, 0) | (32'(1) << DMCONTROL_RESUMEREQ_BIT));
    do begin
      if (++polls > 100) begin
        tb_error($sformatf(
                 "hart 0 not resumed after %0d dmstatus reads (dmstatus %h)", polls - 1, status));
        break;
      end
      dmi_read(DMI_DMSTATUS, status);
      if (status[DMSTATUS_ANYHALTED_BIT] !== 1'b0 || status[DMSTATUS_ALLRESUMEACK_BIT] !== status[DMSTATUS_ALLRUNNING_BIT])
        tb_error($sformatf(
                 "dmstatus %h after resumereq: halted %0d, running %0d, resumeack %0d",
                 status,
                 status[DMSTATUS_ANYHALTED_BIT],
                 status[DMSTATUS_ALLRUNNING_BIT],
                 status[DMSTATUS_ALLRESUMEACK_BIT]
                 ));
      if (status[DMSTATUS_ALLRESUMEACK_BIT] === 1'b0) resuming++;
    end while (status[DMSTATUS_ALLRESUMEACK_BIT] === 1'b0 &&
               status[DMSTATUS_ANYHALTED_BIT] === 1'b0);
    halt_one(0);
  end
  tb_info($sformatf(
          "dmstatus reads right after resumereq that showed the hart resuming: %0d", resuming));

  words = '{
      debug_port().control(0, 0) | (32'(1) << DMCONTROL_RESUMEREQ_BIT),
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      debug_port().access_register(gpr_regno(1), 0)
  };
  foreach (words[i]) for (int k = 0; k < 4; k++) bytes.push_back(words[i][8*k+:8]);
  host.write(WINDOW_BASE | 32'(DMI_BASE) | 32'(4 * DMI_DMCONTROL), 3'd3, 8'd3, BURST_INCR, bytes, 1,
             resp);
  if (resp !== RESP_OKAY)
    tb_error($sformatf("burst write of dmcontrol to command: resp %0d", resp));
  debug_port().wait_idle(DBG_POLL_TIMEOUT, abstractcs);
  if (abstractcs[ABSTRACTCS_CMDERR+:3] !== CMDERR_HALT_RESUME)
    tb_error($sformatf(
             "command right after resumereq gave cmderr %0d, expected 4",
             abstractcs[ABSTRACTCS_CMDERR+:3]
             ));
  dmi_write(DMI_ABSTRACTCS, 32'h7 << ABSTRACTCS_CMDERR);
  debug_port().wait_status(DMSTATUS_ALLRESUMEACK_BIT, "allresumeack after the burst", 20000, seen,
                           status);
  host.gap = saved_gap;
  host.stall = saved_stall;
  halt_one(0);
  expect_gprs(0, regs, "after the resumes");
endtask

task automatic test_dbg_abstract();
  logic [31:0] info[2][8];
  logic [31:0] regs[32];
  logic [31:0] value, first, second;
  logic [31:0] status;
  logic [2:0] cmderr;
  logic [7:0] zeros[$];
  longint unsigned start;
  bit ready;

  for (int k = 0; k < 2 * DBG_INFO_BYTES; k++) zeros.push_back(8'h00);
  host.write_block(DBG_INFO, zeros);
  zeros.delete();
  for (int k = 0; k < 2 * DBG_DUMP_BYTES; k++) zeros.push_back(8'h00);
  host.write_block(DBG_DUMP, zeros);
  start_program();

  // Both harts have recorded their CSRs and spin
  start = cycle;
  do begin
    repeat (200) @(posedge clk);
    ready = 1;
    for (int h = 0; h < 2; h++) begin
      host.read32(DBG_INFO + 20'(DBG_INFO_BYTES * h + 4 * INFO_READY), value);
      if (value !== INFO_READY_VALUE) ready = 0;
    end
  end while (!ready && cycle - start < 20000);
  if (!ready) begin
    tb_error("dbg_regs did not reach its spin loop");
    return;
  end
  for (int h = 0; h < 2; h++)
    for (int i = 0; i < 8; i++) host.read32(DBG_INFO + 20'(DBG_INFO_BYTES * h + 4 * i), info[h][i]);

  dbg_activate();
  check_dm_registers();

  // A command to a running hart
  dbg_read_reg(1, gpr_regno(1), value, cmderr);
  if (cmderr !== CMDERR_HALT_RESUME)
    tb_error($sformatf("command to running hart 1 gave cmderr %0d, expected 4", cmderr));

  // HALT IN THE SPIN LOOP
  halt_one(0);
  expect_dmi(DMI_HALTSUM0, 32'h1, '1, "haltsum0 with hart 0 halted");
  expect_dmi(DMI_DMSTATUS, (32'(1) << DMSTATUS_ALLHALTED_BIT) | (32'(1) << DMSTATUS_ANYHALTED_BIT),
             DMSTATUS_STATE_MASK, "dmstatus of halted hart 0");
  regs[0] = '0;
  for (int r = 1; r < 32; r++) regs[r] = dbg_initial(r);
  expect_gprs(0, regs, "at the halt");

  // CSR READS
  expect_csr(0, CSR_MISA, MISA_VALUE, '1, "misa");
  expect_csr(0, CSR_MISA, info[0][INFO_MISA], '1, "misa as the program read it");
  expect_csr(0, CSR_MHARTID, 32'h0, '1, "mhartid");
  expect_csr(0, CSR_MSTATUS, info[0][INFO_MSTATUS], '1, "mstatus as the program read it");
  expect_csr(0, CSR_MTVEC, info[0][INFO_MTVEC], '1, "mtvec as the program read it");
  expect_csr(0, `TRI_CSR_DPC, info[0][INFO_SPIN], '1, "dpc at the spin loop");
  expect_csr(0, `TRI_CSR_DCSR,
             DCSR_DEBUGVER | (32'(1) << DCSR_STOPCOUNT)
             | (32'(`TRI_DBG_CAUSE_HALTREQ) << DCSR_CAUSE) | 32'(PRV_M),
             '1, "dcsr after haltreq");
  dbg_read_reg(0, csr_regno(CSR_MEPC), value, cmderr);
  if (cmderr !== CMDERR_NONE) tb_error($sformatf("read of mepc gave cmderr %0d", cmderr));
  dbg_read_reg(0, csr_regno(CSR_MINSTRET), first, cmderr);
  if (cmderr !== CMDERR_NONE) tb_error($sformatf("read of minstret gave cmderr %0d", cmderr));
  expect_csr(0, CSR_MINSTRET, first, '1, "minstret, which stops in debug mode");
  if (first == 0) tb_error("minstret 0 after the program ran");
  expect_gprs(0, regs, "after the CSR reads");

  // WRITABLE CSRS
  begin
    logic [11:0] csrs[3];
    csrs = '{CSR_MSCRATCH, `TRI_CSR_DSCRATCH0, `TRI_CSR_DSCRATCH1};
    foreach (csrs[i]) begin
      dbg_write_reg(0, csr_regno(csrs[i]), dbg_pattern(60 + i), cmderr);
      if (cmderr !== CMDERR_NONE)
        tb_error($sformatf("write of CSR %h gave cmderr %0d", csrs[i], cmderr));
    end
    foreach (csrs[i]) expect_csr(0, csrs[i], dbg_pattern(60 + i), '1, "written CSR");
  end
  expect_gprs(0, regs, "after the CSR writes");

  check_command_errors(regs);

  // EVERY GPR WRITTEN
  for (int r = 1; r < 32; r++) begin
    regs[r] = dbg_pattern(r);
    dbg_write_reg(0, gpr_regno(r), regs[r], cmderr);
    if (cmderr !== CMDERR_NONE) tb_error($sformatf("write of x%0d gave cmderr %0d", r, cmderr));
  end
  dbg_write_reg(0, gpr_regno(0), 32'hFFFF_FFFF, cmderr);
  if (cmderr !== CMDERR_NONE) tb_error($sformatf("write of x0 gave cmderr %0d", cmderr));
  dbg_read_reg(0, gpr_regno(0), value, cmderr);
  if (cmderr !== CMDERR_NONE || value !== 32'h0)
    tb_error($sformatf("x0 reads %h with cmderr %0d after a write", value, cmderr));
  expect_gprs(0, regs, "after every GPR was written");

  check_busy(regs);
  check_streaming(regs);
  check_resume_at_once(regs);

  // NONEXISTENT HARTS
  for (int hart = 16; hart < 32; hart += 15) begin
    dbg_select(hart);
    expect_dmi(DMI_DMSTATUS,
               (32'(1) << DMSTATUS_ALLNONEXISTENT_BIT) | (32'(1) << DMSTATUS_ANYNONEXISTENT_BIT),
               DMSTATUS_STATE_MASK, $sformatf("dmstatus with hartsel %0d", hart));
    expect_cmderr(debug_port().access_register(gpr_regno(1), 0), CMDERR_HALT_RESUME, $sformatf(
                  "command to hartsel %0d", hart));
  end
  dbg_select(0);

  // DUMP AND FINISH
  // Hart 0 stores the debugger's values and hart 1 its own.
  dbg_halt(16'h0003);
  expect_dmi(DMI_HALTSUM0, 32'h3, '1, "haltsum0 with harts 0 and 1 halted");
  for (int h = 0; h < 2; h++) begin
    dbg_write_reg(h, csr_regno(`TRI_CSR_DPC), info[h][INFO_DUMP], cmderr);
    if (cmderr !== CMDERR_NONE)
      tb_error($sformatf("write of dpc of hart %0d gave cmderr %0d", h, cmderr));
  end
  dbg_resume(16'h0003);
  wait_program();
  for (int h = 0; h < 2; h++) begin
    for (int r = 1; r < 32; r++) begin
      logic [31:0] expected;
      expected = (h == 0) ? regs[r] : dbg_initial(r);
      host.read32(DBG_DUMP + 20'(DBG_DUMP_BYTES * h + 4 * r), value);
      if (value !== expected)
        tb_error($sformatf("hart %0d stored x%0d as %h, expected %h", h, r, value, expected));
    end
  end
endtask
