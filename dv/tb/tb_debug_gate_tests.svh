// HALTS OF A NETLIST HART
// dbg_gate halts hart 0 once its retired count passes each of +halts seeded targets between
// +halt_from and +halt_to, steps it +halt_steps times at every halt and logs each stop in
// +halt_log. dv/gate/debug_halts.py compares every logged stop with Spike's state after as
// many commits as minstret. The case reads the hart only through its debug ports, so it also
// runs where hart 0's core is a netlist without trace signals.
localparam logic [11:0] GATE_CSR_MIE = 12'h304;
localparam logic [11:0] GATE_CSR_MCAUSE = 12'h342;
localparam logic [11:0] GATE_CSR_MTVAL = 12'h343;
localparam logic [11:0] GATE_CSR_MCYCLE = 12'hB00;
localparam logic [11:0] GATE_CSR_VSTART = 12'h008;
localparam logic [11:0] GATE_CSR_VXSAT = 12'h009;
localparam logic [11:0] GATE_CSR_VXRM = 12'h00A;
localparam logic [11:0] GATE_CSR_VCSR = 12'h00F;
localparam logic [11:0] GATE_CSR_VL = 12'hC20;
localparam logic [11:0] GATE_CSR_VTYPE = 12'hC21;
localparam logic [11:0] GATE_CSR_VLENB = 12'hC22;
localparam int GATE_CSRS = 14;
localparam int GATE_SCALAR_CSRS = 7;
localparam int GATE_DCSR_STEP = 2;
localparam int GATE_WRITE_GPR = 19;  // s3, the program's accumulator
localparam logic [31:0] GATE_PATTERN = 32'hA55A_C33C;
localparam logic [31:0] GATE_MTVEC_FLIP = 32'h0000_0F00;  // keeps the mode bits

// The compared CSRs, scalar ones first. A vector CSR reads with cmderr 3 while mstatus.VS is
// Off, which the comparison checks against Spike's mstatus.
function automatic logic [11:0] gate_csr(int index);
  case (index)
    0: return CSR_MSTATUS;
    1: return GATE_CSR_MIE;
    2: return CSR_MTVEC;
    3: return CSR_MSCRATCH;
    4: return CSR_MEPC;
    5: return GATE_CSR_MCAUSE;
    6: return GATE_CSR_MTVAL;
    7: return GATE_CSR_VSTART;
    8: return GATE_CSR_VXSAT;
    9: return GATE_CSR_VXRM;
    10: return GATE_CSR_VCSR;
    11: return GATE_CSR_VL;
    12: return GATE_CSR_VTYPE;
    default: return GATE_CSR_VLENB;
  endcase
endfunction

function automatic string gate_csr_name(int index);
  case (index)
    0: return "mstatus";
    1: return "mie";
    2: return "mtvec";
    3: return "mscratch";
    4: return "mepc";
    5: return "mcause";
    6: return "mtval";
    7: return "vstart";
    8: return "vxsat";
    9: return "vxrm";
    10: return "vcsr";
    11: return "vl";
    12: return "vtype";
    default: return "vlenb";
  endcase
endfunction

// A register read that must succeed
task automatic gate_read(logic [15:0] regno, string what, output logic [31:0] value);
  logic [2:0] cmderr;
  dbg_read_reg(0, regno, value, cmderr);
  if (cmderr !== CMDERR_NONE) tb_error($sformatf("read of %s gave cmderr %0d", what, cmderr));
endtask

task automatic gate_write(logic [15:0] regno, logic [31:0] value, string what);
  logic [2:0] cmderr;
  dbg_write_reg(0, regno, value, cmderr);
  if (cmderr !== CMDERR_NONE) tb_error($sformatf("write of %s gave cmderr %0d", what, cmderr));
endtask

task automatic gate_expect(logic [15:0] regno, logic [31:0] expected, string what);
  logic [31:0] value;
  gate_read(regno, what, value);
  if (value !== expected) tb_error($sformatf("%s reads %h, expected %h", what, value, expected));
endtask

