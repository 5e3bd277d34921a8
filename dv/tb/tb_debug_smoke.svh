// EXTERNAL DEBUG SMOKE
localparam logic [19:0] DBG = 20'h8_3000;
localparam logic [19:0] DBG_DATA0 = DBG + 20'h010;
localparam logic [19:0] DBG_DMCONTROL = DBG + 20'h040;
localparam logic [19:0] DBG_DMSTATUS = DBG + 20'h044;
localparam logic [19:0] DBG_ABSTRACTCS = DBG + 20'h058;
localparam logic [19:0] DBG_COMMAND = DBG + 20'h05C;
localparam logic [19:0] DBG_SBCS = DBG + 20'h0E0;
localparam logic [19:0] DBG_SBADDRESS0 = DBG + 20'h0E4;
localparam logic [19:0] DBG_SBDATA0 = DBG + 20'h0F0;

localparam logic [31:0] DMCONTROL_DMACTIVE = 32'h0000_0001;
localparam logic [31:0] DMCONTROL_HALTREQ = 32'h8000_0000;
localparam logic [31:0] DMCONTROL_RESUMEREQ = 32'h4000_0000;
localparam int DMSTATUS_ALLHALTED = 9;
localparam int DMSTATUS_ALLRUNNING = 11;
localparam int DMSTATUS_ALLRESUMEACK = 17;
localparam int ABSTRACTCS_BUSY = 12;
// Access Register, 32 bits, transfer, read of GPR regno
localparam logic [31:0] COMMAND_READ_GPR = 32'h0022_1000;
// sbcs: sbreadonaddr [20], sbaccess [19:17], sbbusy [21], sberror [14:12]
localparam logic [31:0] SBCS_READ_ON_ADDR = 32'h0010_0000;
localparam int SBCS_BUSY = 21;
localparam logic [31:0] SBA_SCRATCH = 32'h9000_0000;  // external words the program leaves alone
localparam int DBG_POLLS = 200;
// PERF[0][1] counts the instructions hart 0 retires
localparam logic [19:0] PERF_HART0_RETIRED = CTRL_PERF + 20'h008;
localparam int HALT_AFTER_RETIRED = 150;

task automatic dbg_wait_status(int bit_index, string what);
  logic [31:0] status;
  for (int i = 0; i < DBG_POLLS; i++) begin
    host.read32(DBG_DMSTATUS, status);
    if (status[bit_index]) return;
  end
  tb_error($sformatf("dmstatus %08h: %s not seen after %0d reads", status, what, DBG_POLLS));
endtask

task automatic dbg_wait_sba(string what);
  logic [31:0] sbcs;
  for (int i = 0; i < DBG_POLLS; i++) begin
    host.read32(DBG_SBCS, sbcs);
    if (!sbcs[SBCS_BUSY]) break;
  end
  if (sbcs[SBCS_BUSY]) tb_error($sformatf("%s: sbcs %08h still busy", what, sbcs));
  else if (sbcs[14:12] != 3'd0) tb_error($sformatf("%s: sbcs %08h, sberror %0d", what, sbcs,
                                                   sbcs[14:12]));
endtask

