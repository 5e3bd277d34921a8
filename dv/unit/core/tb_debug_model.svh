  // DEBUG MODULE MODEL
  // Plays tri_dbg on the core's debug ports. It serves the program area over dbg_fetch with
  // the fixed answer of the debug link, runs commands and checks their results, and with
  // plusargs halts the running program, reads the registers, steps, resumes, aborts and stops.
  // Every halt is written to +dbg_log, so the flow can compare dpc and the registers with the
  // reference's state after the same number of commits.
  //
  //   +dbg_halts=N       halts at random points of the program, +dbg_gap_min/max cycles apart
  //   +dbg_steps=N       steps after each halt
  //   +dbg_stepie        steps with dcsr.stepie set
  //   +dbg_extra         command checks at the first halt (CSR moves, exceptions, error
  //                      responses, a fetch outside the area, WFI, abort)
  //   +dbg_reset_halt    halt-on-reset flag set from the start
  //   +dbg_halt_early    haltreq before FETCH_EN
  //   +dbg_stop_at=C     debug reset at cycle C, the hart restarting at BOOT_ADDR
  //   +dbg_stop_program  the debug reset meets a running command
  //   +dbg_stop_reset_halt  the hart halts on reset after the debug reset
  //   +dbg_ebreaks=N     ebreakm and ebreaku set at the first halt; each of the N ebreaks the
  //                      program reaches is skipped by writing dpc and then stepped over
  //   +dbg_halt_on_vmem  each halt requested as a vector access leaves execute unchecked
  //   +dbg_halt_on_divide  each halt requested while a divide runs in execute, which must be
  //                      abandoned with dpc at the divide (+dbg_expect_divide_halts=N)
  //   +dbg_vfault        at the first halt, a command's vector load that faults with vstart set
  //                      must leave vstart, vl and vtype as they were
  //   +dbg_trigger       action-1 triggers set at the first halt: execute on U-mode code, then
  //                      a store to the address in a0
  localparam logic [31:0] DBG_PROGRAM_BASE = {WINDOW_BASE[31:20], `TRI_DBG_PROG_OFFSET};
  localparam int DBG_LINK_CYCLES = 4;
  localparam int CSR_MHARTID = 12'hF14;

  // SETTINGS
  int dbg_halts, dbg_steps, dbg_gap_min, dbg_gap_max;
  longint unsigned dbg_stop_at;
  logic dbg_extra, dbg_stop_program, dbg_halt_early, dbg_reset_halt_arg, dbg_stop_reset_halt;
  int dbg_ebreaks;
  logic dbg_trigger;
  logic dbg_halt_on_vmem;
  logic dbg_halt_on_divide;
  logic dbg_vfault;
  int dbg_expect_divide_halts;
  int unsigned dbg_divide_halts = 0;
  logic dbg_stepie;
  int unsigned dbg_trap_halts = 0;
  int unsigned dbg_trigger_halts = 0;
  int dbg_expect_wfi_halts;
  int unsigned dbg_wfi_halts = 0;
  logic dbg_stop_done_seen = 1'b0;

  // ENCODINGS
  localparam logic [31:0] OPC_EBREAK = 32'h0010_0073;
  localparam logic [31:0] OPC_NOP = 32'h0000_0013;
  localparam logic [31:0] OPC_WFI = 32'h1050_0073;
  localparam logic [31:0] OPC_DRET = 32'h7b20_0073;
  localparam logic [31:0] OPC_LOOP = 32'h0000_006f;

  function automatic logic [31:0] enc_csr_write_ddata(int data_csr, int gpr);
    return {data_csr[11:0], gpr[4:0], 3'b001, 5'd0, 7'b1110011};
  endfunction

  function automatic logic [31:0] enc_csr_read_ddata(int data_csr, int gpr);
    return {data_csr[11:0], 5'd0, 3'b010, gpr[4:0], 7'b1110011};
  endfunction

  function automatic logic [31:0] enc_move_from(int csr);
    return {csr[11:0], 5'd0, `TRI_DMOVE_FROM_CSR, 5'd0, `TRI_OPC_CUSTOM0};
  endfunction

  function automatic logic [31:0] enc_move_to(int csr);
    return {csr[11:0], 5'd0, `TRI_DMOVE_TO_CSR, 5'd0, `TRI_OPC_CUSTOM0};
  endfunction

  function automatic logic [31:0] enc_lui(int rd, logic [31:0] value);
    return {value[31:12], rd[4:0], 7'b0110111};
  endfunction

  function automatic logic [31:0] enc_addi(int rd, int rs1, logic [11:0] imm);
    return {imm, rs1[4:0], 3'b000, rd[4:0], 7'b0010011};
  endfunction

  function automatic logic [31:0] enc_lw(int rd, int rs1);
    return {12'd0, rs1[4:0], 3'b010, rd[4:0], 7'b0000011};
  endfunction

  function automatic logic [31:0] enc_sw(int rs2, int rs1);
    return {7'd0, rs2[4:0], rs1[4:0], 3'b010, 5'd0, 7'b0100011};
  endfunction

  // vle32.v vd, (rs1), unmasked
  function automatic logic [31:0] enc_vle32(int vd, int rs1);
    return {6'b000000, 1'b1, 5'd0, rs1[4:0], 3'b110, vd[4:0], 7'b0000111};
  endfunction

  function automatic logic [31:0] enc_jal(int offset);
    logic [20:0] o;
    o = offset[20:0];
    return {o[20], o[10:1], o[11], o[19:12], 5'd0, 7'b1101111};
  endfunction

  // PROGRAM AREA AND ITS FETCH ANSWER
  logic [31:0] dbg_area[`TRI_DBG_PROG_WORDS];
  logic [DBG_LINK_CYCLES-2:0] link_valid;
  logic [26:0] link_addr[DBG_LINK_CYCLES-1];
  int unsigned dbg_fetch_count = 0;
  int unsigned fetch_count_at_reset = 0;

  initial for (int i = 0; i < `TRI_DBG_PROG_WORDS; i++) dbg_area[i] = OPC_EBREAK;

  function automatic logic [`TRI_LINE_W-1:0] area_line(logic [26:0] line);
    logic [`TRI_LINE_W-1:0] data;
    int first;
    first = int'({line, 5'd0} - DBG_PROGRAM_BASE) / 4;
    for (int i = 0; i < 8; i++) data[i*32+:32] = dbg_area[first+i];
    return data;
  endfunction

  function automatic logic area_holds(logic [26:0] line);
    logic [31:0] addr;
    addr = {line, 5'd0};
    return addr >= DBG_PROGRAM_BASE && addr < DBG_PROGRAM_BASE + `TRI_DBG_PROG_WORDS * 4;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      link_valid          <= '0;
      dbg_fetch_rsp_valid <= 1'b0;
      dbg_fetch_rsp_err   <= 1'b0;
      dbg_fetch_rsp_data  <= '0;
    end else begin
      if (u_dut.dbg_fetch_valid) begin
        dbg_fetch_count++;
        if (!u_dut.dbg_running) begin
          $display("tb_core: ERROR cycle %0d debug fetch 0x%08x without a running command",
                   cycle, {u_dut.dbg_fetch_addr, 5'd0});
          errors++;
        end
      end
      link_valid <= {link_valid[DBG_LINK_CYCLES-3:0], u_dut.dbg_fetch_valid};
      link_addr[0] <= u_dut.dbg_fetch_addr;
      for (int i = 1; i < DBG_LINK_CYCLES - 1; i++) link_addr[i] <= link_addr[i-1];
      dbg_fetch_rsp_valid <= link_valid[DBG_LINK_CYCLES-2];
      dbg_fetch_rsp_err <= !area_holds(link_addr[DBG_LINK_CYCLES-2]);
      dbg_fetch_rsp_data <= area_holds(link_addr[DBG_LINK_CYCLES-2]) ?
          area_line(link_addr[DBG_LINK_CYCLES-2]) : $urandom;
    end
  end

  // TRACE COUNTS
  // commits counts the trace entries of the program, the position in the reference log.
  longint unsigned commits = 0;
  logic [31:0] first_pc_after_resume;
  logic first_pc_seen = 1'b1;
  logic [31:0] last_trace_pc;
  logic [31:0] last_trace_instr;
  logic wfi_waited = 1'b0;  // a WFI waited while haltreq was high
  logic trap_waited = 1'b0;  // a trap was taken while haltreq was high

  always @(posedge clk) begin
    if (dbg_halt_req && u_dut.trace_wfi_wait) wfi_waited <= 1'b1;
    if (dbg_halt_req && u_dut.trace_valid && u_dut.trace_trap) trap_waited <= 1'b1;
    if (!rst_n) begin
      commits <= 0;
    end else if (u_dut.trace_valid) begin
      commits <= commits + 1;
      last_trace_pc <= u_dut.trace_pc;
      last_trace_instr <= u_dut.trace_instr;
      if (!first_pc_seen) begin
        first_pc_seen = 1'b1;
        first_pc_after_resume = u_dut.trace_pc;
      end
    end
  end

  // LINK RULES
  logic halted_last = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      halted_last <= 1'b0;
    end else begin
      halted_last <= u_dut.dbg_halted;
      if (u_dut.dbg_resume_ack && !(halted_last && !u_dut.dbg_halted)) begin
        $display("tb_core: ERROR cycle %0d resume_ack without dbg_halted falling", cycle);
        errors++;
      end
      if (halted_last && !u_dut.dbg_halted && !u_dut.dbg_resume_ack && !u_dut.dbg_stopped) begin
        $display("tb_core: ERROR cycle %0d dbg_halted fell without resume_ack", cycle);
        errors++;
      end
      if (u_dut.dbg_done_valid && !u_dut.dbg_running) begin
        $display("tb_core: ERROR cycle %0d dbg_done_valid while not running", cycle);
        errors++;
      end
      if (u_dut.dbg_halted && !u_dut.dbg_running &&
          (m_data_req_valid || m_fetch_req_valid || u_dut.dbg_fetch_valid)) begin
        $display("tb_core: ERROR cycle %0d request from a halted hart", cycle);
        errors++;
      end
    end
  end

  // LOG
  int dbg_log_fd = 0;
  string dbg_log_file;
  int unsigned dbg_halt_count = 0;
  int unsigned dbg_step_count = 0;
  int unsigned dbg_command_count = 0;

  initial begin
    if ($value$plusargs("dbg_log=%s", dbg_log_file)) dbg_log_fd = $fopen(dbg_log_file, "w");
  end

  function automatic void dbg_error(string text);
    $display("tb_core: ERROR cycle %0d debug: %s", cycle, text);
    errors++;
  endfunction

  // ENTRIES HELD BEHIND UNCHECKED VECTOR ACCESSES
  int unsigned dbg_hold_cycles = 0;
  always @(posedge clk) if (rst_n && u_dut.debug_hold) dbg_hold_cycles++;

  // BUS ERROR WATCH
  int unsigned dbg_buserr_seen = 0;
  always @(posedge clk) if (rst_n && buserr_valid) dbg_buserr_seen++;

  // COMMANDS
  // A command loads the area, pulses start with data0 and data1, and waits for done.
  task automatic dbg_command(input logic [31:0] words[$], input logic [31:0] data0,
                             input logic [31:0] data1, output logic [31:0] result0,
                             output logic [31:0] result1, output logic exception,
                             input int abort_after = -1);
    longint unsigned start;
    if (!u_dut.dbg_halted || u_dut.dbg_running) dbg_error("command for a hart that is not halted");
    for (int i = 0; i < `TRI_DBG_PROG_WORDS; i++)
      dbg_area[i] = (i < words.size()) ? words[i] : OPC_EBREAK;
    @(posedge clk);
    dbg_cmd_start <= 1'b1;
    dbg_cmd_data0 <= data0;
    dbg_cmd_data1 <= data1;
    @(posedge clk);
    dbg_cmd_start <= 1'b0;
    dbg_cmd_data0 <= $urandom;
    dbg_cmd_data1 <= $urandom;
    start = cycle;
    dbg_command_count++;
    while (!u_dut.dbg_done_valid) begin
      if (abort_after >= 0 && cycle == start + longint'(abort_after)) begin
        dbg_cmd_abort <= 1'b1;
        @(posedge clk);
        dbg_cmd_abort <= 1'b0;
        continue;
      end
      if (cycle > start + 2000) begin
        dbg_error("command never completed");
        break;
      end
      @(posedge clk);
    end
    result0 = u_dut.dbg_done_data0;
    result1 = u_dut.dbg_done_data1;
    exception = u_dut.dbg_done_exception;
    @(posedge clk);
    if (u_dut.dbg_running || !u_dut.dbg_halted) dbg_error("hart not halted after done");
  endtask

  task automatic dbg_read_csr(input int csr, output logic [31:0] value, output logic exception);
    logic [31:0] unused;
    dbg_command('{enc_move_from(csr)}, $urandom, $urandom, value, unused, exception);
  endtask

  task automatic dbg_write_csr(input int csr, input logic [31:0] value, output logic exception);
    logic [31:0] unused0, unused1;
    dbg_command('{enc_move_to(csr)}, value, $urandom, unused0, unused1, exception);
  endtask

  task automatic expect_no_exception(string what, logic exception);
    if (exception) dbg_error({what, " ended with an exception"});
  endtask

  // REGISTER READS
  // Two registers per command, through ddata0 and ddata1, checked against the register file.
  task automatic dbg_read_gprs(output logic [31:0] values[32]);
    logic exception;
    values[0] = 32'd0;
    for (int r = 1; r < 32; r += 2) begin
      logic [31:0] value0, value1;
      int r1;
      r1 = (r + 1 < 32) ? r + 1 : r;
      dbg_command('{enc_csr_write_ddata(`TRI_CSR_DDATA0, r), enc_csr_write_ddata(`TRI_CSR_DDATA1, r1)},
                  $urandom, $urandom, value0, value1, exception);
      expect_no_exception("register read", exception);
      values[r] = value0;
      if (r1 != r) values[r1] = value1;
    end
    for (int r = 1; r < 32; r++) begin
      if (values[r] !== u_dut.u_regfile.regs_reg[r])
        dbg_error($sformatf("x%0d read 0x%08x, register file holds 0x%08x", r, values[r],
                            u_dut.u_regfile.regs_reg[r]));
    end
  endtask

  task automatic dbg_write_gpr(input int r, input logic [31:0] value);
    logic [31:0] unused0, unused1;
    logic exception;
    dbg_command('{enc_csr_read_ddata(`TRI_CSR_DDATA0, r)}, value, $urandom, unused0, unused1,
                exception);
    expect_no_exception("register write", exception);
    if (u_dut.u_regfile.regs_reg[r] !== value)
      dbg_error($sformatf("x%0d holds 0x%08x after writing 0x%08x", r,
                          u_dut.u_regfile.regs_reg[r], value));
  endtask

  // HALT, RESUME AND STEP
  logic [31:0] last_dpc;
  logic [31:0] last_gprs[32];

  task automatic dbg_wait_halted(string what);
    longint unsigned start;
    start = cycle;
    while (!u_dut.dbg_halted) begin
      if (cycle > start + 5000) begin
        dbg_error({what, ": the hart never halted"});
        return;
      end
      @(posedge clk);
    end
  endtask

  // Reads dcsr and dpc, checks the cause, and logs the halt with the register values.
  task automatic dbg_inspect(input int cause, input string kind);
    logic [31:0] dcsr, dpc;
    logic [31:0] values[32];
    logic exception;
    dbg_read_csr(`TRI_CSR_DCSR, dcsr, exception);
    expect_no_exception("dcsr read", exception);
    dbg_read_csr(`TRI_CSR_DPC, dpc, exception);
    expect_no_exception("dpc read", exception);
    if (dcsr[31:28] != 4'd4 || !dcsr[10] || dcsr[9])
      dbg_error($sformatf("dcsr 0x%08x: debugver, stopcount or stoptime wrong", dcsr));
    if (int'(dcsr[8:6]) != cause)
      dbg_error($sformatf("dcsr.cause %0d after a %s, expected %0d", dcsr[8:6], kind, cause));
    if (dcsr[1:0] != (u_dut.u_debug.prv_machine_reg ? 2'b11 : 2'b00))
      dbg_error($sformatf("dcsr.prv %0d", dcsr[1:0]));
    dbg_read_gprs(values);
    last_dpc = dpc;
    last_gprs = values;
    if (dbg_log_fd != 0) begin
      $fdisplay(dbg_log_fd, "%s %0d cause %0d dpc %08x prv %0d", kind, commits, dcsr[8:6], dpc,
                dcsr[1:0]);
      for (int r = 1; r < 32; r++) $fdisplay(dbg_log_fd, "x%0d %08x", r, values[r]);
    end
  endtask

  task automatic dbg_resume();
    longint unsigned start;
    first_pc_seen = 1'b0;
    @(posedge clk);
    dbg_resume_req <= 1'b1;
    @(posedge clk);
    dbg_resume_req <= 1'b0;
    start = cycle;
    while (u_dut.dbg_halted) begin
      if (cycle > start + 50) begin
        dbg_error("resume never acknowledged");
        return;
      end
      @(posedge clk);
    end
    dbg_start_held = 1'b0;
  endtask

  // After a resume the first entry of the trace is the instruction at dpc.
  task automatic check_resumed_at(logic [31:0] dpc);
    longint unsigned start;
    start = cycle;
    while (!first_pc_seen && !u_dut.dbg_halted && cycle < start + 3000) @(posedge clk);
    if (first_pc_seen && first_pc_after_resume != dpc)
      dbg_error($sformatf("resumed at 0x%08x, dpc was 0x%08x", first_pc_after_resume, dpc));
  endtask

  task automatic dbg_set_step(input logic step);
    logic [31:0] dcsr;
    logic exception;
    dbg_read_csr(`TRI_CSR_DCSR, dcsr, exception);
    dcsr[2] = step;
    dcsr[11] = step && dbg_stepie;
    dbg_write_csr(`TRI_CSR_DCSR, dcsr, exception);
    expect_no_exception("dcsr write", exception);
  endtask

  task automatic dbg_set_ebreak(input logic enable);
    logic [31:0] dcsr;
    logic exception;
    dbg_read_csr(`TRI_CSR_DCSR, dcsr, exception);
    dcsr[15] = enable;
    dcsr[12] = enable;
    dbg_write_csr(`TRI_CSR_DCSR, dcsr, exception);
    expect_no_exception("dcsr write", exception);
  endtask

  task automatic dbg_step();
    longint unsigned commits_before;
    commits_before = commits;
    dbg_set_step(1'b1);
    dbg_resume();
    dbg_wait_halted("step");
    dbg_step_count++;
    dbg_inspect(`TRI_DBG_CAUSE_STEP, "step");
    if (commits != commits_before + 1)
      dbg_error($sformatf("a step retired %0d entries", commits - commits_before));
  endtask

  // TRIGGERS
  localparam logic [31:0] TDATA1_MCONTROL6 = 32'h6000_0000;
  localparam logic [31:0] TDATA1_DMODE = 32'h0800_0000;
  localparam logic [31:0] TDATA1_HIT0 = 32'h0040_0000;
  localparam logic [31:0] TDATA1_ACTION_DEBUG = 32'h0000_1000;
  localparam logic [31:0] TDATA1_NAPOT = 32'h0000_0080;
  localparam logic [31:0] TDATA1_U = 32'h0000_0008;
  localparam logic [31:0] TDATA1_EXECUTE = 32'h0000_0004;
  localparam logic [31:0] TDATA1_STORE = 32'h0000_0002;

  task automatic dbg_set_trigger(input int index, input logic [31:0] tdata1,
                                 input logic [31:0] tdata2);
    logic exception;
    dbg_write_csr(`TRI_CSR_TSELECT, index, exception);
    expect_no_exception("tselect write", exception);
    dbg_write_csr(`TRI_CSR_TDATA2, tdata2, exception);
    dbg_write_csr(`TRI_CSR_TDATA1, tdata1, exception);
    expect_no_exception("tdata1 write", exception);
    dbg_write_csr(`TRI_CSR_TSELECT, 0, exception);
  endtask

  task automatic dbg_trigger_halt(input int index, output logic [31:0] tdata1);
    logic exception;
    dbg_wait_halted("trigger");
    dbg_halt_count++;
    dbg_trigger_halts++;
    dbg_inspect(`TRI_DBG_CAUSE_TRIGGER, "halt");
    dbg_write_csr(`TRI_CSR_TSELECT, index, exception);
    dbg_read_csr(`TRI_CSR_TDATA1, tdata1, exception);
    if ((tdata1 & TDATA1_HIT0) == 0)
      dbg_error($sformatf("trigger %0d fired without hit0 (tdata1 0x%08x)", index, tdata1));
    dbg_write_csr(`TRI_CSR_TDATA1, 32'd0, exception);
    dbg_write_csr(`TRI_CSR_TSELECT, 0, exception);
  endtask

  task automatic dbg_trigger_checks();
    logic [31:0] tdata1, target, word;
    // every U-mode instruction of the code region
    dbg_set_trigger(0, TDATA1_MCONTROL6 | TDATA1_DMODE | TDATA1_ACTION_DEBUG | TDATA1_NAPOT |
                    TDATA1_U | TDATA1_EXECUTE, CODE_BASE | (CODE_WORDS * 2 - 1));
    dbg_resume();
    dbg_trigger_halt(0, tdata1);
    if (u_dut.u_debug.prv_machine_reg) dbg_error("execute trigger halted outside U mode");
    // the store to the address in a0
    target = last_gprs[10];
    dbg_set_trigger(1, TDATA1_MCONTROL6 | TDATA1_DMODE | TDATA1_ACTION_DEBUG | TDATA1_U |
                    TDATA1_STORE, target);
    word = spm_mem[int'((target - WINDOW_BASE) >> 2)];
    dbg_resume();
    dbg_trigger_halt(1, tdata1);
    if (code_mem[int'((last_dpc - CODE_BASE) >> 2)][6:0] != 7'b0100011)
      dbg_error($sformatf("store trigger halted at 0x%08x", last_dpc));
    if (spm_mem[int'((target - WINDOW_BASE) >> 2)] != word)
      dbg_error("the store reached memory before the trigger halt");
    dbg_resume();
  endtask

  // COMMAND CHECKS
  // x31 carries addresses and is restored afterwards, so the program state is unchanged.
  task automatic dbg_extra_checks();
    logic [31:0] r0, r1, value, saved, mip_before;
    logic exception;
    logic event_before;
    int unsigned buserr_before;

    // dscratch0, dscratch1 and ddata1 through the moves
    dbg_write_csr(`TRI_CSR_DSCRATCH0, 32'h1234_5678, exception);
    expect_no_exception("dscratch0 write", exception);
    dbg_write_csr(`TRI_CSR_DSCRATCH1, 32'h9abc_def0, exception);
    dbg_read_csr(`TRI_CSR_DSCRATCH0, value, exception);
    if (value != 32'h1234_5678) dbg_error($sformatf("dscratch0 reads 0x%08x", value));
    dbg_read_csr(`TRI_CSR_DSCRATCH1, value, exception);
    if (value != 32'h9abc_def0) dbg_error($sformatf("dscratch1 reads 0x%08x", value));
    dbg_command('{enc_move_from(CSR_MHARTID), enc_move_to(`TRI_CSR_DDATA1)}, 32'hffff_ffff,
                32'd0, r0, r1, exception);
    if (exception || r0 != 32'd0 || r1 != 32'd0)
      dbg_error($sformatf("mhartid move gave 0x%08x and 0x%08x", r0, r1));

    // data0 and data1 come back unchanged from an empty program
    dbg_command('{OPC_NOP}, 32'h0bad_cafe, 32'h5eed_f00d, r0, r1, exception);
    if (exception || r0 != 32'h0bad_cafe || r1 != 32'h5eed_f00d)
      dbg_error($sformatf("empty command returned 0x%08x 0x%08x", r0, r1));

    // a CSR that does not exist and a write to a read-only CSR end with an exception
    dbg_command('{enc_move_from(12'h7ff)}, 32'h1111_1111, 32'd0, r0, r1, exception);
    if (!exception || r0 != 32'h1111_1111) dbg_error("move from a missing CSR");
    dbg_command('{enc_move_to(CSR_MHARTID)}, 32'h1, 32'd0, r0, r1, exception);
    if (!exception) dbg_error("move to a read-only CSR");
    dbg_command('{32'h0000_0000}, 32'd0, 32'd0, r0, r1, exception);
    if (!exception) dbg_error("illegal instruction in a command");
    dbg_command('{OPC_DRET}, 32'd0, 32'd0, r0, r1, exception);
    if (!exception) dbg_error("dret in a command");

    // a jump out of the program area is an instruction access fault
    dbg_command('{enc_jal(64)}, 32'd0, 32'd0, r0, r1, exception);
    if (!exception) dbg_error("fetch outside the program area");

    // WFI is a no-op and leaves the event bit alone
    event_before = u_dut.u_csr.event_bit_reg;
    dbg_command('{OPC_WFI, OPC_WFI}, 32'd0, 32'd0, r0, r1, exception);
    expect_no_exception("WFI", exception);
    if (u_dut.u_csr.event_bit_reg != event_before) dbg_error("WFI changed the event bit");

    // error responses end the command with an exception and are not reported
    dbg_command('{enc_csr_write_ddata(`TRI_CSR_DDATA0, 31)}, 32'd0, 32'd0, saved, r1, exception);
    mip_before = {31'd0, u_dut.u_csr.buserr_pending_reg};
    buserr_before = dbg_buserr_seen;
    dbg_command('{enc_lui(31, WINDOW_BASE + ERR_OFS), enc_lw(0, 31), OPC_NOP, OPC_NOP},
                32'd0, 32'd0, r0, r1, exception);
    if (!exception) dbg_error("load with an error response");
    dbg_command('{enc_lui(31, WINDOW_BASE + ERR_OFS), enc_sw(0, 31)}, 32'd0, 32'd0, r0, r1,
                exception);
    if (!exception) dbg_error("store with an error response");
    dbg_command('{enc_lui(31, WINDOW_BASE + 32'h1000), enc_lw(0, 31)}, 32'd0, 32'd0, r0, r1,
                exception);
    expect_no_exception("load from the scratchpad", exception);
    if ({31'd0, u_dut.u_csr.buserr_pending_reg} != mip_before || dbg_buserr_seen != buserr_before)
      dbg_error("a command's error response reached mip or buserr_valid");
    dbg_write_gpr(31, saved);

    // abort of a command that loops
    dbg_command('{OPC_LOOP}, 32'd0, 32'd0, r0, r1, exception, 40);
  endtask

  // VECTOR FAULT IN A COMMAND
  // The load starts at element 1 and faults at element 3, one word past the scratchpad. It
  // left execute unchecked and cleared vstart, which must come back to 1 since no trap is taken.
  localparam int CSR_VSTART = 12'h008;
  localparam int CSR_VL = 12'hC20;
  localparam int CSR_VTYPE = 12'hC21;
  localparam logic [31:0] VFAULT_BASE = WINDOW_BASE + 32'h8_0000 - 32'd12;

  task automatic dbg_vfault_checks();
    logic [31:0] vl_before, vtype_before, vstart_before, value, saved, r0, r1;
    logic exception;
    dbg_read_csr(CSR_VL, vl_before, exception);
    dbg_read_csr(CSR_VTYPE, vtype_before, exception);
    dbg_read_csr(CSR_VSTART, vstart_before, exception);
    expect_no_exception("vector CSR reads", exception);
    if (vl_before != 32'd4 || vtype_before[31])
      dbg_error($sformatf("vl %0d and vtype 0x%08x before the vector fault", vl_before,
                          vtype_before));
    dbg_write_csr(CSR_VSTART, 32'd1, exception);
    expect_no_exception("vstart write", exception);
    dbg_command('{enc_csr_write_ddata(`TRI_CSR_DDATA0, 31)}, 32'd0, 32'd0, saved, r1, exception);
    dbg_command('{enc_lui(31, VFAULT_BASE + 32'h800), enc_addi(31, 31, VFAULT_BASE[11:0]),
                  enc_vle32(8, 31)}, 32'd0, 32'd0, r0, r1, exception);
    if (!exception) dbg_error("vector load past the scratchpad ended without an exception");
    dbg_read_csr(CSR_VSTART, value, exception);
    if (value != 32'd1) dbg_error($sformatf("vstart %0d after the faulting load, was 1", value));
    dbg_read_csr(CSR_VL, value, exception);
    if (value != vl_before) dbg_error($sformatf("vl %0d after the faulting load", value));
    dbg_read_csr(CSR_VTYPE, value, exception);
    if (value != vtype_before)
      dbg_error($sformatf("vtype 0x%08x after the faulting load", value));
    dbg_write_csr(CSR_VSTART, vstart_before, exception);
    dbg_write_gpr(31, saved);
  endtask

  // SCENARIO
  initial begin
    if (!$value$plusargs("dbg_halts=%d", dbg_halts)) dbg_halts = 0;
    if (!$value$plusargs("dbg_steps=%d", dbg_steps)) dbg_steps = 0;
    if (!$value$plusargs("dbg_gap_min=%d", dbg_gap_min)) dbg_gap_min = 50;
    if (!$value$plusargs("dbg_gap_max=%d", dbg_gap_max)) dbg_gap_max = 400;
    if (!$value$plusargs("dbg_stop_at=%d", dbg_stop_at)) dbg_stop_at = 0;
    dbg_extra = $test$plusargs("dbg_extra");
    dbg_stop_program = $test$plusargs("dbg_stop_program");
    dbg_halt_early = $test$plusargs("dbg_halt_early");
    dbg_reset_halt_arg = $test$plusargs("dbg_reset_halt");
    dbg_stop_reset_halt = $test$plusargs("dbg_stop_reset_halt");
    dbg_trigger = $test$plusargs("dbg_trigger");
    dbg_halt_on_vmem = $test$plusargs("dbg_halt_on_vmem");
    dbg_halt_on_divide = $test$plusargs("dbg_halt_on_divide");
    dbg_vfault = $test$plusargs("dbg_vfault");
    if (!$value$plusargs("dbg_expect_divide_halts=%d", dbg_expect_divide_halts))
      dbg_expect_divide_halts = 0;
    dbg_stepie = $test$plusargs("dbg_stepie");
    if (!$value$plusargs("dbg_ebreaks=%d", dbg_ebreaks)) dbg_ebreaks = 0;
    if (!$value$plusargs("dbg_expect_wfi_halts=%d", dbg_expect_wfi_halts))
      dbg_expect_wfi_halts = 0;
    dbg_reset_halt = dbg_reset_halt_arg;
    dbg_halt_req = dbg_halt_early;
    dbg_start_held = dbg_halt_early || dbg_reset_halt_arg;
  end

  initial begin : debug_scenario
    @(posedge clk);
    while (!rst_n) @(posedge clk);

    // halts before the first instruction
    if (dbg_reset_halt_arg || dbg_halt_early) begin
      dbg_wait_halted("start");
      if (fetch_count != 0 || u_dut.fetch_started) dbg_error("fetch before the first resume");
      dbg_halt_count++;
      dbg_inspect(dbg_reset_halt_arg ? `TRI_DBG_CAUSE_RESET : `TRI_DBG_CAUSE_HALTREQ, "halt");
      if (last_dpc != boot_addr_value) dbg_error("dpc is not BOOT_ADDR at the first halt");
      if (dbg_ebreaks != 0) dbg_set_ebreak(1'b1);
      dbg_halt_req <= 1'b0;
      dbg_reset_halt <= 1'b0;
      repeat (3) @(posedge clk);
      if (dbg_trigger) begin
        dbg_trigger_checks();
      end else begin
        dbg_resume();
      end
      check_resumed_at(last_dpc);
    end

    // ebreaks skipped and stepped over
    for (int b = 0; b < dbg_ebreaks; b++) begin
      logic [31:0] dpc, instr;
      logic exception;
      dbg_wait_halted("ebreak");
      dbg_halt_count++;
      dbg_inspect(`TRI_DBG_CAUSE_EBREAK, "ebreak");
      instr = code_mem[int'((last_dpc - CODE_BASE) >> 2)];
      if (instr != OPC_EBREAK) dbg_error($sformatf("halted at 0x%08x, not an ebreak", last_dpc));
      dbg_write_csr(`TRI_CSR_DPC, last_dpc + 4, exception);
      expect_no_exception("dpc write", exception);
      dbg_read_csr(`TRI_CSR_DPC, dpc, exception);
      if (dpc != last_dpc + 4) dbg_error($sformatf("dpc reads 0x%08x after a write", dpc));
      dbg_step();
      if (last_dpc != dpc + 4 && code_mem[int'((dpc - CODE_BASE) >> 2)] == OPC_WFI)
        dbg_error($sformatf("stepped WFI at 0x%08x halted at 0x%08x", dpc, last_dpc));
      dbg_set_step(1'b0);
      dbg_resume();
    end

    for (int h = 0; h < dbg_halts; h++) begin
      logic [31:0] saved;
      logic [31:0] divide_pc;
      logic divide_running;
      divide_running = 1'b0;
      if (dbg_halt_on_vmem) begin
        while (!tohost_seen && !(u_dut.e_fire && u_dut.e_is_vmem && !u_dut.e_vmem_checked))
          @(posedge clk);
      end else if (dbg_halt_on_divide) begin
        // haltreq reaches execute a few cycles into a divide, far from its end
        repeat ($urandom_range(dbg_gap_max, dbg_gap_min)) @(posedge clk);
        while (!tohost_seen && !(u_dut.e_valid && u_dut.e_is_div && u_dut.div_busy &&
                                 u_dut.u_div.count_reg < 5'd4))
          @(posedge clk);
        repeat ($urandom_range(6, 0)) @(posedge clk);
        divide_running = u_dut.e_valid && u_dut.e_is_div && u_dut.div_busy &&
            u_dut.u_div.count_reg < 5'd16;
        divide_pc = u_dut.e_pc;
      end else begin
        repeat ($urandom_range(dbg_gap_max, dbg_gap_min)) @(posedge clk);
      end
      if (tohost_seen) break;
      wfi_waited <= 1'b0;
      trap_waited <= 1'b0;
      dbg_halt_req <= 1'b1;
      dbg_wait_halted("haltreq");
      dbg_halt_req <= 1'b0;
      dbg_halt_count++;
      dbg_inspect(`TRI_DBG_CAUSE_HALTREQ, "halt");
      // a divide in flight is abandoned, and the divider is idle for its next start
      if (divide_running) begin
        dbg_divide_halts++;
        if (last_dpc != divide_pc)
          dbg_error($sformatf("halt during the divide at 0x%08x has dpc 0x%08x", divide_pc,
                              last_dpc));
        if (u_dut.div_busy || u_dut.div_done)
          dbg_error("the divider still runs after the halt");
      end
      // an older access that traps is taken first, and the halt is at the handler
      if (trap_waited) begin
        dbg_trap_halts++;
        if (last_dpc != {u_dut.u_csr.mtvec_reg[31:2], 2'b00})
          dbg_error($sformatf("halt after a trap at 0x%08x, not at the handler", last_dpc));
      end
      // a halt that met a waiting WFI completes it and stops after it
      if (wfi_waited) begin
        dbg_wfi_halts++;
        if (last_trace_instr != OPC_WFI || last_dpc != last_trace_pc + 4)
          dbg_error($sformatf("halt in WFI: last entry 0x%08x at 0x%08x, dpc 0x%08x",
                              last_trace_instr, last_trace_pc, last_dpc));
      end
      if (h == 0 && dbg_extra) dbg_extra_checks();
      if (h == 0 && dbg_vfault) dbg_vfault_checks();
      // write one register back with its own value
      begin
        int r;
        r = $urandom_range(31, 1);
        saved = u_dut.u_regfile.regs_reg[r];
        dbg_write_gpr(r, saved);
      end
      for (int s = 0; s < dbg_steps && !tohost_seen; s++) begin
        dbg_step();
      end
      if (dbg_steps != 0) dbg_set_step(1'b0);
      dbg_resume();
      check_resumed_at(last_dpc);
    end

    if (dbg_stop_at != 0) begin
      logic [31:0] r0, r1;
      logic exception;
      wait (cycle >= dbg_stop_at);
      // a command that loops is running when the stop comes, and reports done
      if (dbg_stop_program) begin
        dbg_halt_req <= 1'b1;
        dbg_wait_halted("haltreq");
        dbg_halt_req <= 1'b0;
        for (int i = 0; i < `TRI_DBG_PROG_WORDS; i++) dbg_area[i] = OPC_LOOP;
        @(posedge clk);
        dbg_cmd_start <= 1'b1;
        @(posedge clk);
        dbg_cmd_start <= 1'b0;
        repeat (30) @(posedge clk);
        if (!u_dut.dbg_running) dbg_error("the looping command is not running");
      end
      @(posedge clk);
      dbg_stop <= 1'b1;
      while (!u_dut.dbg_stopped) begin
        if (u_dut.dbg_done_valid) dbg_stop_done_seen = 1'b1;
        @(posedge clk);
      end
      if (u_dut.dbg_done_valid) dbg_stop_done_seen = 1'b1;
      if (dbg_stop_program && !dbg_stop_done_seen) dbg_error("the stopped command never reported done");
      if (lane_busy != 2'b00 || fetch_busy || link_valid != '0)
        dbg_error("stopped with a request outstanding");
      @(posedge clk);
      rst_n <= 1'b0;
      fetch_enable <= 1'b0;
      reset_count++;
      fetch_count_at_reset = fetch_count;
      repeat (reset_len) @(posedge clk);
      dbg_stop <= 1'b0;
      dbg_reset_halt <= dbg_stop_reset_halt;
      dbg_start_held = dbg_stop_reset_halt;
      rst_n <= 1'b1;
      repeat (fetch_enable_delay) @(posedge clk);
      fetch_enable <= 1'b1;
      if (dbg_stop_reset_halt) begin
        dbg_wait_halted("halt on reset");
        dbg_halt_count++;
        dbg_inspect(`TRI_DBG_CAUSE_RESET, "reset");
        if (last_dpc != boot_addr_value) dbg_error("dpc is not BOOT_ADDR after halt on reset");
        if (fetch_count_at_reset != fetch_count) dbg_error("fetch before the resume");
        dbg_reset_halt <= 1'b0;
        dbg_resume();
        check_resumed_at(last_dpc);
      end
    end
  end

  task automatic debug_report();
    if (dbg_halt_count != 0 || dbg_command_count != 0)
      $display("tb_core: %0d halts (%0d in WFI, %0d after a trap, %0d cycles held), %0d steps, %0d commands, %0d debug fetches",
               dbg_halt_count, dbg_wfi_halts, dbg_trap_halts, dbg_hold_cycles, dbg_step_count,
               dbg_command_count, dbg_fetch_count);
    if (dbg_halts != 0 && dbg_halt_count == 0) dbg_error("no halt was taken");
    if (dbg_trigger && dbg_trigger_halts != 2)
      dbg_error($sformatf("%0d trigger halts, expected 2", dbg_trigger_halts));
    if (dbg_wfi_halts < dbg_expect_wfi_halts)
      dbg_error($sformatf("%0d halts met a waiting WFI, expected at least %0d", dbg_wfi_halts,
                          dbg_expect_wfi_halts));
    if (dbg_divide_halts < dbg_expect_divide_halts)
      dbg_error($sformatf("%0d halts met a divide in flight, expected at least %0d",
                          dbg_divide_halts, dbg_expect_divide_halts));
    if (dbg_ebreaks != 0 && dbg_halt_count < dbg_ebreaks + 1)
      dbg_error($sformatf("%0d halts, expected %0d ebreaks", dbg_halt_count, dbg_ebreaks));
    if (dbg_log_fd != 0) $fclose(dbg_log_fd);
  endtask
