// DEBUGGER MODEL
// The debugger reaches the debug module through the host port, where DMI register a sits at
// window offset DMI_BASE + 4a. Its work is done by a class, since the simulator copies a
// module task into every call site, and the tasks below only forward to it.
localparam logic [19:0] DMI_BASE = 20'h8_3000;

// DMI addresses
localparam logic [6:0] DMI_DATA0 = 7'h04;
localparam logic [6:0] DMI_DATA1 = 7'h05;
localparam logic [6:0] DMI_DMCONTROL = 7'h10;
localparam logic [6:0] DMI_DMSTATUS = 7'h11;
localparam logic [6:0] DMI_HARTINFO = 7'h12;
localparam logic [6:0] DMI_HAWINDOWSEL = 7'h14;
localparam logic [6:0] DMI_HAWINDOW = 7'h15;
localparam logic [6:0] DMI_ABSTRACTCS = 7'h16;
localparam logic [6:0] DMI_COMMAND = 7'h17;
localparam logic [6:0] DMI_ABSTRACTAUTO = 7'h18;
localparam logic [6:0] DMI_PROGBUF0 = 7'h20;
localparam logic [6:0] DMI_SBCS = 7'h38;
localparam logic [6:0] DMI_SBADDRESS0 = 7'h39;
localparam logic [6:0] DMI_SBDATA0 = 7'h3C;
localparam logic [6:0] DMI_HALTSUM0 = 7'h40;

// dmcontrol bits
localparam int DMCONTROL_HALTREQ_BIT = 31;
localparam int DMCONTROL_RESUMEREQ_BIT = 30;
localparam int DMCONTROL_HARTRESET_BIT = 29;
localparam int DMCONTROL_ACKHAVERESET_BIT = 28;
localparam int DMCONTROL_ACKUNAVAIL_BIT = 27;
localparam int DMCONTROL_HASEL_BIT = 26;
localparam int DMCONTROL_HARTSELLO = 16;
localparam int DMCONTROL_HARTSELHI = 6;
localparam int DMCONTROL_SETKEEPALIVE_BIT = 5;
localparam int DMCONTROL_CLRKEEPALIVE_BIT = 4;
localparam int DMCONTROL_SETRESETHALTREQ_BIT = 3;
localparam int DMCONTROL_CLRRESETHALTREQ_BIT = 2;
localparam int DMCONTROL_NDMRESET_BIT = 1;
localparam int DMCONTROL_DMACTIVE_BIT = 0;

// dmstatus bits
localparam int DMSTATUS_NDMRESETPENDING_BIT = 24;
localparam int DMSTATUS_STICKYUNAVAIL_BIT = 23;
localparam int DMSTATUS_IMPEBREAK_BIT = 22;
localparam int DMSTATUS_ALLHAVERESET_BIT = 19;
localparam int DMSTATUS_ANYHAVERESET_BIT = 18;
localparam int DMSTATUS_ALLRESUMEACK_BIT = 17;
localparam int DMSTATUS_ANYRESUMEACK_BIT = 16;
localparam int DMSTATUS_ALLNONEXISTENT_BIT = 15;
localparam int DMSTATUS_ANYNONEXISTENT_BIT = 14;
localparam int DMSTATUS_ALLUNAVAIL_BIT = 13;
localparam int DMSTATUS_ANYUNAVAIL_BIT = 12;
localparam int DMSTATUS_ALLRUNNING_BIT = 11;
localparam int DMSTATUS_ANYRUNNING_BIT = 10;
localparam int DMSTATUS_ALLHALTED_BIT = 9;
localparam int DMSTATUS_ANYHALTED_BIT = 8;
localparam int DMSTATUS_AUTHENTICATED_BIT = 7;
localparam int DMSTATUS_HASRESETHALTREQ_BIT = 5;
localparam logic [3:0] DMSTATUS_VERSION_1_0 = 4'd3;