// LOG OF ONE STOP
// The counters are read first and last, and neither may move in debug mode. mcycle has no
// Spike value, so only its presence and its stop are checked here.
task automatic gate_log_stop(int fd, string kind, ref int compared);
  logic [31:0] minstret, mcycle, dpc, dcsr, later;
  logic [31:0] regs[32];
  logic [31:0] value;
  logic [2:0] cmderr;
  string line;
  gate_read(csr_regno(CSR_MINSTRET), "minstret", minstret);
  gate_read(csr_regno(GATE_CSR_MCYCLE), "mcycle", mcycle);
  gate_read(csr_regno(`TRI_CSR_DPC), "dpc", dpc);
  gate_read(csr_regno(`TRI_CSR_DCSR), "dcsr", dcsr);
  line = $sformatf("%s minstret=%h dpc=%h dcsr=%h", kind, minstret, dpc, dcsr);

  for (int i = 0; i < GATE_CSRS; i++) begin
    dbg_read_reg(0, csr_regno(gate_csr(i)), value, cmderr);
    if (cmderr === CMDERR_NONE) begin
      line = {line, $sformatf(" %s=%h", gate_csr_name(i), value)};
      compared++;
    end else if (i >= GATE_SCALAR_CSRS && cmderr === CMDERR_EXCEPTION) begin
      line = {line, $sformatf(" %s=-", gate_csr_name(i))};
    end else begin
      tb_error($sformatf("read of %s gave cmderr %0d", gate_csr_name(i), cmderr));
    end
  end

  debug_port().read_gprs(0, regs, cmderr);
  if (cmderr !== CMDERR_NONE) tb_error($sformatf("GPR read gave cmderr %0d", cmderr));
  for (int r = 1; r < 32; r++) line = {line, $sformatf(" x%0d=%h", r, regs[r])};
  compared += 31;

  gate_read(csr_regno(CSR_MINSTRET), "minstret", later);
  if (later !== minstret) tb_error($sformatf("minstret moved from %h to %h in debug mode", minstret,
                                             later));
  gate_read(csr_regno(GATE_CSR_MCYCLE), "mcycle", later);
  if (later !== mcycle) tb_error($sformatf("mcycle moved from %h to %h in debug mode", mcycle, later
                                 ));
  if (mcycle <= minstret)
    tb_error($sformatf("mcycle %h not above minstret %h", mcycle, minstret));
  gate_expect(csr_regno(CSR_MHARTID), 32'h0, "mhartid");

  $fdisplay(fd, "%s", line);
  tb_info($sformatf("hart 0 %s at minstret %0d, dpc %h, dcsr %h", kind, minstret, dpc, dcsr));
endtask

// WRITES
// A GPR and two CSRs that the program still uses take a pattern, are read back and get their
// value back, so the run stays comparable with Spike. dscratch0 belongs to the debugger.
task automatic gate_write_checks();
  logic [31:0] kept;
  gate_read(gpr_regno(GATE_WRITE_GPR), "s3", kept);
  gate_write(gpr_regno(GATE_WRITE_GPR), GATE_PATTERN, "s3");
  gate_expect(gpr_regno(GATE_WRITE_GPR), GATE_PATTERN, "s3 after its write");
  gate_write(gpr_regno(GATE_WRITE_GPR), kept, "s3");
  gate_expect(gpr_regno(GATE_WRITE_GPR), kept, "s3 after its restore");

  gate_read(csr_regno(CSR_MTVEC), "mtvec", kept);
  gate_write(csr_regno(CSR_MTVEC), kept ^ GATE_MTVEC_FLIP, "mtvec");
  gate_expect(csr_regno(CSR_MTVEC), kept ^ GATE_MTVEC_FLIP, "mtvec after its write");
  gate_write(csr_regno(CSR_MTVEC), kept, "mtvec");
  gate_expect(csr_regno(CSR_MTVEC), kept, "mtvec after its restore");

  gate_read(csr_regno(CSR_MSCRATCH), "mscratch", kept);
  gate_write(csr_regno(CSR_MSCRATCH), ~kept, "mscratch");
  gate_expect(csr_regno(CSR_MSCRATCH), ~kept, "mscratch after its write");
  gate_write(csr_regno(CSR_MSCRATCH), kept, "mscratch");
  gate_expect(csr_regno(CSR_MSCRATCH), kept, "mscratch after its restore");

  gate_write(csr_regno(`TRI_CSR_DSCRATCH0), GATE_PATTERN, "dscratch0");
  gate_expect(csr_regno(`TRI_CSR_DSCRATCH0), GATE_PATTERN, "dscratch0 after its write");
  tb_info("hart 0: s3, mtvec, mscratch and dscratch0 written and read back");
endtask

// STEPS
// dcsr.step is set and read back, and each resume must come back halted after one
// instruction. The step bit is cleared before the final resume.
task automatic gate_steps(int fd, int steps, ref int compared);
  logic [31:0] dcsr;
  logic [31:0] status;
  bit seen;
  gate_read(csr_regno(`TRI_CSR_DCSR), "dcsr", dcsr);
  dcsr[GATE_DCSR_STEP] = 1'b1;
  gate_write(csr_regno(`TRI_CSR_DCSR), dcsr, "dcsr");
  gate_expect(csr_regno(`TRI_CSR_DCSR), dcsr, "dcsr with step set");
  for (int s = 0; s < steps; s++) begin
    resume_one(0);
    debug_port().wait_status(DMSTATUS_ALLHALTED_BIT, "allhalted after a step", DBG_POLL_TIMEOUT,
                             seen, status);
    gate_log_stop(fd, "step", compared);
  end
  gate_read(csr_regno(`TRI_CSR_DCSR), "dcsr", dcsr);
  dcsr[GATE_DCSR_STEP] = 1'b0;
  gate_write(csr_regno(`TRI_CSR_DCSR), dcsr, "dcsr");
endtask

task automatic test_dbg_gate();
  string path;
  int fd;
  int halts, steps, from, to, write_halt;
  int done_halts, compared;
  longint unsigned halt_seed;
  tb_rng halt_rng;
  int targets[$];
  path = "";
  halts = 6;
  steps = 2;
  from = 200;
  to = 2000;
  write_halt = 1;
  halt_seed = 1;
  void'($value$plusargs("halt_log=%s", path));
  void'($value$plusargs("halts=%d", halts));
  void'($value$plusargs("halt_steps=%d", steps));
  void'($value$plusargs("halt_from=%d", from));
  void'($value$plusargs("halt_to=%d", to));
  void'($value$plusargs("write_halt=%d", write_halt));
  void'($value$plusargs("halt_seed=%d", halt_seed));
  if (hart_mask != 16'h0001) tb_error("dbg_gate runs hart 0 alone (+harts=0001)");
  if (path == "") begin
    tb_error("dbg_gate needs +halt_log");
    return;
  end
  fd = $fopen(path, "w");
  if (fd == 0) begin
    tb_error($sformatf("cannot open %s", path));
    return;
  end
  halt_rng = new(halt_seed);
  for (int i = 0; i < halts; i++) targets.push_back(from + int'(halt_rng.below(to - from)));
  targets.sort();
  done_halts = 0;
  compared = 0;

  start_program();
  dbg_activate();
  fork
    wait_program();
    foreach (targets[i]) begin
      logic [31:0] retired;
      do host.read32(PERF_HART0_RETIRED, retired); while (retired < targets[i] && !program_done);
      if (program_done) break;
      halt_one(0);
      expect_dmi(DMI_HALTSUM0, 32'h1, '1, "haltsum0 with hart 0 halted");
      gate_log_stop(fd, "halt", compared);
      if (i == write_halt) gate_write_checks();
      gate_steps(fd, steps, compared);
      resume_one(0);
      done_halts++;
    end
  join
  $fclose(fd);
  tb_info($sformatf("%0d halts with %0d steps each, %0d register values logged", done_halts, steps,
                    compared));
  if (done_halts < halts)
    tb_error($sformatf("the program ended after %0d of %0d halts", done_halts, halts));
endtask
