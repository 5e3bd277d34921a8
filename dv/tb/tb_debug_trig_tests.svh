// REGISTER NUMBERS OF ACCESS REGISTER
localparam logic [15:0] DBGT_VSTART = 16'h0008;
localparam logic [15:0] DBGT_MSTATUS = 16'h0300;
localparam logic [15:0] DBGT_MEPC = 16'h0341;
localparam logic [15:0] DBGT_MCAUSE = 16'h0342;
localparam logic [15:0] DBGT_MTVAL = 16'h0343;
localparam logic [15:0] DBGT_MIP = 16'h0344;
localparam logic [15:0] DBGT_TSELECT = 16'h07A0;
localparam logic [15:0] DBGT_TDATA1 = 16'h07A1;
localparam logic [15:0] DBGT_TDATA2 = 16'h07A2;
localparam logic [15:0] DBGT_TINFO = 16'h07A4;
localparam logic [15:0] DBGT_DCSR = 16'h07B0;
localparam logic [15:0] DBGT_DPC = 16'h07B1;
localparam logic [15:0] DBGT_VL = 16'h0C20;
localparam logic [15:0] DBGT_VTYPE = 16'h0C21;

function automatic logic [15:0] dbgt_gpr(int number);
  return REGNO_GPR0 + 16'(number);
endfunction

// Integer registers by ABI name
localparam int DBGT_T0 = 5;
localparam int DBGT_T1 = 6;
localparam int DBGT_S0 = 8;
localparam int DBGT_S1 = 9;
localparam int DBGT_A0 = 10;
localparam int DBGT_A1 = 11;
localparam int DBGT_A2 = 12;
localparam int DBGT_A3 = 13;
localparam int DBGT_A4 = 14;
localparam int DBGT_A5 = 15;
localparam int DBGT_A6 = 16;
localparam int DBGT_A7 = 17;
localparam int DBGT_S3 = 19;
localparam int DBGT_S7 = 23;
localparam int DBGT_S8 = 24;

// abstractcs and dcsr
localparam logic [31:0] DBGT_CMDERR_CLEAR = 32'h0000_0700;
localparam logic [31:0] DBGT_EBREAKM = 32'h0000_8000;
localparam logic [31:0] DBGT_EBREAKU = 32'h0000_1000;
localparam logic [31:0] DBGT_STEPIE = 32'h0000_0800;
localparam logic [31:0] DBGT_STEP = 32'h0000_0004;
localparam int DBGT_CAUSE_EBREAK = 1;
localparam int DBGT_CAUSE_TRIGGER = 2;
localparam int DBGT_CAUSE_HALTREQ = 3;
localparam int DBGT_CAUSE_STEP = 4;
localparam logic [1:0] DBGT_PRV_U = 2'd0;
localparam logic [1:0] DBGT_PRV_M = 2'd3;

// Access Register with postexec alone, a GPR write from data0 followed by the program
// buffer, and a command type that does not exist
localparam logic [31:0] DBGT_CMD_POSTEXEC = 32'h0004_0000;
localparam logic [31:0] DBGT_CMD_WRITE_POSTEXEC = 32'h0027_0000;
localparam logic [31:0] DBGT_CMD_BAD_TYPE = 32'h0100_0000;

// mcontrol6 fields
localparam logic [31:0] DBGT_MC6 = 32'h6000_0000;
localparam logic [31:0] DBGT_DMODE = 32'h0800_0000;
localparam logic [31:0] DBGT_HIT0 = 32'h0040_0000;
localparam logic [31:0] DBGT_HALT = 32'h0000_1000;  // action 1
localparam logic [31:0] DBGT_CHAIN = 32'h0000_0800;
localparam logic [31:0] DBGT_NAPOT = 32'h0000_0080;
localparam logic [31:0] DBGT_GE = 32'h0000_0100;
localparam logic [31:0] DBGT_LT = 32'h0000_0180;
localparam logic [31:0] DBGT_MODE_M = 32'h0000_0040;
localparam logic [31:0] DBGT_MODE_U = 32'h0000_0008;
localparam logic [31:0] DBGT_EXECUTE = 32'h0000_0004;
localparam logic [31:0] DBGT_STORE = 32'h0000_0002;
localparam logic [31:0] DBGT_LOAD = 32'h0000_0001;
localparam logic [31:0] DBGT_DEBUG_TRIGGER = DBGT_MC6 | DBGT_DMODE | DBGT_HALT;
localparam logic [31:0] DBGT_TINFO_VALUE = 32'h0100_8040;

// sbcs fields
localparam logic [31:0] DBGT_SBBUSYERROR = 32'h0040_0000;
localparam logic [31:0] DBGT_SBREADONADDR = 32'h0010_0000;
localparam logic [31:0] DBGT_SBAUTOINCREMENT = 32'h0001_0000;
localparam logic [31:0] DBGT_SBREADONDATA = 32'h0000_8000;
localparam logic [31:0] DBGT_SBERROR_CLEAR = 32'h0000_7000;
// sbversion 1, sbaccess 2, sbasize 32, accesses of 8, 16 and 32 bits
localparam logic [31:0] DBGT_SBCS_RESET = 32'h2004_0407;
localparam logic [2:0] DBGT_SBERR_DECERR = 2;
localparam logic [2:0] DBGT_SBERR_ALIGN = 3;
localparam logic [2:0] DBGT_SBERR_SIZE = 4;
localparam logic [2:0] DBGT_SBERR_SLVERR = 7;

localparam logic [3:0] DBGT_SBA_ID = 4'd8;
localparam logic [31:0] DBGT_MCAUSE_MSI = 32'h8000_0003;
localparam int DBGT_HALT_TIMEOUT = 20000;
localparam logic [31:0] DBGT_READY = WINDOW_BASE + 32'h2_4800;  // a program's ready word
localparam int DBGT_TRIGGERS = 4;

// INSTRUCTION WORDS FOR THE PROGRAM BUFFER
localparam logic [31:0] RV_EBREAK = 32'h0010_0073;
localparam logic [31:0] RV_CEBREAK = 32'h0000_9002;
localparam logic [9:0] RV_E32_M1 = 10'h0D0;  // e32, m1, ta, ma