// abstractcs fields
localparam int ABSTRACTCS_PROGBUFSIZE = 24;  // [28:24]
localparam int ABSTRACTCS_BUSY_BIT = 12;
localparam int ABSTRACTCS_RELAXEDPRIV_BIT = 11;
localparam int ABSTRACTCS_CMDERR = 8;  // [10:8]
localparam int ABSTRACTCS_DATACOUNT = 0;  // [3:0]

// command fields (Access Register)
localparam int COMMAND_CMDTYPE = 24;  // [31:24]
localparam int COMMAND_AARSIZE = 20;  // [22:20]
localparam int COMMAND_AARPOSTINCREMENT_BIT = 19;
localparam int COMMAND_POSTEXEC_BIT = 18;
localparam int COMMAND_TRANSFER_BIT = 17;
localparam int COMMAND_WRITE_BIT = 16;
localparam logic [2:0] AARSIZE_32 = 3'd2;
localparam logic [15:0] REGNO_GPR0 = 16'h1000;

// abstractauto fields
localparam int ABSTRACTAUTO_PROGBUF = 16;  // [31:16]
localparam int ABSTRACTAUTO_DATA = 0;  // [11:0]

// cmderr values
localparam logic [2:0] CMDERR_NONE = 3'd0;
localparam logic [2:0] CMDERR_BUSY = 3'd1;
localparam logic [2:0] CMDERR_NOT_SUPPORTED = 3'd2;
localparam logic [2:0] CMDERR_EXCEPTION = 3'd3;
localparam logic [2:0] CMDERR_HALT_RESUME = 3'd4;

// sbcs fields
localparam int SBCS_SBVERSION = 29;  // [31:29]
localparam int SBCS_SBBUSYERROR_BIT = 22;
localparam int SBCS_SBBUSY_BIT = 21;
localparam int SBCS_SBREADONADDR_BIT = 20;
localparam int SBCS_SBACCESS = 17;  // [19:17]
localparam int SBCS_SBAUTOINCREMENT_BIT = 16;
localparam int SBCS_SBREADONDATA_BIT = 15;
localparam int SBCS_SBERROR = 12;  // [14:12]
localparam int SBCS_SBASIZE = 5;  // [11:5]

// Polls of a status register give up after this many cycles
localparam int DBG_POLL_TIMEOUT = 20000;