// One system bus read of the program's first word and a word and a byte
// written to external memory, checked in the memory model
task automatic dbg_sba_smoke();
  logic [31:0] value;
  host.write32(DBG_SBCS, SBCS_READ_ON_ADDR | (32'd2 << 17));
  host.write32(DBG_SBADDRESS0, entry);
  dbg_wait_sba("system bus read");
  host.read32(DBG_SBDATA0, value);
  if (value !== mem.read_word(entry)) begin
    tb_error($sformatf("system bus read of %h: %h, memory holds %h", entry, value,
                       mem.read_word(entry)));
  end
  host.write32(DBG_SBCS, 32'd2 << 17);
  host.write32(DBG_SBADDRESS0, SBA_SCRATCH);
  host.write32(DBG_SBDATA0, 32'hCAFE_F00D);
  dbg_wait_sba("system bus word write");
  host.write32(DBG_SBCS, 32'd0);
  host.write32(DBG_SBADDRESS0, SBA_SCRATCH + 32'd5);
  host.write32(DBG_SBDATA0, 32'h0000_00A5);
  dbg_wait_sba("system bus byte write");
  if (mem.read_word(SBA_SCRATCH) !== 32'hCAFE_F00D || mem.read_byte(SBA_SCRATCH + 32'd5) !== 8'hA5)
  begin
    tb_error($sformatf("system bus writes left %h and %h in memory", mem.read_word(SBA_SCRATCH),
                       mem.read_byte(SBA_SCRATCH + 32'd5)));
  end
endtask

task automatic dbg_read_gpr(int number, output logic [31:0] value, output bit ok);
  logic [31:0] abstractcs;
  ok = 0;
  host.write32(DBG_COMMAND, COMMAND_READ_GPR | 32'(number));
  for (int i = 0; i < DBG_POLLS; i++) begin
    host.read32(DBG_ABSTRACTCS, abstractcs);
    if (!abstractcs[ABSTRACTCS_BUSY]) break;
  end
  if (abstractcs[ABSTRACTCS_BUSY]) begin
    tb_error($sformatf("x%0d: abstractcs %08h still busy", number, abstractcs));
    return;
  end
  if (abstractcs[10:8] != 3'd0) begin
    tb_error($sformatf("x%0d: abstractcs %08h, cmderr %0d", number, abstractcs, abstractcs[10:8]));
    return;
  end
  host.read32(DBG_DATA0, value);
  ok = 1;
endtask

// Hart 0 is halted while it runs the program, x1 to x31 are read by Access
// Register commands and compared with its register file, and the resumed hart
// must finish the program.
task automatic test_dbg_smoke();
  logic [31:0] value;
  logic [31:0] held;
  logic [31:0] retired;
  int nonzero;
  bit ok;
  if (hart_mask != 16'h0001) tb_error("dbg_smoke runs hart 0 alone (+harts=0001)");
  start_program();
  do host.read32(PERF_HART0_RETIRED, retired); while (retired < HALT_AFTER_RETIRED);
  host.write32(DBG_DMCONTROL, DMCONTROL_DMACTIVE);
  expect_reg(DBG_DMCONTROL, DMCONTROL_DMACTIVE, '1, "dmcontrol after dmactive 1");
  host.write32(DBG_DMCONTROL, DMCONTROL_DMACTIVE | DMCONTROL_HALTREQ);
  dbg_wait_status(DMSTATUS_ALLHALTED, "allhalted");
  host.write32(DBG_DMCONTROL, DMCONTROL_DMACTIVE);
  host.read32(PERF_HART0_RETIRED, retired);
  tb_info($sformatf("hart 0 halted at cycle %0d after %0d instructions", cycle, retired));

  nonzero = 0;
  for (int r = 1; r < 32; r++) begin
    dbg_read_gpr(r, value, ok);
    if (!ok) continue;
    if (value != 0) nonzero++;
`ifndef TRI_GATE_TOP
    held = dut.gen_tile[0].u_tile.gen_core[0].u_core.u_regfile.regs_reg[r];
    if (value !== held) tb_error($sformatf("x%0d: command read %08h, register file %08h", r, value,
                                           held));
`endif
  end
  if (nonzero < 4) tb_error($sformatf("only %0d of x1 to x31 read nonzero at the halt", nonzero));
  dbg_sba_smoke();

  host.write32(DBG_DMCONTROL, DMCONTROL_DMACTIVE | DMCONTROL_RESUMEREQ);
  dbg_wait_status(DMSTATUS_ALLRESUMEACK, "allresumeack");
  dbg_wait_status(DMSTATUS_ALLRUNNING, "allrunning");
  wait_program();
endtask