function automatic logic [31:0] rv_itype(logic [6:0] opcode, logic [2:0] funct3, int rd, int rs1,
                                         int imm);
  return {12'(imm), 5'(rs1), funct3, 5'(rd), opcode};
endfunction

function automatic logic [31:0] rv_stype(logic [2:0] funct3, int rs2, int rs1, int imm);
  logic [11:0] offset;
  offset = 12'(imm);
  return {offset[11:5], 5'(rs2), 5'(rs1), funct3, offset[4:0], 7'b0100011};
endfunction

function automatic logic [31:0] rv_btype(logic [2:0] funct3, int rs1, int rs2, int imm);
  logic [12:0] offset;
  offset = 13'(imm);
  return {offset[12], offset[10:5], 5'(rs2), 5'(rs1), funct3, offset[4:1], offset[11], 7'b1100011};
endfunction

function automatic logic [31:0] rv_lw(int rd, int rs1, int imm);
  return rv_itype(7'b0000011, 3'b010, rd, rs1, imm);
endfunction

function automatic logic [31:0] rv_sw(int rs2, int rs1, int imm);
  return rv_stype(3'b010, rs2, rs1, imm);
endfunction

function automatic logic [31:0] rv_sb(int rs2, int rs1, int imm);
  return rv_stype(3'b000, rs2, rs1, imm);
endfunction

function automatic logic [31:0] rv_addi(int rd, int rs1, int imm);
  return rv_itype(7'b0010011, 3'b000, rd, rs1, imm);
endfunction

function automatic logic [31:0] rv_add(int rd, int rs1, int rs2);
  return {7'b0000000, 5'(rs2), 5'(rs1), 3'b000, 5'(rd), 7'b0110011};
endfunction

function automatic logic [31:0] rv_div(int rd, int rs1, int rs2);
  return {7'b0000001, 5'(rs2), 5'(rs1), 3'b100, 5'(rd), 7'b0110011};
endfunction

function automatic logic [31:0] rv_beq(int rs1, int rs2, int offset);
  return rv_btype(3'b000, rs1, rs2, offset);
endfunction

function automatic logic [31:0] rv_bne(int rs1, int rs2, int offset);
  return rv_btype(3'b001, rs1, rs2, offset);
endfunction

function automatic logic [31:0] rv_csrr(int rd, logic [11:0] csr);
  return {csr, 5'd0, 3'b010, 5'(rd), 7'b1110011};
endfunction

function automatic logic [31:0] rv_csrw(logic [11:0] csr, int rs1);
  return {csr, 5'(rs1), 3'b001, 5'd0, 7'b1110011};
endfunction

function automatic logic [31:0] rv_vsetivli(int rd, int avl, logic [9:0] vtypei);
  return {2'b11, vtypei, 5'(avl), 3'b111, 5'(rd), 7'b1010111};
endfunction

function automatic logic [31:0] rv_vle32(int vd, int rs1);
  return {3'b000, 1'b0, 2'b00, 1'b1, 5'b00000, 5'(rs1), 3'b110, 5'(vd), 7'b0000111};
endfunction

function automatic logic [31:0] rv_vse32(int vs3, int rs1);
  return {3'b000, 1'b0, 2'b00, 1'b1, 5'b00000, 5'(rs1), 3'b110, 5'(vs3), 7'b0100111};
endfunction

function automatic logic [31:0] rv_vadd_vv(int vd, int vs2, int vs1);
  return {6'b000000, 1'b1, 5'(vs2), 5'(vs1), 3'b000, 5'(vd), 7'b1010111};
endfunction

// SYSTEM BUS TRAFFIC ON THE AXI MASTER
// Every AR and AW with the system bus ID must be a single INCR beat of the access size with
// the stated cache and protection attributes, and every W beat of such a write must enable
// exactly the bytes of the access.
int dbgt_sba_reads;
int dbgt_sba_writes;
int dbgt_sba_bad;
logic [31:0] dbgt_aw_addr[$];
logic [2:0] dbgt_aw_size[$];
logic [3:0] dbgt_aw_id[$];
int dbgt_aw_beats[$];
logic [15:0] dbgt_w_strb[$];
bit dbgt_w_last[$];

function automatic void dbgt_sba_error(string msg);
  dbgt_sba_bad++;
  tb_error(msg);
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    dbgt_aw_addr.delete();
    dbgt_aw_size.delete();
    dbgt_aw_id.delete();
    dbgt_aw_beats.delete();
    dbgt_w_strb.delete();
    dbgt_w_last.delete();
  end else begin
    if (m_axi.arvalid && m_axi.arready && m_axi.arid == DBGT_SBA_ID) begin
      dbgt_sba_reads++;
      if (m_axi.arlen != 0 || m_axi.arburst != BURST_INCR || m_axi.arsize > 3'd2
          || m_axi.arcache != 4'b0010 || m_axi.arprot != 3'b001 || m_axi.arlock != 1'b0
          || (m_axi.araddr & ((32'd1 << m_axi.arsize) - 1)) != 0)
        dbgt_sba_error($sformatf(
                       "system bus AR addr %h len %0d size %0d burst %0d cache %b prot %b lock %b",
                       m_axi.araddr, m_axi.arlen, m_axi.arsize, m_axi.arburst, m_axi.arcache,
                       m_axi.arprot, m_axi.arlock));
    end
    if (m_axi.awvalid && m_axi.awready) begin
      dbgt_aw_addr.push_back(m_axi.awaddr);
      dbgt_aw_size.push_back(m_axi.awsize);
      dbgt_aw_id.push_back(m_axi.awid);
      dbgt_aw_beats.push_back(int'(m_axi.awlen) + 1);
      if (m_axi.awid == DBGT_SBA_ID) begin
        dbgt_sba_writes++;
        if (m_axi.awlen != 0 || m_axi.awburst != BURST_INCR || m_axi.awsize > 3'd2
            || m_axi.awcache != 4'b0010 || m_axi.awprot != 3'b001 || m_axi.awlock != 1'b0
            || (m_axi.awaddr & ((32'd1 << m_axi.awsize) - 1)) != 0)
          dbgt_sba_error($sformatf(
                       "system bus AW addr %h len %0d size %0d burst %0d cache %b prot %b lock %b",
                         m_axi.awaddr, m_axi.awlen, m_axi.awsize, m_axi.awburst, m_axi.awcache,
                         m_axi.awprot, m_axi.awlock));
      end
    end
    if (m_axi.wvalid && m_axi.wready) begin
      dbgt_w_strb.push_back(16'(m_axi.wstrb));
      dbgt_w_last.push_back(m_axi.wlast);
    end

    // W beats pair with the AWs in order
    while (dbgt_aw_addr.size() > 0 && dbgt_w_strb.size() > 0) begin
      logic [15:0] strb;
      logic [15:0] lanes;
      bit last;
      strb = dbgt_w_strb.pop_front();
      last = dbgt_w_last.pop_front();
      if (dbgt_aw_id[0] == DBGT_SBA_ID) begin
        lanes = 16'(((32'd1 << (32'd1 << dbgt_aw_size[0])) - 1) << dbgt_aw_addr[0][3:0]);
        if (strb != lanes || !last)
          dbgt_sba_error($sformatf("system bus W at %h size %0d: strobes %h, last %0d",
                                   dbgt_aw_addr[0], dbgt_aw_size[0], strb, last));
      end
      dbgt_aw_beats[0]--;
      if (dbgt_aw_beats[0] == 0) begin
        void'(dbgt_aw_addr.pop_front());
        void'(dbgt_aw_size.pop_front());
        void'(dbgt_aw_id.pop_front());
        void'(dbgt_aw_beats.pop_front());
      end
    end
  end
end

// PROGRAM SYMBOLS
// From the program's nm listing (+dbgt_syms), or the sym lines of the step file
logic [31:0] dbgt_sym[string];
logic [31:0] dbgt_step_pc[$];

task automatic dbgt_read_symbols(string path);
  int fd;
  string line;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    tb_error($sformatf("cannot open the symbol table %s", path));
    return;
  end
  while ($fgets(line, fd) > 0) begin
    logic [31:0] a;
    string kind, name;
    if (line.len() > 0 && line.getc(0) == " ") continue;  // undefined
    if ($sscanf(line, "%h %s %s", a, kind, name) != 3) begin
      tb_error($sformatf("unparsed symbol line '%s'", line));
      continue;
    end
    dbgt_sym[name] = a;
  end
  $fclose(fd);
endtask

// The step file: "sym NAME ADDR" and, in step order, "pc ADDR" from Spike
task automatic dbgt_read_steps(string path);
  int fd;
  string line;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    tb_error($sformatf("cannot open the step file %s", path));
    return;
  end
  while ($fgets(line, fd) > 0) begin
    logic [31:0] a;
    string name;
    if ($sscanf(line, "sym %s %h", name, a) == 2) dbgt_sym[name] = a;
    else if ($sscanf(line, "pc %h", a) == 1) dbgt_step_pc.push_back(a);
    else tb_error($sformatf("unparsed step line '%s'", line));
  end
  $fclose(fd);
endtask

function automatic logic [31:0] dbgt_addr(string name);
  if (!dbgt_sym.exists(name)) begin
    tb_error($sformatf("no symbol %s", name));
    return 'x;
  end
  return dbgt_sym[name];
endfunction

// Program buffer of the given words, the rest ebreak
function automatic void dbgt_words(output logic [31:0] words[8], input logic [31:0] w0,
                                   input logic [31:0] w1 = RV_EBREAK, w2 = RV_EBREAK,
                                   w3 = RV_EBREAK, w4 = RV_EBREAK, w5 = RV_EBREAK,
                                   w6 = RV_EBREAK, w7 = RV_EBREAK);
  words = '{w0, w1, w2, w3, w4, w5, w6, w7};
endfunction

// DEBUGGER HELPERS
// The checks that the cases repeat many times live in a class, which the simulator keeps as
// one body instead of copying it into every call site.
class tb_dbgt;
  tb_debugger dbg;
  axi_host_port port;

  function new(tb_debugger debug_model, axi_host_port host_port);
    dbg  = debug_model;
    port = host_port;
  endfunction

  // REGISTERS THROUGH ABSTRACT COMMANDS
  task get(int hart, logic [15:0] regno, output logic [31:0] value, input string what);
    logic [2:0] cmderr;
    dbg.read_reg(hart, regno, value, cmderr);
    if (cmderr !== CMDERR_NONE) begin
      tb_error($sformatf("hart %0d: reading %s (regno %h) gave cmderr %0d", hart, what, regno,
                         cmderr));
      value = 'x;
    end
  endtask

  task set(int hart, logic [15:0] regno, logic [31:0] value, string what);
    logic [2:0] cmderr;
    dbg.write_reg(hart, regno, value, cmderr);
    if (cmderr !== CMDERR_NONE)
      tb_error($sformatf("hart %0d: writing %s (regno %h) gave cmderr %0d", hart, what, regno,
                         cmderr));
  endtask

  task expect_reg(int hart, logic [15:0] regno, logic [31:0] expected, string what);
    logic [31:0] value;
    get(hart, regno, value, what);
    if (value !== expected)
      tb_error($sformatf("hart %0d: %s reads %h, expected %h", hart, what, value, expected));
  endtask

  task dcsr(int hart, logic [31:0] set_bits, logic [31:0] clear_bits);
    logic [31:0] value;
    get(hart, DBGT_DCSR, value, "dcsr");
    set(hart, DBGT_DCSR, (value & ~clear_bits) | set_bits, "dcsr");
  endtask

  task run_progbuf(int hart, logic [31:0] words[8], logic [2:0] expected_cmderr, string what);
    logic [2:0] cmderr;
    dbg.exec_progbuf(hart, words, cmderr);
    if (cmderr !== expected_cmderr)
      tb_error($sformatf("hart %0d: program buffer %s gave cmderr %0d, expected %0d", hart, what,
                         cmderr, expected_cmderr));
  endtask

  task wait_idle(output logic [31:0] abstractcs);
    dbg.wait_idle(DBG_POLL_TIMEOUT, abstractcs);
  endtask

  // A window register read through the host port
  task host_expect(logic [19:0] offset, logic [31:0] expected, string what);
    logic [31:0] value;
    port.read32(offset, value, RESP_OKAY);
    if (value !== expected)
      tb_error($sformatf("%s: word %h reads %h, expected %h", what, offset, value, expected));
  endtask

  // TRIGGERS
  task trigger(int hart, int index, logic [31:0] tdata1, logic [31:0] tdata2);
    logic [31:0] value;
    set(hart, DBGT_TSELECT, 32'(index), "tselect");
    set(hart, DBGT_TDATA2, tdata2, "tdata2");
    set(hart, DBGT_TDATA1, tdata1, "tdata1");
    get(hart, DBGT_TDATA1, value, "tdata1");
    if (value !== tdata1)
      tb_error($sformatf("hart %0d trigger %0d: tdata1 reads %h after writing %h", hart, index,
                         value, tdata1));
  endtask

  task clear_triggers(int hart);
    for (int i = 0; i < DBGT_TRIGGERS; i++) begin
      set(hart, DBGT_TSELECT, 32'(i), "tselect");
      set(hart, DBGT_TDATA1, 32'h0, "tdata1");
    end
  endtask

  task expect_hit(int hart, int index, bit expected, string what);
    logic [31:0] value;
    set(hart, DBGT_TSELECT, 32'(index), "tselect");
    get(hart, DBGT_TDATA1, value, "tdata1");
    if (((value & DBGT_HIT0) != 0) !== expected)
      tb_error($sformatf("%s: trigger %0d hit0 %b, expected %0d (tdata1 %h)", what, index,
                         (value & DBGT_HIT0) != 0, expected, value));
  endtask

  // HALT AND RESUME
  task wait_halted(int hart, int limit, output bit halted);
    logic [31:0] status;
    longint unsigned start;
    dbg.select(hart);
    start = cycle;
    do dbg.dmi_read(DMI_DMSTATUS, status);
    while (status[DMSTATUS_ALLHALTED_BIT] !== 1'b1 && cycle - start < longint'(limit));
    halted = status[DMSTATUS_ALLHALTED_BIT] === 1'b1;
  endtask

  // Waits for the halt, then checks dcsr.cause, dpc and the mode in dcsr.prv. ok is 0 when
  // the hart did not halt or halted elsewhere.
  task expect_halt(int hart, int cause, logic [31:0] pc, logic [1:0] prv, string what,
                   output bit ok);
    logic [31:0] value, dpc;
    wait_halted(hart, DBGT_HALT_TIMEOUT, ok);
    if (!ok) begin
      tb_error($sformatf("%s: hart %0d not halted within %0d cycles (dpc expected %h)", what,
                         hart, DBGT_HALT_TIMEOUT, pc));
      return;
    end
    get(hart, DBGT_DCSR, value, "dcsr");
    get(hart, DBGT_DPC, dpc, "dpc");
    if (int'(value[8:6]) != cause || dpc !== pc || value[1:0] !== prv) begin
      tb_error($sformatf(
               "%s: hart %0d halted with cause %0d, dpc %h, prv %0d, expected %0d, %h, %0d", what,
               hart, value[8:6], dpc, value[1:0], cause, pc, prv));
      ok = dpc === pc;
    end
  endtask

  task resume(int hart);
    dbg.resume(16'(1 << hart), DBG_POLL_TIMEOUT);
  endtask

  // One step with dcsr.step set: cause 4 at the expected PC
  task step(int hart, logic [31:0] pc, string what, output bit ok);
    resume(hart);
    expect_halt(hart, DBGT_CAUSE_STEP, pc, DBGT_PRV_M, what, ok);
  endtask

  // SYSTEM BUS
  task sb_wait(output logic [31:0] sbcs);
    dbg.wait_sb_idle(sbcs);
  endtask

  task sb_expect_error(logic [2:0] expected, string what);
    logic [31:0] sbcs;
    sb_wait(sbcs);
    if (sbcs[SBCS_SBERROR+:3] !== expected)
      tb_error($sformatf("%s: sberror %0d, expected %0d (sbcs %h)", what, sbcs[SBCS_SBERROR+:3],
                         expected, sbcs));
    if (sbcs[SBCS_SBERROR+:3] != 0)
      dbg.dmi_write(DMI_SBCS, (sbcs & ~DBGT_SBBUSYERROR) | DBGT_SBERROR_CLEAR);
  endtask
endclass

tb_dbgt dbgt_helper;

function automatic tb_dbgt dbgt();
  if (dbgt_helper == null) dbgt_helper = new(debug_port(), host.port);
  return dbgt_helper;
endfunction

// Counts of system bus transfers on the AXI master, after the last one has settled
task automatic dbgt_sb_expect_traffic(int reads, int writes, string what);
  repeat (20) @(posedge clk);
  if (dbgt_sba_reads != reads || dbgt_sba_writes != writes)
    tb_error($sformatf(
             "%s: %0d system bus reads and %0d writes on the AXI master, expected %0d and %0d",
             what, dbgt_sba_reads, dbgt_sba_writes, reads, writes));
endtask

// External memory bytes as the memory model holds them, zero-extended
function automatic logic [31:0] dbgt_mem_value(logic [31:0] addr, int size_log2);
  logic [31:0] value;
  value = '0;
  for (int k = 0; k < (1 << size_log2); k++) value[8*k+:8] = mem.read_byte(addr + 32'(k));
  return value;
endfunction

// CASE SELECTION
// Every case starts here, so that the program is started and waited for in one place. The
// harts a case debugs are halted before their first fetch: each must halt with cause 3 at
// BOOT_ADDR and stay halted when FETCH_EN is then set.
task automatic test_dbgt(string name);
  logic [15:0] halted_harts;
  string path;
  bit ok, finish;
  case (name)
    "dbgt_step": halted_harts = 16'h0003;
    "dbgt_progbuf": halted_harts = 16'h0020;
    "dbgt_autoexec": halted_harts = 16'h0200;
    "dbgt_sba", "dbgt_sba_err", "dbgt_pberr": halted_harts = 16'h0000;
    default: halted_harts = 16'h0001;
  endcase
  if ($value$plusargs("dbgt_syms=%s", path)) dbgt_read_symbols(path);
  if ($value$plusargs("dbgt_steps=%s", path)) dbgt_read_steps(path);

  // HALT BEFORE THE FIRST FETCH
  dbg_activate();
  ok = 1;
  if (halted_harts != 0) begin
    for (int h = 0; h < 16; h++)
      if (halted_harts[h]) host.write32(CTRL_BOOT_ADDR + 20'(4 * h), entry);
    dbg_halt(halted_harts);
    for (int h = 0; h < 16; h++) begin
      bit halted;
      if (!halted_harts[h]) continue;
      dbgt().expect_halt(h, DBGT_CAUSE_HALTREQ, entry, DBGT_PRV_M, "halt before the first fetch",
                         halted);
      ok &= halted;
    end
    hart_mask = halted_harts;
  end
  if (!ok) return;
  host.write32(DBGT_READY[19:0], 0);
  host.write32(CTRL_ERR_STATUS, 32'h7);
  if (halted_harts != 0 || hex_path != "") start_program();
  if (halted_harts != 0) begin
    repeat (200) @(posedge clk);
    for (int h = 0; h < 16; h++) begin
      bit halted;
      if (!halted_harts[h]) continue;
      dbgt().wait_halted(h, 1, halted);
      if (!halted) begin
        tb_error($sformatf("hart %0d left the halt when FETCH_EN was set", h));
        ok = 0;
      end
    end
  end
  if (!ok) return;

  finish = 0;
  case (name)
    "dbgt_step": dbgt_case_step(finish);
    "dbgt_trig": dbgt_case_trig(finish);
    "dbgt_ebreak": dbgt_case_ebreak(finish);
    "dbgt_swbp": dbgt_case_swbp(finish);
    "dbgt_sba": dbgt_case_sba();
    "dbgt_sba_err": dbgt_case_sba_err();
    "dbgt_progbuf": dbgt_case_progbuf();
    "dbgt_pbvec": dbgt_case_pbvec(finish);
    "dbgt_pberr": dbgt_case_pberr(finish);
    "dbgt_autoexec": dbgt_case_autoexec();
    default: tb_error($sformatf("unknown debug case %s", name));
  endcase
  if (finish) begin
    wait_program();
    report_monitors();
  end
endtask

// STEP
// Hart 0 is stepped from step_start with dpc written while it waits for its first fetch.
// The PCs up to the WFI are Spike's. The WFI is stepped while its barrier partner (hart 1)
// is halted, and from it to step_irq every instruction is a 4-byte one without a branch, so
// each step moves dpc on by 4. MSIP, which Spike does not model, is set at step_irq: two
// steps with stepie 0 must not take it, and the step with stepie 1 halts at the handler.
task automatic dbgt_case_step(output bit finish);
  logic [31:0] value, cause_before, generation;
  logic [31:0] wfi_pc, irq_pc, trap_pc;
  bit ok;
  finish = 0;
  if (dbgt_step_pc.size() < 2) begin
    tb_error($sformatf("the step file (+dbgt_steps) holds %0d PCs", dbgt_step_pc.size()));
    return;
  end
  wfi_pc  = dbgt_addr("step_wfi");
  irq_pc  = dbgt_addr("step_irq");
  trap_pc = dbgt_addr("step_trap");
  if (dbgt_step_pc[0] !== dbgt_addr("step_start") || dbgt_step_pc[$] !== wfi_pc
      || irq_pc !== wfi_pc + 16) begin
    tb_error("step file does not run from step_start to step_wfi, or step_irq moved");
    return;
  end
  dbgt().set(0, DBGT_DPC, dbgt_step_pc[0], "dpc");
  dbgt().dcsr(0, DBGT_STEP, DBGT_STEPIE);

  // SPIKE PART
  for (int i = 1; i < dbgt_step_pc.size(); i++) begin
    dbgt().step(0, dbgt_step_pc[i], $sformatf("step %0d from %h", i, dbgt_step_pc[i-1]), ok);
    if (!ok) return;
  end
  tb_info($sformatf("%0d steps matched Spike", dbgt_step_pc.size() - 1));

  // WFI WITH THE PARTNER HALTED
  host.read32(SYNC_BAR + 20'h8, generation);
  dbgt().step(0, wfi_pc + 4, "stepped WFI with hart 1 halted", ok);
  if (!ok) return;
  dbgt().host_expect(SYNC_BAR + 20'h8, generation, "barrier 0 status after the stepped WFI");
  for (int k = 2; k <= 4; k++) begin
    dbgt().step(0, wfi_pc + 32'(4 * k), "step towards step_irq", ok);
    if (!ok) return;
  end

  // PENDING INTERRUPT
  host.write32(SYNC_MSIP, 32'h1);
  repeat (20) @(posedge clk);
  dbgt().get(0, DBGT_MIP, value, "mip");
  if (!value[3]) tb_error($sformatf("MSIP set but mip %h", value));
  dbgt().get(0, DBGT_MCAUSE, cause_before, "mcause");
  for (int k = 1; k <= 2; k++) begin
    dbgt().step(0, irq_pc + 32'(4 * k), "step with stepie 0 and MSIP pending", ok);
    if (!ok) return;
  end
  dbgt().get(0, DBGT_MIP, value, "mip");
  if (!value[3]) tb_error($sformatf("MSIP no longer pending after the steps, mip %h", value));
  dbgt().expect_reg(0, DBGT_MCAUSE, cause_before, "mcause after steps with stepie 0");
  dbgt().dcsr(0, DBGT_STEPIE, 0);
  dbgt().step(0, trap_pc, "step with stepie 1 and MSIP pending", ok);
  if (!ok) return;
  dbgt().expect_reg(0, DBGT_MEPC, irq_pc + 8, "mepc of the stepped interrupt");
  dbgt().expect_reg(0, DBGT_MCAUSE, DBGT_MCAUSE_MSI, "mcause of the stepped interrupt");

  // RUN TO THE END
  // Hart 0 runs its handler and waits at the barrier, which hart 1 then releases.
  dbgt().dcsr(0, 0, DBGT_STEP | DBGT_STEPIE);
  dbgt().resume(0);
  repeat (2000) @(posedge clk);
  dbg_select(0);
  dmi_read(DMI_DMSTATUS, value);
  if (!value[DMSTATUS_ALLRUNNING_BIT])
    tb_error($sformatf("hart 0 not running at the barrier, dmstatus %h", value));
  dbgt().host_expect(SYNC_BAR + 20'h8, generation, "barrier 0 status before hart 1 starts");
  dbgt().resume(1);
  finish = 1;
endtask

// ACTION-1 TRIGGERS
// Each trigger set is armed while the hart is halted, and the hart must halt before the
// labelled access with cause 2, the instruction not executed and memory unchanged.
task automatic dbgt_trig_halt(string label, string what, output bit ok);
  dbgt().resume(0);
  dbgt().expect_halt(0, DBGT_CAUSE_TRIGGER, dbgt_addr(label), DBGT_PRV_M, what, ok);
endtask

task automatic dbgt_case_trig(output bit finish);
  localparam logic [31:0] AREA = WINDOW_BASE + 32'h2_1000;
  localparam logic [31:0] LOAD_WORD = AREA + 32'h000;
  localparam logic [31:0] STORE_WORD = AREA + 32'h010;
  localparam logic [31:0] AMO_WORD = AREA + 32'h020;
  localparam logic [31:0] AMO_SWAP_WORD = AREA + 32'h030;
  localparam logic [31:0] NAPOT_AREA = AREA + 32'h100;
  localparam logic [31:0] RANGE_AREA = AREA + 32'h200;
  localparam logic [31:0] VEC_AREA = AREA + 32'h300;
  localparam logic [31:0] USER_WORDS = AREA + 32'h400;
  bit ok;
  finish = 0;

  // EXECUTE, equal, fires again on a resume while armed
  dbgt().trigger(0, 0, DBGT_DEBUG_TRIGGER | DBGT_MODE_M | DBGT_EXECUTE, dbgt_addr("trig_exec"));
  dbgt_trig_halt("trig_exec", "execute trigger", ok);
  if (!ok) return;
  dbgt().expect_reg(0, dbgt_gpr(DBGT_S0), 0, "s0 before the matched addi");
  dbgt().expect_hit(0, 0, 1, "execute trigger");
  dbgt_trig_halt("trig_exec", "execute trigger after a resume", ok);
  if (!ok) return;
  dbgt().clear_triggers(0);

  // LOAD, equal
  dbgt().trigger(0, 0, DBGT_DEBUG_TRIGGER | DBGT_MODE_M | DBGT_LOAD, LOAD_WORD);
  dbgt_trig_halt("trig_load", "load trigger", ok);
  if (!ok) return;
  dbgt().expect_reg(0, dbgt_gpr(DBGT_S1), 0, "s1 before the matched load");
  dbgt().clear_triggers(0);

  // STORE, equal
  dbgt().trigger(0, 0, DBGT_DEBUG_TRIGGER | DBGT_MODE_M | DBGT_STORE, STORE_WORD);
  dbgt_trig_halt("trig_store", "store trigger", ok);
  if (!ok) return;
  dbgt().host_expect(STORE_WORD[19:0], 32'h5000_0010, "word of the matched store");
  dbgt().clear_triggers(0);

  // AMO, on a load trigger and on a store NAPOT trigger
  dbgt().trigger(0, 0, DBGT_DEBUG_TRIGGER | DBGT_MODE_M | DBGT_LOAD, AMO_WORD);
  dbgt_trig_halt("trig_amo", "AMO on a load trigger", ok);
  if (!ok) return;
  dbgt().host_expect(AMO_WORD[19:0], 32'h5000_0020, "word of the matched amoadd");
  dbgt().expect_reg(0, dbgt_gpr(DBGT_S3), 0, "s3 before the matched amoadd");
  dbgt().clear_triggers(0);
  dbgt().trigger(0, 1, DBGT_DEBUG_TRIGGER | DBGT_NAPOT | DBGT_MODE_M | DBGT_STORE,
                 AMO_SWAP_WORD | 32'h7);
  dbgt_trig_halt("trig_amo_swap", "AMO on a store NAPOT trigger", ok);
  if (!ok) return;
  dbgt().host_expect(AMO_SWAP_WORD[19:0], 32'h5000_0030, "word of the matched amoswap");
  dbgt().expect_reg(0, dbgt_gpr(DBGT_S7), 32'h0EE, "s7 before the matched amoswap");
  dbgt().clear_triggers(0);

  // LOAD NAPOT over 64 bytes, with loads just outside on both sides
  dbgt().trigger(0, 3, DBGT_DEBUG_TRIGGER | DBGT_NAPOT | DBGT_MODE_M | DBGT_LOAD,
                 NAPOT_AREA | 32'h1F);
  dbgt_trig_halt("trig_napot_load", "load NAPOT trigger", ok);
  if (!ok) return;
  dbgt().clear_triggers(0);

  // STORE RANGE, triggers 2 and 3 chained, with stores just outside on both sides
  dbgt().trigger(0, 2, DBGT_DEBUG_TRIGGER | DBGT_CHAIN | DBGT_GE | DBGT_MODE_M | DBGT_STORE,
                 RANGE_AREA);
  dbgt().trigger(0, 3, DBGT_DEBUG_TRIGGER | DBGT_LT | DBGT_MODE_M | DBGT_STORE,
                 RANGE_AREA + 32'h40);
  dbgt_trig_halt("trig_range_store", "chained store range", ok);
  if (!ok) return;
  dbgt().host_expect(RANGE_AREA[19:0] + 20'h3C, 32'h5000_023C, "word of the matched sh");
  dbgt().host_expect(RANGE_AREA[19:0] - 20'h4, 0, "store below the range");
  dbgt().host_expect(RANGE_AREA[19:0] + 20'h40, 0, "store at the range limit");
  dbgt().expect_hit(0, 2, 1, "chained store range");
  dbgt().expect_hit(0, 3, 1, "chained store range");
  dbgt().clear_triggers(0);

  // VECTOR ACCESSES inside load and store ranges run on to an execute trigger
  dbgt().trigger(0, 0, DBGT_DEBUG_TRIGGER | DBGT_NAPOT | DBGT_MODE_M | DBGT_LOAD,
                 VEC_AREA | 32'h1F);
  dbgt().trigger(0, 1, DBGT_DEBUG_TRIGGER | DBGT_NAPOT | DBGT_MODE_M | DBGT_STORE,
                 VEC_AREA | 32'h1F);
  dbgt().trigger(0, 2, DBGT_DEBUG_TRIGGER | DBGT_MODE_M | DBGT_EXECUTE,
                 dbgt_addr("trig_after_vec"));
  dbgt_trig_halt("trig_after_vec", "vector accesses inside matched ranges", ok);
  if (!ok) return;
  dbgt().expect_hit(0, 0, 0, "vector load inside the load range");
  dbgt().expect_hit(0, 1, 0, "vector store inside the store range");
  dbgt().host_expect(VEC_AREA[19:0] + 20'h3C, 32'h5000_031C, "last word of the vector copy");
  dbgt().clear_triggers(0);

  // USER MODE: an M-only trigger does not match, a U-only trigger does
  dbgt().trigger(0, 0, DBGT_DEBUG_TRIGGER | DBGT_MODE_M | DBGT_LOAD, USER_WORDS + 32'h4);
  dbgt().trigger(0, 1, DBGT_DEBUG_TRIGGER | DBGT_MODE_U | DBGT_LOAD, USER_WORDS + 32'h8);
  dbgt().resume(0);
  dbgt().expect_halt(0, DBGT_CAUSE_TRIGGER, dbgt_addr("trig_user_load"), DBGT_PRV_U,
                     "U-mode load trigger", ok);
  if (!ok) return;
  dbgt().expect_reg(0, dbgt_gpr(DBGT_S8), 32'h5000_0404, "s8 after the U-mode load outside M-only");
  dbgt().expect_reg(0, DBGT_TINFO, DBGT_TINFO_VALUE, "tinfo");
  dbgt().clear_triggers(0);
  dbgt().resume(0);
  finish = 1;
endtask

// EBREAK
// ebreak and c.ebreak halt with cause 1 in M mode (ebreakm) and in U mode (ebreaku). The
// debugger steps dpc over each. With ebreakm cleared the next M-mode ebreak is an exception.
task automatic dbgt_case_ebreak(output bit finish);
  bit ok;
  finish = 0;
  dbgt().dcsr(0, DBGT_EBREAKM | DBGT_EBREAKU, 0);
  dbgt().resume(0);
  dbgt().expect_halt(0, DBGT_CAUSE_EBREAK, dbgt_addr("ebk_m"), DBGT_PRV_M, "M-mode ebreak", ok);
  if (!ok) return;
  dbgt().set(0, DBGT_DPC, dbgt_addr("ebk_m") + 4, "dpc");
  dbgt().resume(0);
  dbgt().expect_halt(0, DBGT_CAUSE_EBREAK, dbgt_addr("ebk_mc"), DBGT_PRV_M, "M-mode c.ebreak", ok);
  if (!ok) return;
  dbgt().set(0, DBGT_DPC, dbgt_addr("ebk_mc") + 2, "dpc");
  dbgt().resume(0);
  dbgt().expect_halt(0, DBGT_CAUSE_EBREAK, dbgt_addr("ebk_u"), DBGT_PRV_U, "U-mode ebreak", ok);
  if (!ok) return;
  dbgt().set(0, DBGT_DPC, dbgt_addr("ebk_u") + 4, "dpc");
  dbgt().resume(0);
  dbgt().expect_halt(0, DBGT_CAUSE_EBREAK, dbgt_addr("ebk_uc"), DBGT_PRV_U, "U-mode c.ebreak", ok);
  if (!ok) return;
  dbgt().set(0, DBGT_DPC, dbgt_addr("ebk_uc") + 2, "dpc");
  dbgt().dcsr(0, 0, DBGT_EBREAKM);
  dbgt().resume(0);
  finish = 1;
endtask

// SOFTWARE BREAKPOINTS IN EXTERNAL MEMORY
// The code is patched by system bus access while the hart is halted, so every restore
// must reach the hart through the tile cache invalidation before the resume.
task automatic dbgt_case_swbp(output bit finish);
  logic [31:0] site_word, site_half, original_word, original_half, value;
  logic [2:0] sberror;
  bit ok;
  finish = 0;
  site_word = dbgt_addr("swbp_word");
  site_half = dbgt_addr("swbp_half");

  sb_read(site_word, 2, original_word, sberror);
  if (sberror != 0 || original_word !== mem.read_word(site_word))
    tb_error($sformatf("system bus read of %h: %h, sberror %0d, memory holds %h", site_word,
                       original_word, sberror, mem.read_word(site_word)));
  sb_write(site_word, 2, RV_EBREAK, sberror);
  if (sberror != 0 || mem.read_word(site_word) !== RV_EBREAK)
    tb_error($sformatf("ebreak not written at %h: sberror %0d, memory holds %h", site_word, sberror,
                       mem.read_word(site_word)));
  dbgt().dcsr(0, DBGT_EBREAKM, 0);
  dbgt().resume(0);
  dbgt().expect_halt(0, DBGT_CAUSE_EBREAK, site_word, DBGT_PRV_M, "patched ebreak", ok);
  if (!ok) return;
  dbgt().expect_reg(0, dbgt_gpr(DBGT_S0), 0, "s0 at the first breakpoint");

  // Restore the word, patch the halfword with c.ebreak
  sb_write(site_word, 2, original_word, sberror);
  if (sberror != 0 || mem.read_word(site_word) !== original_word)
    tb_error($sformatf("word at %h not restored: sberror %0d", site_word, sberror));
  sb_read(site_half, 1, original_half, sberror);
  if (sberror != 0 || original_half !== dbgt_mem_value(site_half, 1))
    tb_error($sformatf("system bus read of %h: %h, sberror %0d", site_half, original_half,
                       sberror));
  sb_write(site_half, 1, RV_CEBREAK, sberror);
  if (sberror != 0 || dbgt_mem_value(site_half, 1) !== RV_CEBREAK)
    tb_error($sformatf("c.ebreak not written at %h: sberror %0d", site_half, sberror));
  dbgt().resume(0);
  dbgt().expect_halt(0, DBGT_CAUSE_EBREAK, site_half, DBGT_PRV_M, "patched c.ebreak", ok);
  if (!ok) return;
  dbgt().expect_reg(0, dbgt_gpr(DBGT_S0), 3, "s0 after the restored word ran once");
  dbgt().expect_reg(0, dbgt_gpr(DBGT_S1), 0, "s1 at the c.ebreak");

  sb_write(site_half, 1, original_half, sberror);
  if (sberror != 0 || dbgt_mem_value(site_half, 1) !== original_half)
    tb_error($sformatf("halfword at %h not restored: sberror %0d", site_half, sberror));
  value = mem.read_word(site_word);
  if (value !== original_word) tb_error($sformatf("word at %h changed to %h", site_word, value));
  dbgt().resume(0);
  finish = 1;
endtask

// SYSTEM BUS ACCESS
// Every size at every byte offset of external memory, then sbautoincrement with
// sbreadondata streaming and with 16-bit writes. The memory model's bytes are the reference.
task automatic dbgt_case_sba();
  localparam logic [31:0] BASE = 32'h8004_0000;
  logic [7:0] shadow[logic [31:0]];
  logic [31:0] sbcs, value, expected;
  int reads, writes, index;
  dmi_read(DMI_SBCS, sbcs);
  if (sbcs !== DBGT_SBCS_RESET)
    tb_error($sformatf("sbcs %h after activation, expected %h", sbcs, DBGT_SBCS_RESET));

  // EVERY SIZE AT EVERY OFFSET
  for (int k = 0; k < 64; k++) begin
    logic [7:0] b;
    b = 8'(rng.next());
    mem.write_byte(BASE + 32'(k), b);
    shadow[BASE+32'(k)] = b;
  end
  index = 0;
  for (int size_log2 = 0; size_log2 <= 2; size_log2++) begin
    for (int offset = 0; offset < 4; offset++) begin
      logic [31:0] a;
      bit aligned;
      a = BASE + 32'(4 * index) + 32'(offset);
      aligned = (offset % (1 << size_log2)) == 0;
      index++;
      value = rng.next();
      reads = dbgt_sba_reads;
      writes = dbgt_sba_writes;
      dmi_write(DMI_SBCS, 32'(size_log2 << 17));
      dmi_write(DMI_SBADDRESS0, a);
      dmi_write(DMI_SBDATA0, value);
      dbgt().sb_expect_error(aligned ? 3'd0 : DBGT_SBERR_ALIGN,
                             $sformatf("%0d-byte write at %h", 1 << size_log2, a));
      if (aligned) for (int k = 0; k < (1 << size_log2); k++) shadow[a+32'(k)] = value[8*k+:8];
      dbgt_sb_expect_traffic(reads, writes + int'(aligned),
                             $sformatf("%0d-byte write at %h", 1 << size_log2, a));
      dmi_write(DMI_SBCS, DBGT_SBREADONADDR | 32'(size_log2 << 17));
      dmi_write(DMI_SBADDRESS0, a);
      dbgt().sb_expect_error(aligned ? 3'd0 : DBGT_SBERR_ALIGN,
                             $sformatf("%0d-byte read at %h", 1 << size_log2, a));
      dbgt_sb_expect_traffic(reads + int'(aligned), writes + int'(aligned),
                             $sformatf("%0d-byte read at %h", 1 << size_log2, a));
      if (!aligned) continue;
      expected = '0;
      for (int k = 0; k < (1 << size_log2); k++) expected[8*k+:8] = shadow[a+32'(k)];
      dmi_read(DMI_SBDATA0, value);
      if (value !== expected)
        tb_error($sformatf("%0d-byte read at %h: sbdata0 %h, expected %h", 1 << size_log2, a,
                           value, expected));
    end
  end
  for (int k = 0; k < 64; k++)
    if (mem.read_byte(BASE + 32'(k)) !== shadow[BASE+32'(k)])
      tb_error($sformatf("external byte %h: %h, expected %h", BASE + 32'(k),
                         mem.read_byte(BASE + 32'(k)), shadow[BASE+32'(k)]));

  // READ STREAM: sbreadonaddr starts the first read, every sbdata0 read the next
  for (int k = 0; k < 16; k++) mem.write_word(BASE + 32'h100 + 32'(4 * k), 32'hC0DE_0000 | 32'(k));
  reads = dbgt_sba_reads;
  dmi_write(DMI_SBCS, DBGT_SBREADONADDR | DBGT_SBREADONDATA | DBGT_SBAUTOINCREMENT | 32'(2 << 17));
  dmi_write(DMI_SBADDRESS0, BASE + 32'h100);
  for (int k = 0; k < 8; k++) begin
    dbgt().sb_wait(sbcs);
    dmi_read(DMI_SBDATA0, value);
    if (value !== (32'hC0DE_0000 | 32'(k)))
      tb_error($sformatf("streamed word %0d: %h", k, value));
  end
  dbgt().sb_expect_error(0, "read stream");
  dmi_read(DMI_SBADDRESS0, value);
  if (value !== BASE + 32'h100 + 32'(4 * 9))
    tb_error($sformatf("sbaddress0 %h after nine streamed reads", value));
  dbgt_sb_expect_traffic(reads + 9, dbgt_sba_writes, "read stream");

  // WRITE STREAM of halfwords
  writes = dbgt_sba_writes;
  dmi_write(DMI_SBCS, DBGT_SBAUTOINCREMENT | 32'(1 << 17));
  dmi_write(DMI_SBADDRESS0, BASE + 32'h200);
  for (int k = 0; k < 6; k++) begin
    dmi_write(DMI_SBDATA0, 32'hFFFF_0000 | 32'(16'hA100 + k));
    dbgt().sb_wait(sbcs);
  end
  dbgt().sb_expect_error(0, "halfword write stream");
  dmi_read(DMI_SBADDRESS0, value);
  if (value !== BASE + 32'h200 + 32'd12)
    tb_error($sformatf("sbaddress0 %h after six halfword writes", value));
  for (int k = 0; k < 6; k++)
    if (dbgt_mem_value(BASE + 32'h200 + 32'(2 * k), 1) !== 32'(16'hA100 + k))
      tb_error($sformatf("halfword %0d of the write stream: %h", k,
                         dbgt_mem_value(BASE + 32'h200 + 32'(2 * k), 1)));
  dbgt_sb_expect_traffic(dbgt_sba_reads, writes + 6, "halfword write stream");
  if (dbgt_sba_bad != 0) tb_error($sformatf("%0d malformed system bus transfers", dbgt_sba_bad));
  tb_info($sformatf("system bus: %0d reads, %0d writes", dbgt_sba_reads, dbgt_sba_writes));
endtask

// SYSTEM BUS ERRORS
task automatic dbgt_case_sba_err();
  localparam logic [31:0] BASE = 32'h8005_0000;
  localparam logic [31:0] SLVERR_BASE = BASE + 32'h100;
  localparam logic [31:0] DECERR_BASE = BASE + 32'h200;
  logic [31:0] sbcs, value, saved;
  logic [2:0] sberror;
  int reads, writes;
  for (int k = 0; k < 32; k++) mem.write_word(BASE + 32'(4 * k), 32'h5BA0_0000 | 32'(k));
  for (int k = 0; k < 8; k++) begin
    mem.write_word(SLVERR_BASE + 32'(4 * k), 32'h51E0_0000 | 32'(k));
    mem.write_word(DECERR_BASE + 32'(4 * k), 32'hDEC0_0000 | 32'(k));
  end

  // BUSY ERROR: a second sbaddress0 write while the first read is out
  reads = dbgt_sba_reads;
  writes = dbgt_sba_writes;
  dmi_write(DMI_SBCS, DBGT_SBREADONADDR | 32'(2 << 17));
  dmi_write(DMI_SBADDRESS0, BASE);
  dmi_write(DMI_SBADDRESS0, BASE + 32'h10);
  dbgt().sb_wait(sbcs);
  if (!sbcs[SBCS_SBBUSYERROR_BIT])
    tb_error($sformatf("no sbbusyerror after a write of sbaddress0 while busy, sbcs %h", sbcs));
  dmi_read(DMI_SBADDRESS0, value);
  if (value !== BASE) tb_error($sformatf("sbaddress0 %h after the ignored write", value));
  dmi_read(DMI_SBDATA0, value);
  if (value !== 32'h5BA0_0000) tb_error($sformatf("sbdata0 %h after the first read", value));

  // No access starts while sbbusyerror is set
  dmi_write(DMI_SBCS, 32'(2 << 17));
  dmi_write(DMI_SBDATA0, 32'h1111_1111);
  dbgt_sb_expect_traffic(reads + 1, writes, "write while sbbusyerror is set");
  if (mem.read_word(BASE) !== 32'h5BA0_0000) tb_error("write performed while sbbusyerror was set");
  dmi_write(DMI_SBCS, DBGT_SBBUSYERROR | 32'(2 << 17));
  dmi_read(DMI_SBCS, sbcs);
  if (sbcs[SBCS_SBBUSYERROR_BIT]) tb_error("sbbusyerror not cleared by writing 1");

  // BUSY ERROR: an sbdata0 read while a read is out returns the current value
  dmi_read(DMI_SBDATA0, saved);
  dmi_write(DMI_SBCS, DBGT_SBREADONADDR | DBGT_SBREADONDATA | 32'(2 << 17));
  dmi_write(DMI_SBADDRESS0, BASE + 32'h4);
  dmi_read(DMI_SBDATA0, value);
  if (value !== saved)
    tb_error($sformatf("sbdata0 read while busy returned %h, held %h", value, saved));
  dbgt().sb_wait(sbcs);
  if (!sbcs[SBCS_SBBUSYERROR_BIT]) tb_error("no sbbusyerror after an sbdata0 read while busy");
  dmi_read(DMI_SBDATA0, value);
  if (value !== 32'h5BA0_0001) tb_error($sformatf("sbdata0 %h after the read of word 1", value));
  dbgt_sb_expect_traffic(reads + 2, writes, "sbdata0 read while busy");
  dmi_write(DMI_SBCS, DBGT_SBBUSYERROR | 32'(2 << 17));

  // MISALIGNED AND UNSUPPORTED SIZES start nothing
  dmi_write(DMI_SBCS, DBGT_SBREADONADDR | 32'(2 << 17));
  dmi_write(DMI_SBADDRESS0, BASE + 32'h2);
  dbgt().sb_expect_error(DBGT_SBERR_ALIGN, "32-bit read at offset 2");
  dmi_write(DMI_SBCS, 32'(1 << 17));
  dmi_write(DMI_SBADDRESS0, BASE + 32'h3);
  dmi_write(DMI_SBDATA0, 32'h2222);
  dbgt().sb_expect_error(DBGT_SBERR_ALIGN, "16-bit write at offset 3");
  dmi_write(DMI_SBCS, 32'(3 << 17));
  dmi_write(DMI_SBADDRESS0, BASE + 32'h8);
  dmi_write(DMI_SBDATA0, 32'h3333);
  dbgt().sb_expect_error(DBGT_SBERR_SIZE, "write with sbaccess 3");
  dmi_write(DMI_SBCS, DBGT_SBREADONADDR | 32'(4 << 17));
  dmi_write(DMI_SBADDRESS0, BASE + 32'h8);
  dbgt().sb_expect_error(DBGT_SBERR_SIZE, "read with sbaccess 4");
  dbgt_sb_expect_traffic(reads + 2, writes, "misaligned and unsupported accesses");

  // No access starts while sberror is set
  dmi_write(DMI_SBCS, 32'(3 << 17));
  dmi_write(DMI_SBDATA0, 32'h4444);
  dmi_write(DMI_SBCS, 32'(2 << 17));
  dmi_write(DMI_SBDATA0, 32'h5555);
  dbgt().sb_expect_error(DBGT_SBERR_SIZE, "write while sberror is set");
  dbgt_sb_expect_traffic(reads + 2, writes, "write while sberror is set");
  if (mem.read_word(BASE + 32'h8) !== 32'h5BA0_0002)
    tb_error("write performed while sberror was set");

  // SLVERR AND DECERR from the memory model, without autoincrement past the failing access
  mem.slverr_lo = SLVERR_BASE;
  mem.slverr_hi = SLVERR_BASE + 32'h20;
  mem.decerr_lo = DECERR_BASE;
  mem.decerr_hi = DECERR_BASE + 32'h20;
  dmi_write(DMI_SBCS, DBGT_SBREADONADDR | DBGT_SBAUTOINCREMENT | 32'(2 << 17));
  dmi_write(DMI_SBADDRESS0, SLVERR_BASE + 32'h4);
  dbgt().sb_expect_error(DBGT_SBERR_SLVERR, "read answered SLVERR");
  dmi_read(DMI_SBADDRESS0, value);
  if (value !== SLVERR_BASE + 32'h4)
    tb_error($sformatf("sbaddress0 %h after a failed read", value));
  dmi_write(DMI_SBCS, DBGT_SBAUTOINCREMENT | 32'(0 << 17));
  dmi_write(DMI_SBADDRESS0, SLVERR_BASE + 32'h9);
  dmi_write(DMI_SBDATA0, 32'h77);
  dbgt().sb_expect_error(DBGT_SBERR_SLVERR, "byte write answered SLVERR");
  dmi_read(DMI_SBADDRESS0, value);
  if (value !== SLVERR_BASE + 32'h9)
    tb_error($sformatf("sbaddress0 %h after a failed write", value));
  dmi_write(DMI_SBCS, DBGT_SBREADONADDR | 32'(1 << 17));
  dmi_write(DMI_SBADDRESS0, DECERR_BASE + 32'h6);
  dbgt().sb_expect_error(DBGT_SBERR_DECERR, "read answered DECERR");
  dmi_write(DMI_SBCS, 32'(2 << 17));
  dmi_write(DMI_SBADDRESS0, DECERR_BASE + 32'h10);
  dmi_write(DMI_SBDATA0, 32'h8888_8888);
  dbgt().sb_expect_error(DBGT_SBERR_DECERR, "write answered DECERR");
  dbgt_sb_expect_traffic(reads + 4, writes + 2, "accesses answered with errors");
  mem.slverr_lo = 0;
  mem.slverr_hi = 0;
  mem.decerr_lo = 0;
  mem.decerr_hi = 0;
  if (mem.read_word(SLVERR_BASE + 32'h8) !== 32'h51E0_0002
      || mem.read_word(DECERR_BASE + 32'h10) !== 32'hDEC0_0004)
    tb_error("memory changed by a write answered with an error");

  // The module works again once the errors are cleared
  sb_read(BASE + 32'h7C, 2, value, sberror);
  if (sberror != 0 || value !== 32'h5BA0_001F)
    tb_error($sformatf("read after the errors: %h, sberror %0d", value, sberror));
  if (dbgt_sba_bad != 0) tb_error($sformatf("%0d malformed system bus transfers", dbgt_sba_bad));
endtask

// PROGRAM BUFFER
// Hart 5 runs program buffers while halted before its first fetch: loads from its own tile
// and from tile 3, a store, branches, a backward loop, vector instructions, the data
// registers through ddata0 and ddata1, and a transfer followed by the program buffer.
task automatic dbgt_case_progbuf();
  localparam int HART = 5;
  localparam logic [31:0] BASE = WINDOW_BASE + 32'h2_4000;
  logic [31:0] words[8];
  logic [31:0] value;
  logic [2:0] cmderr;
  host.write32(BASE[19:0] + 20'h20, 32'h1111_2222);  // tile 1, as hart 5
  host.write32(BASE[19:0] + 20'h60, 32'h3333_4444);  // tile 3
  host.write32(BASE[19:0] + 20'h40, 32'h5555_6666);
  host.write32(BASE[19:0] + 20'h100, 32'h0);
  for (int k = 0; k < 4; k++) host.write32(BASE[19:0] + 20'(4 * k), 32'h0100 * (k + 1));
  dbgt().set(HART, dbgt_gpr(DBGT_A0), BASE, "a0");
  for (int r = DBGT_A1; r <= DBGT_A7; r++) dbgt().set(HART, dbgt_gpr(r), 0, "a1 to a7");

  // LOADS, STORE AND BRANCHES
  dbgt_words(words, rv_lw(DBGT_A1, DBGT_A0, 'h20), rv_lw(DBGT_A2, DBGT_A0, 'h60),
             rv_add(DBGT_A3, DBGT_A1, DBGT_A2), rv_sw(DBGT_A3, DBGT_A0, 'h100),
             rv_beq(DBGT_A1, DBGT_A1, 8), rv_addi(DBGT_A4, 0, 1), rv_addi(DBGT_A5, 0, 2),
             rv_bne(DBGT_A1, DBGT_A1, 8));
  dbgt().run_progbuf(HART, words, 0, "with loads, a store and branches");
  dbgt().expect_reg(HART, dbgt_gpr(DBGT_A1), 32'h1111_2222, "a1 loaded from the own tile");
  dbgt().expect_reg(HART, dbgt_gpr(DBGT_A2), 32'h3333_4444, "a2 loaded from tile 3");
  dbgt().expect_reg(HART, dbgt_gpr(DBGT_A4), 0, "a4 behind the taken branch");
  dbgt().expect_reg(HART, dbgt_gpr(DBGT_A5), 2, "a5 after the taken branch");
  dbgt().host_expect(BASE[19:0] + 20'h100, 32'h4444_6666, "word stored by the program buffer");

  // BACKWARD LOOP
  dbgt().set(HART, dbgt_gpr(DBGT_A6), 5, "a6");
  dbgt_words(words, rv_addi(DBGT_A6, DBGT_A6, -1), rv_add(DBGT_A7, DBGT_A7, DBGT_A6),
             rv_bne(DBGT_A6, 0, -8));
  dbgt().run_progbuf(HART, words, 0, "with a loop");
  dbgt().expect_reg(HART, dbgt_gpr(DBGT_A6), 0, "a6 after the loop");
  dbgt().expect_reg(HART, dbgt_gpr(DBGT_A7), 10, "a7 after the loop");

  // VECTOR
  if (ENABLE_VECTOR) begin
    dbgt().get(HART, DBGT_MSTATUS, value, "mstatus");
    dbgt().set(HART, DBGT_MSTATUS, value | 32'h0000_0200, "mstatus");
    dbgt_words(words, rv_vsetivli(0, 4, RV_E32_M1), rv_vle32(1, DBGT_A0),
               rv_vadd_vv(2, 1, 1), rv_addi(DBGT_A1, DBGT_A0, 'h200),
               rv_vse32(2, DBGT_A1));
    dbgt().run_progbuf(HART, words, 0, "with vector instructions");
    for (int k = 0; k < 4; k++)
      dbgt().host_expect(BASE[19:0] + 20'h200 + 20'(4 * k), 32'h0200 * (k + 1),
                         "word of the vector store");
    dbgt().expect_reg(HART, DBGT_VL, 4, "vl set by the program buffer");
  end

  // DATA REGISTERS through ddata1 and ddata0
  dbg_select(HART);
  dmi_write(DMI_DATA1, 32'h1234_5678);
  dbgt_words(words, rv_csrr(DBGT_A1, 12'h7C1), rv_addi(DBGT_A1, DBGT_A1, 1),
             rv_csrw(12'h7C0, DBGT_A1));
  dbgt().run_progbuf(HART, words, 0, "moving ddata1 to ddata0");
  dmi_read(DMI_DATA0, value);
  if (value !== 32'h1234_5679) tb_error($sformatf("data0 %h after the program buffer", value));
  dmi_read(DMI_DATA1, value);
  if (value !== 32'h1234_5678) tb_error($sformatf("data1 %h after the program buffer", value));

  // TRANSFER THEN PROGRAM BUFFER
  dbgt_words(words, rv_lw(DBGT_A1, DBGT_A0, 0));
  for (int i = 0; i < 8; i++) dmi_write(DMI_PROGBUF0 + 7'(i), words[i]);
  dmi_write(DMI_DATA0, BASE + 32'h40);
  dbg_command(DBGT_CMD_WRITE_POSTEXEC | 32'(dbgt_gpr(DBGT_A0)), cmderr);
  if (cmderr != 0) tb_error($sformatf("write of a0 with postexec gave cmderr %0d", cmderr));
  dbgt().expect_reg(HART, dbgt_gpr(DBGT_A1), 32'h5555_6666, "a1 loaded through the written a0");
endtask

// FAULTING VECTOR LOAD IN THE PROGRAM BUFFER
// The hart halts at pbvec_halt on an execute trigger. A program-buffer load with the
// program's vl of 5 faults at element 2 (the register block follows the scratchpad), which
// must give cmderr 3, write elements 0 and 1 of v8 and leave the rest of its group, vl,
// vtype, vstart, the trap CSRs, dpc and dcsr as they were. The whole group is saved with vl
// at VLMAX and the program's vl and vtype are set again after each save. The debugger then
// restores v8 and the program is compared with Spike.
task automatic dbgt_case_pbvec(output bit finish);
  localparam logic [31:0] FAULT_BASE = WINDOW_BASE + 32'h7_FFF8;
  localparam logic [31:0] SAVE_BEFORE = WINDOW_BASE + 32'h3_0000;
  localparam logic [31:0] SAVE_AFTER = WINDOW_BASE + 32'h3_0040;
  localparam int NUM_CSRS = 9;
  localparam int FAULT_ELEMENT = 2;
  localparam int GROUP_ELEMENTS = 8;  // v8 and v9 at e32, m2 with vlenb 16
  localparam logic [9:0] RV_E32_M2 = 10'h0D1;  // e32, m2, ta, ma
  logic [15:0] csrs[NUM_CSRS];
  logic [31:0] csr_at_halt[NUM_CSRS];
  logic [31:0] words[8];
  logic [31:0] loaded[FAULT_ELEMENT];
  logic [31:0] a0_value, value, saved;
  logic [9:0] vtypei;
  bit ok;
  csrs = '{DBGT_VL, DBGT_VTYPE, DBGT_VSTART, DBGT_MSTATUS, DBGT_MEPC, DBGT_MCAUSE, DBGT_MTVAL,
           DBGT_DCSR, DBGT_DPC};
  finish = 0;
  loaded = '{32'hF00D_0000, 32'hF00D_0001};
  foreach (loaded[k]) host.write32(FAULT_BASE[19:0] + 20'(4 * k), loaded[k]);
  dbgt().trigger(0, 0, DBGT_DEBUG_TRIGGER | DBGT_MODE_M | DBGT_EXECUTE, dbgt_addr("pbvec_halt"));
  dbgt_trig_halt("pbvec_halt", "execute trigger before the vector work", ok);
  if (!ok) return;
  dbgt().clear_triggers(0);

  foreach (csrs[i]) dbgt().get(0, csrs[i], csr_at_halt[i], $sformatf("CSR %h", csrs[i]));
  if (csr_at_halt[0] !== 5)
    tb_error($sformatf("vl %0d at pbvec_halt, the program set 5", csr_at_halt[0]));
  if (csr_at_halt[1] !== 32'(RV_E32_M2))
    tb_error($sformatf("vtype %h at pbvec_halt, the program set %h", csr_at_halt[1], RV_E32_M2));
  vtypei = 10'(csr_at_halt[1]);
  dbgt().get(0, dbgt_gpr(DBGT_A0), a0_value, "a0");

  // Group saved, load faulting at element 2, group saved again
  dbgt_words(words, rv_vsetivli(0, GROUP_ELEMENTS, RV_E32_M2), rv_vse32(8, DBGT_A0),
             rv_vsetivli(0, int'(csr_at_halt[0]), vtypei));
  dbgt().set(0, dbgt_gpr(DBGT_A0), SAVE_BEFORE, "a0");
  dbgt().run_progbuf(0, words, 0, "saving v8");
  dbgt().set(0, dbgt_gpr(DBGT_A0), FAULT_BASE, "a0");
  dbgt_words(words, rv_vle32(8, DBGT_A0));
  dbgt().run_progbuf(0, words, 3, "with a vector load faulting at element 2");
  dbgt_words(words, rv_vsetivli(0, GROUP_ELEMENTS, RV_E32_M2), rv_vse32(8, DBGT_A0),
             rv_vsetivli(0, int'(csr_at_halt[0]), vtypei));
  dbgt().set(0, dbgt_gpr(DBGT_A0), SAVE_AFTER, "a0");
  dbgt().run_progbuf(0, words, 0, "saving v8 again");

  foreach (csrs[i])
    dbgt().expect_reg(0, csrs[i], csr_at_halt[i], $sformatf("CSR %h after the fault", csrs[i]));
  for (int k = 0; k < GROUP_ELEMENTS; k++) begin
    host.read32(SAVE_BEFORE[19:0] + 20'(4 * k), saved);
    host.read32(SAVE_AFTER[19:0] + 20'(4 * k), value);
    if (k < FAULT_ELEMENT && value !== loaded[k])
      tb_error($sformatf("v8 element %0d before the fault: %h, expected the loaded %h", k, value,
                         loaded[k]));
    if (k >= FAULT_ELEMENT && value !== saved)
      tb_error($sformatf("v8 element %0d changed by the faulting load: %h, was %h", k, value,
                         saved));
  end

  // The debugger restores the whole group
  dbgt_words(words, rv_vsetivli(0, GROUP_ELEMENTS, RV_E32_M2), rv_vle32(8, DBGT_A0),
             rv_vsetivli(0, int'(csr_at_halt[0]), vtypei));
  dbgt().set(0, dbgt_gpr(DBGT_A0), SAVE_BEFORE, "a0");
  dbgt().run_progbuf(0, words, 0, "restoring v8");
  foreach (csrs[i])
    dbgt().expect_reg(0, csrs[i], csr_at_halt[i], $sformatf("CSR %h after the restore", csrs[i]));
  dbgt().set(0, dbgt_gpr(DBGT_A0), a0_value, "a0");
  dbgt().resume(0);
  finish = 1;
endtask

// ERROR RESPONSES IN THE PROGRAM BUFFER
// Loads and stores of a reserved register offset, of the debug module's own range and of
// a word with a double-bit error end the program buffer with cmderr 3, and none of them
// may set mip bit 16, ERR_STATUS, BUSERR_ADDR or irq_host_err, or count in ECC_CE_COUNT or
// ECC_UE_COUNT. A load of a word with a single-bit error returns the corrected value with
// cmderr 0 and is not reported either. The program, waiting with the bus-error interrupt
// enabled, must then finish without taking it.
task automatic dbgt_pberr_case(logic [31:0] addr, logic [31:0] instr, logic [2:0] cmderr,
                               logic [31:0] status, logic [31:0] buserr_addr,
                               logic [31:0] ce_count, logic [31:0] ue_count, string what);
  logic [31:0] words[8];
  logic [31:0] value;
  dbgt().set(0, dbgt_gpr(DBGT_A0), addr, "a0");
  dbgt_words(words, instr);
  dbgt().run_progbuf(0, words, cmderr, what);
  dbgt().get(0, DBGT_MIP, value, "mip");
  if (value[16]) tb_error($sformatf("%s: mip bit 16 set (mip %h)", what, value));
  dbgt().host_expect(CTRL_ECC_CE_COUNT, ce_count, {what, ": ECC_CE_COUNT"});
  dbgt().host_expect(CTRL_ECC_UE_COUNT, ue_count, {what, ": ECC_UE_COUNT"});
  host.read32(CTRL_ERR_STATUS, value);
  if (value[2] != status[2])
    tb_error($sformatf("%s: ERR_STATUS bit 2 (hart error response) %h, was %h", what, value,
                       status));
  if (value[1] != status[1])
    tb_error($sformatf("%s: ERR_STATUS bit 1 (uncorrectable read) %h, was %h", what, value,
                       status));
  if (value[0] != status[0])
    tb_error($sformatf("%s: ERR_STATUS bit 0 (corrected read) %h, was %h", what, value, status));
  dbgt().host_expect(CTRL_BUSERR_ADDR, buserr_addr, {what, ": BUSERR_ADDR"});
  if (irq_host_err !== 1'b0) tb_error($sformatf("%s: irq_host_err high", what));

  // Bits set here are cleared, so the next case is judged on its own
  if (value != status) host.write32(CTRL_ERR_STATUS, value & ~status);
endtask

task automatic dbgt_case_pberr(output bit finish);
  localparam logic [31:0] BAD_WORD = WINDOW_BASE + 32'h2_4A04;
  localparam logic [31:0] FLIPPED_WORD = WINDOW_BASE + 32'h2_4A88;
  localparam logic [31:0] FLIPPED_VALUE = 32'h600D_F11E;
  logic [31:0] status, buserr_addr, value, a0_value, s0_value, mip_value, ce_count, ue_count;
  longint unsigned start;
  bit applied, ok;
  finish = 0;

  // The program stores to the ready word once its interrupt is enabled
  start = cycle;
  do begin
    repeat (100) @(posedge clk);
    host.read32(DBGT_READY[19:0], value);
  end while (value == 0 && cycle - start < 20000);
  if (value == 0) begin
    tb_error("the program never reported its interrupt enabled");
    return;
  end
  dbg_halt(16'h0001);
  dbgt().wait_halted(0, 1, ok);
  if (!ok) begin
    tb_error("hart 0 not halted by haltreq");
    return;
  end
  host.write32(CTRL_ERR_IRQ_EN, 32'h7);
  host.read32(CTRL_ERR_STATUS, status);
  host.read32(CTRL_BUSERR_ADDR, buserr_addr);
  host.read32(CTRL_ECC_CE_COUNT, ce_count);
  host.read32(CTRL_ECC_UE_COUNT, ue_count);
  dbgt().get(0, DBGT_MIP, mip_value, "mip");
  if (mip_value[16] || status != 0 || irq_host_err !== 1'b0)
    tb_error($sformatf("error state before the program buffers: mip %h, ERR_STATUS %h", mip_value,
                       status));
  dbgt().get(0, dbgt_gpr(DBGT_A0), a0_value, "a0");
  dbgt().get(0, dbgt_gpr(DBGT_S0), s0_value, "s0");

  dbgt_pberr_case(WINDOW_BASE + 32'h8_4000, rv_lw(DBGT_S0, DBGT_A0, 0), 3, status, buserr_addr,
                  ce_count, ue_count, "load of a reserved register offset");
  dbgt_pberr_case(WINDOW_BASE + 32'h8_4000, rv_sw(DBGT_S0, DBGT_A0, 0), 3, status, buserr_addr,
                  ce_count, ue_count, "store to a reserved register offset");
  dbgt_pberr_case(WINDOW_BASE + 32'h8_3000, rv_lw(DBGT_S0, DBGT_A0, 0), 3, status, buserr_addr,
                  ce_count, ue_count, "load of the debug module from the hart");
  if (ENABLE_SECDED) begin
    probe_addr.push_back(BAD_WORD);
    probe_bank.push_back(int'(BAD_WORD[6:2]));
    probe_row.push_back(int'(BAD_WORD[18:7]));
    inject_word(BAD_WORD, 32'hBAD0_0BAD, 32'h0000_0003, 7'd0, applied);
    if (!applied) return;
    dbgt_pberr_case(BAD_WORD, rv_lw(DBGT_S0, DBGT_A0, 0), 3, status, buserr_addr, ce_count,
                    ue_count, "load of a word with a double-bit error");
    dbgt_pberr_case(BAD_WORD, rv_sb(DBGT_S0, DBGT_A0, 1), 3, status, buserr_addr, ce_count,
                    ue_count, "byte store into a word with a double-bit error");
    host.read32(BAD_WORD[19:0], value, RESP_SLVERR);
    host.write32(BAD_WORD[19:0], 0);
    host.write32(CTRL_ERR_STATUS, 32'h7);
    host.read32(CTRL_ECC_CE_COUNT, ce_count);
    host.read32(CTRL_ECC_UE_COUNT, ue_count);

    // Single-bit error, corrected and not reported
    probe_addr.push_back(FLIPPED_WORD);
    probe_bank.push_back(int'(FLIPPED_WORD[6:2]));
    probe_row.push_back(int'(FLIPPED_WORD[18:7]));
    inject_word(FLIPPED_WORD, FLIPPED_VALUE, 32'h0001_0000, 7'd0, applied);
    if (!applied) return;
    dbgt_pberr_case(FLIPPED_WORD, rv_lw(DBGT_S0, DBGT_A0, 0), 0, status, buserr_addr, ce_count,
                    ue_count, "load of a word with a single-bit error");
    dbgt().expect_reg(0, dbgt_gpr(DBGT_S0), FLIPPED_VALUE, "s0 loaded from the corrected word");
    host.write32(FLIPPED_WORD[19:0], 0);
  end
  host.write32(CTRL_ERR_IRQ_EN, 0);
  host.write32(CTRL_ERR_STATUS, 32'h7);

  dbgt().set(0, dbgt_gpr(DBGT_A0), a0_value, "a0");
  dbgt().set(0, dbgt_gpr(DBGT_S0), s0_value, "s0");
  dbgt().resume(0);
  host.write32(MBOX_ARG, 32'h1);
  finish = 1;
endtask

// ABSTRACTAUTO
// Hart 9 halted before its first fetch. Writes of data1 stream words to memory through a
// program buffer that stores ddata1, a read of data1 runs it too, writes of progbuf0 run
// the new word, and nothing runs while cmderr is set or while a command is busy.
task automatic dbgt_case_autoexec();
  localparam int HART = 9;
  localparam logic [31:0] AREA = WINDOW_BASE + 32'h2_5000;
  logic [31:0] words[8];
  logic [31:0] abstractcs, value, expected;
  for (int k = 0; k < 12; k++) host.write32(AREA[19:0] + 20'(4 * k), 32'h0);
  dbgt().set(HART, dbgt_gpr(DBGT_S0), AREA, "s0");

  // DATA1 STREAM
  dbgt_words(words, rv_csrr(DBGT_T1, 12'h7C1), rv_sw(DBGT_T1, DBGT_S0, 0),
             rv_addi(DBGT_S0, DBGT_S0, 4));
  dbg_select(HART);
  dmi_write(DMI_DATA1, 32'hA000_0000);
  dbgt().run_progbuf(HART, words, 0, "storing ddata1");
  dmi_write(DMI_ABSTRACTAUTO, 32'h0000_0002);
  for (int k = 1; k <= 6; k++) begin
    dmi_write(DMI_DATA1, 32'hA000_0000 | 32'(k));
    dbgt().wait_idle(abstractcs);
    if (abstractcs[ABSTRACTCS_CMDERR+:3] != 0)
      tb_error($sformatf("data1 write %0d: cmderr %0d", k, abstractcs[ABSTRACTCS_CMDERR+:3]));
  end
  dmi_read(DMI_DATA1, value);
  dbgt().wait_idle(abstractcs);
  dmi_write(DMI_ABSTRACTAUTO, 32'h0);
  for (int k = 0; k < 8; k++) begin
    expected = 32'hA000_0000 | 32'((k == 7) ? 6 : k);
    dbgt().host_expect(AREA[19:0] + 20'(4 * k), expected, "word of the data1 stream");
  end
  dbgt().host_expect(AREA[19:0] + 20'h20, 0, "word after the data1 stream");
  dbgt().expect_reg(HART, dbgt_gpr(DBGT_S0), AREA + 32'h20, "s0 after the data1 stream");

  // PROGBUF0 WRITES AND READS
  dbgt().set(HART, dbgt_gpr(DBGT_A4), 0, "a4");
  dbgt_words(words, rv_addi(DBGT_A4, DBGT_A4, 3));
  dbgt().run_progbuf(HART, words, 0, "adding 3");
  dbg_select(HART);
  dmi_write(DMI_ABSTRACTAUTO, 32'h0001_0000);
  dmi_write(DMI_PROGBUF0 + 7'd1, RV_EBREAK);
  dbgt().wait_idle(abstractcs);
  dmi_write(DMI_PROGBUF0, rv_addi(DBGT_A4, DBGT_A4, 5));
  dbgt().wait_idle(abstractcs);
  dmi_read(DMI_PROGBUF0, value);
  dbgt().wait_idle(abstractcs);
  dmi_write(DMI_ABSTRACTAUTO, 32'h0);
  if (abstractcs[ABSTRACTCS_CMDERR+:3] != 0)
    tb_error($sformatf("progbuf0 autoexec: cmderr %0d", abstractcs[ABSTRACTCS_CMDERR+:3]));
  dbgt().expect_reg(HART, dbgt_gpr(DBGT_A4), 13, "a4 after one command and two progbuf0 accesses");

  // NOTHING RUNS WHILE CMDERR IS SET
  dbgt().set(HART, dbgt_gpr(DBGT_S0), AREA + 32'h20, "s0");
  dbgt_words(words, rv_csrr(DBGT_T1, 12'h7C1), rv_sw(DBGT_T1, DBGT_S0, 0),
             rv_addi(DBGT_S0, DBGT_S0, 4));
  dbgt().run_progbuf(HART, words, 0, "storing ddata1");
  dbg_select(HART);
  dmi_write(DMI_COMMAND, DBGT_CMD_BAD_TYPE);
  dbgt().wait_idle(abstractcs);
  if (abstractcs[ABSTRACTCS_CMDERR+:3] != 2)
    tb_error($sformatf("cmdtype 1 gave cmderr %0d", abstractcs[ABSTRACTCS_CMDERR+:3]));
  dmi_write(DMI_ABSTRACTAUTO, 32'h0000_0002);
  dmi_write(DMI_DATA1, 32'hB000_0000);
  dbgt().wait_idle(abstractcs);
  dmi_write(DMI_ABSTRACTAUTO, 32'h0);
  dmi_write(DMI_ABSTRACTCS, DBGT_CMDERR_CLEAR);
  dbgt().host_expect(AREA[19:0] + 20'h24, 0, "word after a data1 write with cmderr set");
  dbgt().expect_reg(HART, dbgt_gpr(DBGT_S0), AREA + 32'h24,
                    "s0 after a data1 write with cmderr set");

  // BUSY: accesses during a command of seven dependent divides set cmderr 1
  dbgt().set(HART, dbgt_gpr(DBGT_T0), 32'h7FFF_FFFF, "t0");
  dbgt().set(HART, dbgt_gpr(DBGT_T1), 1, "t1");
  for (int i = 0; i < 7; i++) words[i] = rv_div(DBGT_T0, DBGT_T0, DBGT_T1);
  words[7] = RV_EBREAK;
  dbg_select(HART);
  for (int i = 0; i < 8; i++) dmi_write(DMI_PROGBUF0 + 7'(i), words[i]);
  dmi_write(DMI_DATA1, 32'hC000_0001);
  dmi_write(DMI_COMMAND, DBGT_CMD_POSTEXEC);
  dmi_read(DMI_ABSTRACTCS, abstractcs);
  if (!abstractcs[ABSTRACTCS_BUSY_BIT]) tb_error("busy low right after a command of seven divides");
  dmi_write(DMI_DATA1, 32'hC000_0002);
  dmi_read(DMI_PROGBUF0, value);
  if (value !== words[0]) tb_error($sformatf("progbuf0 read while busy returned %h", value));
  dmi_write(DMI_COMMAND, DBGT_CMD_POSTEXEC);
  dbgt().wait_idle(abstractcs);
  if (abstractcs[ABSTRACTCS_CMDERR+:3] != 1)
    tb_error($sformatf("accesses while busy left cmderr %0d", abstractcs[ABSTRACTCS_CMDERR+:3]));
  dmi_read(DMI_DATA1, value);
  if (value !== 32'hC000_0001) tb_error($sformatf("data1 %h after a write while busy", value));
  dmi_write(DMI_ABSTRACTCS, DBGT_CMDERR_CLEAR);
  dbgt().expect_reg(HART, dbgt_gpr(DBGT_T0), 32'h7FFF_FFFF, "t0 after the divides");
endtask