class tb_debugger;
  axi_host_port port;
  bit trace;  // +dmi_trace logs every DMI access

  // Selection last written to dmcontrol, hartsel -1 when not known
  int hartsel;
  bit hasel;

  function new(axi_host_port host_port);
    port = host_port;
    trace = $test$plusargs("dmi_trace");
    hartsel = 0;
    hasel = 0;
  endfunction

  // A cluster reset resets the module, so the next command selects its hart again.
  function void forget_selection();
    hartsel = -1;
    hasel = 0;
  endfunction

  // REGISTER ACCESS
  task dmi_write(logic [6:0] addr, logic [31:0] value);
    port.write32(DMI_BASE + 20'(4 * addr), value, RESP_OKAY);
    if (trace) tb_info($sformatf("dmi write %02h %h", addr, value));
    if (addr == DMI_DMCONTROL) begin
      if (value[DMCONTROL_DMACTIVE_BIT]) begin
        hartsel = int'({value[DMCONTROL_HARTSELHI+:10], value[DMCONTROL_HARTSELLO+:10]});
        hasel = value[DMCONTROL_HASEL_BIT];
      end else begin
        hartsel = 0;
        hasel = 0;
      end
    end
  endtask

  task dmi_read(logic [6:0] addr, output logic [31:0] value);
    port.read32(DMI_BASE + 20'(4 * addr), value, RESP_OKAY);
    if (trace) tb_info($sformatf("dmi read %02h %h", addr, value));
  endtask

  // dmcontrol with dmactive 1 and a selection, all request bits 0
  function logic [31:0] control(int hart, bit window);
    logic [31:0] value;
    value = 32'(1) << DMCONTROL_DMACTIVE_BIT;
    value |= 32'(hart & 'h3FF) << DMCONTROL_HARTSELLO;
    value |= 32'((hart >> 10) & 'h3FF) << DMCONTROL_HARTSELHI;
    value |= 32'(window) << DMCONTROL_HASEL_BIT;
    return value;
  endfunction

  // Access Register with aarsize 2
  function logic [31:0] access_register(logic [15:0] regno, bit write, bit transfer = 1,
                                        bit postexec = 0, bit postincrement = 0);
    logic [31:0] value;
    value = 32'(AARSIZE_32) << COMMAND_AARSIZE;
    value |= 32'(postincrement) << COMMAND_AARPOSTINCREMENT_BIT;
    value |= 32'(postexec) << COMMAND_POSTEXEC_BIT;
    value |= 32'(transfer) << COMMAND_TRANSFER_BIT;
    value |= 32'(write) << COMMAND_WRITE_BIT;
    value |= 32'(regno);
    return value;
  endfunction

  // Polls dmstatus until the bit is set. A timeout is an error and returns 0.
  task wait_status(int bit_index, string what, int timeout, output bit seen,
                   output logic [31:0] status);
    longint unsigned start;
    start = cycle;
    seen  = 0;
    do begin
      dmi_read(DMI_DMSTATUS, status);
      if (status[bit_index] === 1'b1) begin
        seen = 1;
        return;
      end
    end while (cycle - start < longint'(timeout));
    tb_error($sformatf(
             "debug: %s not seen within %0d cycles (dmstatus %h, hartsel %0d, hasel %0d)",
             what,
             timeout,
             status,
             hartsel,
             hasel
             ));
  endtask

  // SELECTION
  task activate();
    logic [31:0] value;
    longint unsigned start;
    dmi_write(DMI_DMCONTROL, control(0, 0));
    start = cycle;
    do begin
      dmi_read(DMI_DMCONTROL, value);
      if (value[DMCONTROL_DMACTIVE_BIT] === 1'b1) return;
    end while (cycle - start < longint'(DBG_POLL_TIMEOUT));
    tb_error($sformatf("debug: dmactive still reads 0 after %0d cycles", DBG_POLL_TIMEOUT));
  endtask

  task select(int hart);
    dmi_write(DMI_DMCONTROL, control(hart, 0));
  endtask

  task select_mask(logic [15:0] mask, output int first);
    first = 0;
    while (first < 16 && !mask[first]) first++;
    dmi_write(DMI_HAWINDOWSEL, 32'h0);
    dmi_write(DMI_HAWINDOW, 32'(mask));
  endtask

  // HALT AND RESUME
  task halt(logic [15:0] mask, int timeout);
    int first;
    bit seen;
    logic [31:0] status;
    if (mask == 0) begin
      tb_error("debug: halt of an empty hart mask");
      return;
    end
    select_mask(mask, first);
    dmi_write(DMI_DMCONTROL, control(first, 1) | (32'(1) << DMCONTROL_HALTREQ_BIT));
    wait_status(DMSTATUS_ALLHALTED_BIT, $sformatf("allhalted for harts %h", mask), timeout, seen,
                status);
    // haltreq is held per hart until written 0
    dmi_write(DMI_DMCONTROL, control(first, 1));
  endtask

  task resume(logic [15:0] mask, int timeout);
    int first;
    bit seen;
    logic [31:0] status;
    if (mask == 0) begin
      tb_error("debug: resume of an empty hart mask");
      return;
    end
    select_mask(mask, first);
    dmi_write(DMI_DMCONTROL, control(first, 1) | (32'(1) << DMCONTROL_RESUMEREQ_BIT));
    wait_status(DMSTATUS_ALLRESUMEACK_BIT, $sformatf("allresumeack for harts %h", mask), timeout,
                seen, status);
  endtask

  // ABSTRACT COMMANDS
  // Waits until busy is 0 and returns abstractcs. A timeout is an error.
  task wait_idle(int timeout, output logic [31:0] abstractcs);
    longint unsigned start;
    start = cycle;
    do begin
      dmi_read(DMI_ABSTRACTCS, abstractcs);
      if (abstractcs[ABSTRACTCS_BUSY_BIT] === 1'b0) return;
    end while (cycle - start < longint'(timeout));
    tb_error($sformatf(
             "debug: abstractcs.busy still 1 after %0d cycles (abstractcs %h)", timeout, abstractcs
             ));
  endtask

  // cmderr is returned and cleared. After a timeout it is unknown.
  task command(logic [31:0] value, output logic [2:0] cmderr, input int timeout);
    logic [31:0] abstractcs;
    dmi_write(DMI_COMMAND, value);
    wait_idle(timeout, abstractcs);
    if (abstractcs[ABSTRACTCS_BUSY_BIT] !== 1'b0) begin
      cmderr = 'x;
      return;
    end
    cmderr = abstractcs[ABSTRACTCS_CMDERR+:3];
    if (cmderr != CMDERR_NONE) dmi_write(DMI_ABSTRACTCS, 32'h7 << ABSTRACTCS_CMDERR);
  endtask

  task read_reg(int hart, logic [15:0] regno, output logic [31:0] value, output logic [2:0] cmderr);
    if (hartsel != hart) select(hart);
    command(access_register(regno, 0), cmderr, DBG_POLL_TIMEOUT);
    value = 'x;
    if (cmderr == CMDERR_NONE) dmi_read(DMI_DATA0, value);
  endtask

  task write_reg(int hart, logic [15:0] regno, logic [31:0] value, output logic [2:0] cmderr);
    if (hartsel != hart) select(hart);
    dmi_write(DMI_DATA0, value);
    command(access_register(regno, 1), cmderr, DBG_POLL_TIMEOUT);
  endtask

  task exec_progbuf(int hart, logic [31:0] words[8], output logic [2:0] cmderr);
    if (hartsel != hart) select(hart);
    for (int i = 0; i < 8; i++) dmi_write(DMI_PROGBUF0 + 7'(i), words[i]);
    command(access_register(REGNO_GPR0, 0, 0, 1), cmderr, DBG_POLL_TIMEOUT);
  endtask

  // Reads x1 to x31 of a halted hart into regs[1:31] (regs[0] is 0). Returns the first
  // cmderr other than 0.
  task read_gprs(int hart, output logic [31:0] regs[32], output logic [2:0] cmderr);
    logic [2:0] err;
    cmderr  = CMDERR_NONE;
    regs[0] = '0;
    for (int r = 1; r < 32; r++) begin
      read_reg(hart, REGNO_GPR0 + 16'(r), regs[r], err);
      if (err !== CMDERR_NONE && cmderr === CMDERR_NONE) cmderr = err;
    end
  endtask

  // SYSTEM BUS ACCESS
  // Waits until sbbusy is 0 and returns sbcs. A timeout is an error.
  task wait_sb_idle(output logic [31:0] sbcs);
    longint unsigned start;
    start = cycle;
    do begin
      dmi_read(DMI_SBCS, sbcs);
      if (sbcs[SBCS_SBBUSY_BIT] === 1'b0) return;
    end while (cycle - start < longint'(DBG_POLL_TIMEOUT));
    tb_error($sformatf(
             "debug: sbcs.sbbusy still 1 after %0d cycles (sbcs %h)", DBG_POLL_TIMEOUT, sbcs));
  endtask

  // Returns sberror and clears it. The model never starts an access while another is busy, so
  // sbbusyerror is an error here.
  task sb_finish(int size_log2, output logic [2:0] sberror);
    logic [31:0] sbcs;
    wait_sb_idle(sbcs);
    sberror = sbcs[SBCS_SBBUSY_BIT] === 1'b0 ? sbcs[SBCS_SBERROR+:3] : 'x;
    if (sbcs[SBCS_SBBUSYERROR_BIT] !== 1'b0)
      tb_error($sformatf("debug: sbbusyerror set by a system bus access (sbcs %h)", sbcs));
    if (sbcs[SBCS_SBBUSYERROR_BIT] !== 1'b0 || sbcs[SBCS_SBERROR+:3] !== 3'd0)
      dmi_write(DMI_SBCS,
                (32'(1) << SBCS_SBBUSYERROR_BIT) | (32'h7 << SBCS_SBERROR)
                | (32'(size_log2) << SBCS_SBACCESS));
  endtask

  task sb_read(logic [31:0] addr, int size_log2, output logic [31:0] value,
               output logic [2:0] sberror);
    logic [31:0] sbcs;
    wait_sb_idle(sbcs);
    dmi_write(DMI_SBCS, (32'(1) << SBCS_SBREADONADDR_BIT) | (32'(size_log2) << SBCS_SBACCESS));
    dmi_write(DMI_SBADDRESS0, addr);
    sb_finish(size_log2, sberror);
    value = 'x;
    if (sberror === 3'd0) dmi_read(DMI_SBDATA0, value);
  endtask

  task sb_write(logic [31:0] addr, int size_log2, logic [31:0] value, output logic [2:0] sberror);
    logic [31:0] sbcs;
    wait_sb_idle(sbcs);
    dmi_write(DMI_SBCS, 32'(size_log2) << SBCS_SBACCESS);
    dmi_write(DMI_SBADDRESS0, addr);
    dmi_write(DMI_SBDATA0, value);
    sb_finish(size_log2, sberror);
  endtask
endclass

tb_debugger debugger;
int debugger_resets;

function automatic tb_debugger debug_port();
  if (debugger == null) begin
    debugger = new(host.port);
    debugger_resets = host.resets;
  end
  if (host.resets != debugger_resets) begin
    debugger.forget_selection();
    debugger_resets = host.resets;
  end
  return debugger;
endfunction

// DEBUGGER TASKS
task automatic dmi_write(input logic [6:0] addr, input logic [31:0] value);
  debug_port().dmi_write(addr, value);
endtask

task automatic dmi_read(input logic [6:0] addr, output logic [31:0] value);
  debug_port().dmi_read(addr, value);
endtask

task automatic dbg_activate();
  debug_port().activate();
endtask

task automatic dbg_select(input int hart);
  debug_port().select(hart);
endtask

task automatic dbg_halt(input logic [15:0] mask, input int timeout = 20000);
  debug_port().halt(mask, timeout);
endtask

task automatic dbg_resume(input logic [15:0] mask, input int timeout = 20000);
  debug_port().resume(mask, timeout);
endtask

task automatic dbg_command(input logic [31:0] command, output logic [2:0] cmderr,
                           input int timeout = 20000);
  debug_port().command(command, cmderr, timeout);
endtask

task automatic dbg_read_reg(input int hart, input logic [15:0] regno, output logic [31:0] value,
                            output logic [2:0] cmderr);
  debug_port().read_reg(hart, regno, value, cmderr);
endtask

task automatic dbg_write_reg(input int hart, input logic [15:0] regno, input logic [31:0] value,
                             output logic [2:0] cmderr);
  debug_port().write_reg(hart, regno, value, cmderr);
endtask

task automatic dbg_exec_progbuf(input int hart, input logic [31:0] words[8],
                                output logic [2:0] cmderr);
  debug_port().exec_progbuf(hart, words, cmderr);
endtask

task automatic sb_read(input logic [31:0] addr, input int size_log2, output logic [31:0] value,
                       output logic [2:0] sberror);
  debug_port().sb_read(addr, size_log2, value, sberror);
endtask

task automatic sb_write(input logic [31:0] addr, input int size_log2, input logic [31:0] value,
                        output logic [2:0] sberror);
  debug_port().sb_write(addr, size_log2, value, sberror);
endtask
