  // REGISTERS

  task automatic case_reset_values();
    logic [31:0] value;
    begin_case();

    // Inactive module: only dmactive can be written
    expect_reg("dmcontrol inactive", A_DMCONTROL, 32'd0);
    dmi_write(A_DMCONTROL, dmcontrol(.haltreq(1), .dmactive(0)));
    dmi_write(A_DATA0, 32'h1234_5678);
    dmi_write(A_HAWINDOW, 32'h0000_ffff);
    dmi_write(A_SBCS, 32'h0010_0000);
    tick(12);
    if (m_dbg_halt_req != '0) fail("haltreq sent while dmactive is 0");
    expect_reg("data0 inactive", A_DATA0, 32'd0);
    expect_reg("hawindow inactive", A_HAWINDOW, 32'd0);
    expect_reg("sbcs inactive", A_SBCS, SBCS_RESET);
    expect_reg("dmstatus inactive", A_DMSTATUS,
               ST_CONSTANT | (32'd3 << ST_ANYHAVERESET) | (32'd3 << ST_ANYRUNNING));

    activate();
    expect_reg("dmcontrol active", A_DMCONTROL, 32'd1);
    expect_reg("data0", A_DATA0, 32'd0);
    expect_reg("data1", A_DATA1, 32'd0);
    expect_reg("dmstatus", A_DMSTATUS,
               ST_CONSTANT | (32'd3 << ST_ANYHAVERESET) | (32'd3 << ST_ANYRUNNING));
    expect_reg("hartinfo", A_HARTINFO, HARTINFO_VALUE);
    expect_reg("hawindowsel", A_HAWINDOWSEL, 32'd0);
    expect_reg("hawindow", A_HAWINDOW, 32'd0);
    expect_reg("abstractcs", A_ABSTRACTCS, ABSTRACTCS_RESET);
    expect_reg("command", A_COMMAND, 32'd0);
    expect_reg("abstractauto", A_ABSTRACTAUTO, 32'd0);
    for (int i = 0; i < 8; i++) expect_reg($sformatf("progbuf%0d", i), 7'(A_PROGBUF0 + i), 32'd0);
    expect_reg("sbcs", A_SBCS, SBCS_RESET);
    expect_reg("sbaddress0", A_SBADDRESS0, 32'd0);
    expect_reg("sbdata0", A_SBDATA0, 32'd0);
    expect_reg("haltsum0", A_HALTSUM0, 32'd0);

    // Unimplemented DMI addresses read 0 and ignore writes
    for (int a = 0; a < 128; a++) begin
      logic [6:0] addr;
      addr = 7'(a);
      if (addr == A_DATA0 || addr == A_DATA1 || (addr >= A_DMCONTROL && addr <= A_HARTINFO) ||
          (addr >= A_HAWINDOWSEL && addr <= A_ABSTRACTAUTO) ||
          (addr >= A_PROGBUF0 && addr <= 7'h27) || addr == A_SBCS || addr == A_SBADDRESS0 ||
          addr == A_SBDATA0 || addr == A_HALTSUM0)
        continue;
      dmi_write(addr, 32'hffff_ffff);
      expect_reg($sformatf("DMI %02h", a), addr, 32'd0);
    end

    // Offsets above DMI address 0x7F
    dmi_access(1'b1, 7'd0, 32'hffff_ffff, 4'hf, value, 10'h084);
    dmi_access(1'b1, 7'd0, 32'hffff_ffff, 4'hf, value, 10'h3bc);
    dmi_access(1'b0, 7'd0, 32'd0, 4'h0, value, 10'h084);
    check32("offset 0x84", value, 32'd0);
    dmi_access(1'b0, 7'd0, 32'd0, 4'h0, value, 10'h210);
    check32("offset 0x210", value, 32'd0);
    expect_reg("data0 after high offsets", A_DATA0, 32'd0);
    expect_reg("sbdata0 after high offsets", A_SBDATA0, 32'd0);
    if (sba_writes != 0) fail("a high offset started a bus write");
    end_case("reset_values");
  endtask

  task automatic case_registers();
    logic [31:0] value;
    logic [31:0] values[10];
    begin_case();
    for (int i = 0; i < 10; i++) values[i] = $urandom();
    dmi_write(A_DATA0, values[0]);
    dmi_write(A_DATA1, values[1]);
    for (int i = 0; i < 8; i++) write_progbuf(i, values[2+i]);
    expect_reg("data0", A_DATA0, values[0]);
    expect_reg("data1", A_DATA1, values[1]);
    for (int i = 0; i < 8; i++) expect_reg($sformatf("progbuf%0d", i), 7'(A_PROGBUF0 + i), values[2+i]);

    // Partial writes merge the enabled bytes into the current value
    dmi_write(A_DATA0, 32'h1122_3344);
    dmi_access(1'b1, A_DATA0, 32'haabb_ccdd, 4'b0100, value);
    expect_reg("data0 byte 2", A_DATA0, 32'h11bb_3344);
    dmi_access(1'b1, A_PROGBUF0 + 7'd5, 32'haabb_ccdd, 4'b1001, value);
    tb_progbuf[5] = {8'haa, values[7][23:8], 8'hdd};
    expect_reg("progbuf5 bytes 0 and 3", A_PROGBUF0 + 7'd5, tb_progbuf[5]);

    dmi_write(A_HAWINDOW, 32'hffff_ffff);
    expect_reg("hawindow", A_HAWINDOW, 32'h0000_ffff);
    dmi_write(A_HAWINDOW, 32'd0);
    dmi_write(A_HAWINDOWSEL, 32'hffff_ffff);
    expect_reg("hawindowsel", A_HAWINDOWSEL, 32'd0);
    dmi_write(A_ABSTRACTAUTO, 32'hffff_ffff);
    expect_reg("abstractauto", A_ABSTRACTAUTO, 32'h00ff_0003);
    dmi_write(A_ABSTRACTAUTO, 32'd0);
    expect_reg("abstractauto cleared", A_ABSTRACTAUTO, 32'd0);

    // dmcontrol: five hartsel bits, hasel, and fields that read 0
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(10'h3ff), .hasel(1)) | 32'h2800_0030);
    expect_reg("dmcontrol hartsel", A_DMCONTROL, 32'h041f_0001);
    dmi_write(A_DMCONTROL, dmcontrol());
    expect_reg("dmcontrol", A_DMCONTROL, 32'h0000_0001);

    // sbcs fields
    dmi_write(A_SBCS, 32'hffff_8fff & ~(32'h7 << 17) | (32'd1 << 17));
    expect_reg("sbcs fields", A_SBCS, 32'h2013_8407);
    dmi_write(A_SBCS, 32'd2 << 17);
    expect_reg("sbcs restored", A_SBCS, SBCS_RESET);
    dmi_write(A_SBADDRESS0, 32'h2000_0010);
    expect_reg("sbaddress0", A_SBADDRESS0, 32'h2000_0010);
    dmi_write(A_SBDATA0, 32'hcafe_f00d);
    wait_sb_idle("sbdata0 write");
    expect_reg("sbdata0", A_SBDATA0, 32'hcafe_f00d);
    expect_reg("sbaddress0 kept", A_SBADDRESS0, 32'h2000_0010);
    if (memory[32'h2000_0010] !== 8'h0d || memory[32'h2000_0013] !== 8'hca)
      fail("sbdata0 write did not reach memory");
    end_case("registers");
  endtask

  // HARTS

  task automatic case_halt_resume();
    logic [31:0] value;
    int pulses;
    begin_case();
    for (int round = 0; round < 2; round++) begin
      halt_harts("halt hart 5", 5);
      if (m_dbg_halt_req !== 16'h0020) fail($sformatf("haltreq level %04h", m_dbg_halt_req));
      expect_reg("haltsum0", A_HALTSUM0, 32'h0000_0020);
      expect_reg("halted view", A_DMSTATUS, 32'd3 << ST_ANYHALTED, 32'h0000_0f00);
      if (round == 1)
        expect_reg("resumeack kept over a halt", A_DMSTATUS, 32'd3 << ST_ANYRESUMEACK,
                   32'd3 << ST_ANYRESUMEACK);
      pulses = resume_pulses[5];
      dmi_write(A_DMCONTROL, dmcontrol(.resumereq(1), .hartsel(5)));
      dmi_read(A_DMSTATUS, value);
      if (value[ST_ANYRESUMEACK] || value[ST_ANYHALTED] || value[ST_ANYRUNNING])
        fail($sformatf("resuming hart reads %08h right after the write", value));
      if (m_dbg_halt_req !== 16'h0000) fail("haltreq 0 did not clear the request");
      wait_status("resume hart 5", ST_ALLRESUMEACK, 1);
      expect_reg("running after resume", A_DMSTATUS, 32'd3 << ST_ANYRUNNING, 32'h0000_0f00);
      expect_reg("haltsum0 after resume", A_HALTSUM0, 32'd0);
      if (resume_pulses[5] != pulses + 1)
        fail($sformatf("%0d resume pulses for one resumereq", resume_pulses[5] - pulses));
    end
    end_case("halt_resume");
  endtask

  task automatic case_selection();
    logic [31:0] value;
    begin_case();
    halt_harts("window halt", 1, 16'h00f0);
    expect_reg("haltsum0 window", A_HALTSUM0, 32'h0000_00f2);
    if (m_dbg_halt_req !== 16'h00f2) fail($sformatf("haltreq levels %04h", m_dbg_halt_req));

    // haltreq 0 clears the request of the newly selected harts only
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(2), .hasel(1)));
    tick(2);
    if (m_dbg_halt_req !== 16'h0002) fail($sformatf("haltreq levels %04h after clearing", m_dbg_halt_req));
    expect_reg("mixed selection", A_DMSTATUS, (32'd1 << ST_ANYHALTED) | (32'd1 << ST_ANYRUNNING),
               32'h0000_ff00);

    // Nonexistent harts
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(20)));
    expect_reg("nonexistent alone", A_DMSTATUS, 32'd3 << ST_ANYNONEXISTENT, 32'h000f_ff00);
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(31), .hasel(1)));
    expect_reg("nonexistent with window", A_DMSTATUS,
               (32'd1 << ST_ANYNONEXISTENT) | (32'd1 << ST_ANYHALTED), 32'h0000_ff00);

    // One write resumes every halted hart and leaves the running ones alone
    dmi_write(A_HAWINDOW, 32'h0000_ffff);
    dmi_write(A_DMCONTROL, dmcontrol(.resumereq(1), .hartsel(0), .hasel(1)));
    dmi_write(A_HAWINDOW, 32'h0000_00f2);
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(1), .hasel(1)));
    wait_status("window resume", ST_ALLRESUMEACK, 1);
    expect_reg("window running", A_DMSTATUS, 32'd3 << ST_ANYRUNNING, 32'h0000_0f00);
    if (resume_pulses[0] != 0 || resume_pulses[3] != 0) fail("a running hart got a resume pulse");

    // All 16 harts at once
    halt_harts("halt all", 0, 16'hffff);
    expect_reg("haltsum0 all", A_HALTSUM0, 32'h0000_ffff);
    resume_harts("resume all", 0, 16'hffff);
    dmi_write(A_DMCONTROL, dmcontrol(.hasel(1), .ackhavereset(1)));
    expect_reg("havereset acknowledged", A_DMSTATUS, 32'd0, 32'd3 << ST_ANYHAVERESET);
    dmi_write(A_DMCONTROL, dmcontrol());
    dmi_write(A_HAWINDOW, 32'd0);
    end_case("selection");
  endtask

  task automatic case_resume_with_halt();
    logic [31:0] value;
    int pulses;
    begin_case();
    halt_harts("halt hart 3", 3);
    resume_harts("resume hart 3", 3);
    halt_harts("halt hart 3 again", 3);
    pulses = resume_pulses[3];
    dmi_write(A_DMCONTROL, dmcontrol(.haltreq(1), .resumereq(1), .hartsel(3)));
    tick(10);
    expect_reg("resumereq with haltreq", A_DMSTATUS, (32'd3 << ST_ANYRESUMEACK) | (32'd3 << ST_ANYHALTED),
               (32'd3 << ST_ANYRESUMEACK) | (32'd3 << ST_ANYHALTED));
    if (resume_pulses[3] != pulses) fail("resumereq with haltreq sent a resume");
    resume_harts("resume hart 3 at last", 3);
    end_case("resume_with_haltreq");
  endtask

  // ABSTRACT COMMANDS

  task automatic case_commands();
    logic [31:0] value;
    logic [31:0] command;
    int starts;
    begin_case();
    for (int i = 0; i < 8; i++) tb_progbuf[i] = 32'd0;
    for (int i = 0; i < 8; i++) write_progbuf(i, NOP);
    halt_harts("halt hart 2", 2);

    // GPR reads
    for (int n = 0; n < 32; n++) begin
      run_command($sformatf("read x%0d", n), 2, access_register(16'h1000 + n));
      expect_reg($sformatf("x%0d", n), A_DATA0, gpr_reset_value(2, n));
    end

    // GPR writes, x0 unchanged
    dmi_write(A_DATA0, 32'h1357_9bdf);
    dmi_write(A_DATA1, 32'h0246_8ace);
    run_command("write x7", 2, access_register(16'h1007, .write(1)));
    expect_reg("data1 kept", A_DATA1, 32'h0246_8ace);
    dmi_write(A_DATA0, 32'd0);
    run_command("read x7 back", 2, access_register(16'h1007));
    expect_reg("x7 written", A_DATA0, 32'h1357_9bdf);
    dmi_write(A_DATA0, gpr_reset_value(2, 7));
    run_command("restore x7", 2, access_register(16'h1007, .write(1)));
    dmi_write(A_DATA0, 32'hffff_ffff);
    run_command("write x0", 2, access_register(16'h1000, .write(1)));
    run_command("read x0", 2, access_register(16'h1000));
    expect_reg("x0", A_DATA0, 32'd0);

    // CSRs through ddata0
    run_command("read mhartid", 2, access_register(16'h0f14));
    expect_reg("mhartid", A_DATA0, 32'd2);
    dmi_write(A_DATA0, 32'h600d_cafe);
    run_command("write mscratch", 2, access_register(16'h0340, .write(1)));
    dmi_write(A_DATA0, 32'd0);
    run_command("read mscratch", 2, access_register(16'h0340));
    expect_reg("mscratch", A_DATA0, 32'h600d_cafe);

    // No transfer: size and regno are not checked
    run_command("nop command", 2, access_register(16'h1000, .transfer(0)));
    run_command("nop command size 3", 2, access_register(16'hc000, .transfer(0), .aarsize(3)));

    // postexec through both program lines
    starts = fetches_checked;
    run_command("postexec nops", 2, access_register(16'h1001, .postexec(1)));
    if (fetches_checked != starts + 2) fail("postexec over eight nops fetched no second line");
    write_progbuf(1, EBREAK);
    starts = fetches_checked;
    run_command("postexec ebreak", 2, access_register(16'h1001, .postexec(1)));
    if (fetches_checked != starts + 1) fail("a program ending in line 0 fetched again");
    write_progbuf(1, NOP);
    end_case("commands");
  endtask

  task automatic case_command_errors();
    logic [31:0] value;
    int starts;
    begin_case();
    starts = starts_seen;
    exp_start = 0;

    // Not supported
    dmi_write(A_COMMAND, 32'h0100_0000);
    expect_cmderr("cmdtype 1", 2);
    dmi_write(A_ABSTRACTCS, 32'h0000_0100);
    expect_cmderr("partial clear", 2);
    clear_cmderr();
    for (int size = 0; size < 8; size++) begin
      if (size == 2) continue;
      dmi_write(A_COMMAND, access_register(16'h1001, .aarsize(size)));
      expect_cmderr($sformatf("aarsize %0d", size), 2);
      clear_cmderr();
    end
    dmi_write(A_COMMAND, access_register(16'h1020));
    expect_cmderr("regno 0x1020", 2);
    clear_cmderr();
    dmi_write(A_COMMAND, access_register(16'hc000));
    expect_cmderr("regno 0xc000", 2);

    // A command is ignored while cmderr is set
    dmi_write(A_COMMAND, access_register(16'h1001));
    expect_cmderr("command with cmderr set", 2);
    clear_cmderr();
    expect_reg("command reads 0", A_COMMAND, 32'd0);

    // Halt/resume errors: running and nonexistent harts
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(9)));
    dmi_write(A_COMMAND, access_register(16'h1001));
    expect_cmderr("running hart", 4);
    clear_cmderr();
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(17)));
    dmi_write(A_COMMAND, access_register(16'h1001));
    expect_cmderr("nonexistent hart", 4);
    clear_cmderr();
    if (starts_seen != starts) fail("a refused command started");

    // Exceptions leave data0 alone
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(2)));
    dmi_write(A_DATA0, 32'h0bad_0bad);
    run_command("unimplemented CSR", 2, access_register(16'h0123), 3);
    expect_reg("data0 after exception", A_DATA0, 32'h0bad_0bad);
    clear_cmderr();
    run_command("write to mhartid", 2, access_register(16'h0f14, .write(1)), 3);
    clear_cmderr();
    write_progbuf(0, ILLEGAL);
    run_command("illegal in progbuf", 2, access_register(16'h1001, .postexec(1)), 3);
    clear_cmderr();

    // A jump out of the program area gets an error answer
    starts = fetch_errors_seen;
    write_progbuf(0, 32'h1000_006f);
    run_command("fetch outside", 2, access_register(16'h1001, .postexec(1)), 3);
    if (fetch_errors_seen != starts + 1) fail("no fetch error answer");
    clear_cmderr();

    // The first error stays
    write_progbuf(0, ILLEGAL);
    run_command("first error kept", 2, access_register(16'h1001, .postexec(1)), 3);
    dmi_write(A_COMMAND, 32'h0100_0000);
    expect_cmderr("second error", 3);
    clear_cmderr();
    write_progbuf(0, NOP);
    end_case("command_errors");
  endtask

  // One long command per access kind, each of which must set cmderr 1
  task automatic case_busy();
    logic [31:0] value, data1;
    int starts;
    begin_case();
    end_delay_fixed = 40;
    dmi_read(A_DATA1, data1);
    for (int kind = 0; kind < 10; kind++) begin
      dmi_write(A_DATA0, 32'h5555_0000 | 32'(kind));
      expect_command(2, access_register(16'h1003), 32'h5555_0000 | 32'(kind), data1);
      dmi_write(A_COMMAND, access_register(16'h1003));
      dmi_read(A_ABSTRACTCS, value);
      if (!value[12]) fail("busy not set in the cycle after the command");
      case (kind)
        0: dmi_write(A_COMMAND, access_register(16'h1004));
        1: begin
          dmi_read(A_DATA0, value);
          check32("data0 read while busy", value, 32'h5555_0001);
        end
        2: dmi_write(A_DATA1, 32'hffff_ffff);
        3: dmi_read(A_PROGBUF0 + 7'd3, value);
        4: dmi_write(A_PROGBUF0 + 7'd3, 32'hffff_ffff);
        5: dmi_write(A_ABSTRACTAUTO, 32'h0000_0003);
        6: dmi_write(A_ABSTRACTCS, 32'h0000_0700);
        7: dmi_read(A_DATA1, value);
        default: begin
          dmi_read(A_COMMAND, value);
          dmi_read(A_ABSTRACTAUTO, value);
          dmi_read(A_DMSTATUS, value);
        end
      endcase
      dmi_read(A_ABSTRACTCS, value);
      if (kind < 8 && value[10:8] != 3'd1) fail($sformatf("access kind %0d: cmderr %0d", kind, value[10:8]));
      if (kind >= 8 && value[10:8] != 3'd0) fail("reads of command or abstractauto set cmderr");

      // A clear during busy is refused too
      if (kind == 6) begin
        dmi_write(A_ABSTRACTCS, 32'h0000_0700);
        expect_cmderr("clear during busy", 1);
      end
      wait_idle($sformatf("busy kind %0d", kind));
      if (kind < 8) expect_cmderr("after busy", 1);
      expect_reg("data0 from the hart", A_DATA0, gpr_reset_value(2, 3));
      clear_cmderr();
    end
    expect_reg("data1 unchanged", A_DATA1, data1);
    expect_reg("progbuf3 unchanged", A_PROGBUF0 + 7'd3, tb_progbuf[3]);
    expect_reg("abstractauto unchanged", A_ABSTRACTAUTO, 32'd0);

    // autoexec while busy sets cmderr 1 and runs nothing
    dmi_write(A_ABSTRACTAUTO, 32'h0000_0001);
    starts = starts_seen;
    dmi_read(A_DATA0, value);
    expect_command(2, access_register(16'h1003), value, data1);
    dmi_write(A_COMMAND, access_register(16'h1003));
    dmi_read(A_DATA0, value);
    wait_idle("autoexec while busy");
    expect_cmderr("autoexec while busy", 1);
    if (starts_seen != starts + 1) fail("autoexec during busy started a command");
    dmi_write(A_ABSTRACTAUTO, 32'd0);
    clear_cmderr();
    end_delay_fixed = -1;
    end_case("busy");
  endtask

  task automatic case_abstractauto();
    logic [31:0] value, data1;
    int starts;
    begin_case();
    dmi_read(A_DATA1, data1);

    // Stream GPR reads with postincrement, one data0 read per register
    dmi_write(A_DATA0, 32'd0);
    dmi_write(A_ABSTRACTAUTO, 32'h0000_0001);
    expect_command(2, access_register(16'h1001, .postincrement(1)), 32'd0, data1);
    dmi_write(A_COMMAND, access_register(16'h1001, .postincrement(1)));
    wait_idle("stream read x1");
    for (int n = 2; n <= 12; n++) begin
      expect_command(2, access_register(16'h1000 + n, .postincrement(1)), gpr_reset_value(2, n - 1),
                     data1);
      dmi_read(A_DATA0, value);
      check32($sformatf("streamed x%0d", n - 1), value, gpr_reset_value(2, n - 1));
      wait_idle($sformatf("stream read x%0d", n));
    end
    dmi_write(A_ABSTRACTAUTO, 32'd0);
    expect_reg("streamed x12", A_DATA0, gpr_reset_value(2, 12));
    expect_cmderr("read stream", 0);

    // Stream GPR writes through data1's neighbour data0
    dmi_write(A_DATA0, 32'h7000_0000);
    expect_command(2, access_register(16'h1014, .write(1), .postincrement(1)), 32'h7000_0000, data1);
    dmi_write(A_COMMAND, access_register(16'h1014, .write(1), .postincrement(1)));
    wait_idle("stream write x20");
    dmi_write(A_ABSTRACTAUTO, 32'h0000_0001);
    for (int n = 21; n <= 25; n++) begin
      expect_command(2, access_register(16'h1000 + n, .write(1), .postincrement(1)),
                     32'h7000_0000 | 32'(n), data1);
      dmi_write(A_DATA0, 32'h7000_0000 | 32'(n));
      wait_idle($sformatf("stream write x%0d", n));
    end
    dmi_write(A_ABSTRACTAUTO, 32'd0);
    for (int n = 20; n <= 25; n++) begin
      run_command($sformatf("check x%0d", n), 2, access_register(16'h1000 + n));
      expect_reg($sformatf("streamed x%0d", n), A_DATA0, 32'h7000_0000 | ((n == 20) ? 0 : 32'(n)));
    end

    // data1 and a progbuf word as triggers
    dmi_write(A_DATA1, 32'h1111_2222);
    dmi_write(A_ABSTRACTAUTO, 32'h0008_0002);
    dmi_read(A_DATA0, value);
    expect_command(2, access_register(16'h1000, .transfer(0), .postexec(1)), value, 32'h1111_2222);
    dmi_write(A_COMMAND, access_register(16'h1000, .transfer(0), .postexec(1)));
    wait_idle("postexec nop");
    starts = starts_seen;
    expect_command(2, access_register(16'h1000, .transfer(0), .postexec(1)), value, 32'h1111_2222);
    dmi_write(A_DATA1, 32'h1111_2222);
    wait_idle("data1 trigger");
    tb_progbuf[3] = EBREAK;
    expect_command(2, access_register(16'h1000, .transfer(0), .postexec(1)), value, 32'h1111_2222);
    dmi_write(A_PROGBUF0 + 7'd3, EBREAK);
    wait_idle("progbuf3 trigger");
    expect_command(2, access_register(16'h1000, .transfer(0), .postexec(1)), value, 32'h1111_2222);
    dmi_read(A_PROGBUF0 + 7'd3, value);
    wait_idle("progbuf3 read trigger");
    dmi_read(A_PROGBUF0 + 7'd2, value);
    tick(8);
    if (starts_seen != starts + 3) fail($sformatf("%0d autoexec starts, expected 3", starts_seen - starts));
    dmi_write(A_ABSTRACTAUTO, 32'd0);
    write_progbuf(3, NOP);

    // Nothing runs while cmderr is set
    dmi_write(A_ABSTRACTAUTO, 32'h0000_0001);
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(9)));
    exp_start = 0;
    dmi_read(A_DATA0, value);
    expect_cmderr("autoexec on a running hart", 4);
    dmi_read(A_DATA0, value);
    dmi_write(A_DATA0, value);
    expect_cmderr("autoexec with cmderr set", 4);
    clear_cmderr();
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(2)));

    // No postincrement after an exception
    dmi_write(A_ABSTRACTAUTO, 32'd0);
    run_command("postincrement exception", 2, access_register(16'h0123, .postincrement(1)), 3);
    clear_cmderr();
    dmi_read(A_DATA0, value);
    dmi_write(A_ABSTRACTAUTO, 32'h0000_0001);
    expect_command(2, access_register(16'h0123, .postincrement(1)), value, 32'h1111_2222);
    dmi_read(A_DATA0, value);
    wait_idle("rerun after exception");
    expect_cmderr("rerun after exception", 3);
    clear_cmderr();
    dmi_write(A_ABSTRACTAUTO, 32'd0);
    end_case("abstractauto");
  endtask

  task automatic case_command_after_resume();
    logic [31:0] value;
    int starts;
    begin_case();
    halt_harts("halt hart 6", 6);
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(6)));
    dmi_read(A_DATA0, value);
    expect_command(6, access_register(16'h1005), value, 32'h1111_2222);
    dmi_write(A_COMMAND, access_register(16'h1005));
    wait_idle("command on a freshly halted hart");
    expect_reg("x5 of hart 6", A_DATA0, gpr_reset_value(6, 5));
    starts = starts_seen;
    dmi_write(A_DMCONTROL, dmcontrol(.resumereq(1), .hartsel(6)));
    dmi_write(A_COMMAND, access_register(16'h1005));
    expect_cmderr("command while resuming", 4);
    wait_status("resume hart 6", ST_ALLRESUMEACK, 1);
    if (starts_seen != starts) fail("a command for a resuming hart started");
    clear_cmderr();
    end_case("command_after_resume");
  endtask

  // DMACTIVE

  task automatic case_deactivate_command();
    logic [31:0] value;
    int aborts, write_cycle, inactive_cycle, dones;
    begin_case();
    halt_harts("halt hart 5", 5);
    write_progbuf(0, LOOP);
    dmi_write(A_DATA0, 32'h4444_0000);
    expect_command(5, access_register(16'h1001, .transfer(0), .postexec(1)), 32'h4444_0000,
                   32'h1111_2222);
    dmi_write(A_COMMAND, access_register(16'h1001, .transfer(0), .postexec(1)));
    tick(30);
    aborts = aborts_seen;
    dones = dones_sent;
    end_delay_fixed = 24;
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(5), .dmactive(0)));
    write_cycle = access_cycle;

    // A stray done and fetch from other harts of tile 1 must not end the command
    stray_done[4] = 1'b1;
    stray_fetch[6] = 1'b1;
    inactive_cycle = -1;
    for (int n = 0; n < 80 && inactive_cycle < 0; n++) begin
      dmi_read(A_DMCONTROL, value);
      if (!value[0]) inactive_cycle = access_cycle;
    end
    if (aborts_seen != aborts + 1) fail("no abort reached the hart");
    if (dones_sent != dones + 1) fail("the aborted hart sent no done");
    if (inactive_cycle < 0) fail("dmactive never read 0");
    else if (inactive_cycle < last_done_cycle + 3)
      fail($sformatf("dmactive read 0 at %0d, the done left the hart at %0d", inactive_cycle,
                     last_done_cycle));
    else if (inactive_cycle > last_done_cycle + 6) fail("dmactive stayed 1 long after the done");
    end_delay_fixed = -1;
    exp_start = 0;
    for (int i = 0; i < 8; i++) tb_progbuf[i] = 32'd0;

    // Registers reset, havereset kept
    expect_reg("data0 reset", A_DATA0, 32'd0);
    expect_reg("progbuf0 reset", A_PROGBUF0, 32'd0);
    expect_reg("abstractcs reset", A_ABSTRACTCS, ABSTRACTCS_RESET);
    activate();
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(5)));
    expect_reg("hart 5 halted again", A_DMSTATUS, 32'd3 << ST_ANYHALTED,
               (32'd3 << ST_ANYHALTED) | (32'd3 << ST_ANYHAVERESET));
    resume_harts("resume hart 5", 5);
    for (int i = 0; i < 8; i++) write_progbuf(i, NOP);
    end_case("deactivate_command");
  endtask

  task automatic case_deactivate_bus();
    logic [31:0] value;
    int inactive_cycle, response_cycle;
    begin_case();
    sba_rsp_fixed = 30;
    dmi_write(A_SBCS, (32'd1 << 20) | (32'd2 << 17));
    dmi_write(A_SBADDRESS0, 32'h2000_0040);
    dmi_write(A_DMCONTROL, dmcontrol(.dmactive(0)));
    inactive_cycle = -1;
    response_cycle = sba_last_response;
    for (int n = 0; n < 80 && inactive_cycle < 0; n++) begin
      dmi_read(A_DMCONTROL, value);
      if (!value[0]) inactive_cycle = access_cycle;
    end
    if (sba_last_response == response_cycle) response_cycle = -1;
    else response_cycle = sba_last_response;
    if (inactive_cycle < 0) fail("dmactive never read 0");
    else if (response_cycle < 0 || inactive_cycle <= response_cycle)
      fail("dmactive read 0 before the bus response");
    expect_reg("sbdata0 dropped", A_SBDATA0, 32'd0);
    expect_reg("sbcs reset", A_SBCS, SBCS_RESET);
    sba_rsp_fixed = -1;
    activate();
    end_case("deactivate_bus");
  endtask

  // DEBUG RESET

  // Polls dmstatus until ndmresetpending falls and checks the sequence seen at the tiles
  task automatic watch_reset(input string what, input int write_cycle, input int min_hold);
    logic [31:0] value;
    int last_pending, n;
    last_pending = -1;
    n = 0;
    do begin
      dmi_read(A_DMSTATUS, value);
      if (value[ST_NDMRESETPENDING]) begin
        last_pending = access_cycle;
        if (!value[ST_ALLUNAVAIL] || value[ST_ANYHALTED] || value[ST_ANYRUNNING])
          fail($sformatf("%s: harts not unavailable during the reset (%08h)", what, value));
      end
      n++;
    end while (value[ST_NDMRESETPENDING] && n < 2000);
    if (value[ST_NDMRESETPENDING]) fail({what, ": ndmresetpending never fell"});
    if (stop_rise <= write_cycle || reset_rise <= stop_rise || reset_fall <= reset_rise)
      fail($sformatf("%s: stop %0d, reset %0d to %0d after the write at %0d", what, stop_rise,
                     reset_rise, reset_fall, write_cycle));
    if (stop_fall != reset_fall) fail($sformatf("%s: stop fell at %0d, reset at %0d", what, stop_fall, reset_fall));
    if (reset_fall - reset_rise < min_hold)
      fail($sformatf("%s: harts held in reset %0d cycles", what, reset_fall - reset_rise));
    if (last_pending != reset_fall)
      fail($sformatf("%s: ndmresetpending last read 1 at %0d, release reached the harts at %0d", what,
                     last_pending, reset_fall));
    expect_reg({what, " havereset"}, A_DMSTATUS, 32'd3 << ST_ANYHAVERESET,
               (32'd3 << ST_ANYHAVERESET) | (32'd3 << ST_ANYUNAVAIL));
  endtask

  task automatic case_ndmreset_pulse();
    logic [31:0] value;
    int write_cycle, invals, resets;
    begin_case();
    halt_harts("halt harts 0 to 3", 0, 16'h000f);
    dmi_write(A_DMCONTROL, dmcontrol(.hasel(1)));
    dmi_write(A_HAWINDOW, 32'h0000_ffff);
    dmi_write(A_DMCONTROL, dmcontrol(.hasel(1), .ackhavereset(1)));
    invals = invals_in_sequence;
    resets = resets_seen[0];
    stop_delay_max = 60;
    dmi_write(A_DMCONTROL, dmcontrol(.hasel(1), .ndmreset(1)));
    write_cycle = access_cycle;
    dmi_write(A_DMCONTROL, dmcontrol(.hasel(1)));
    dmi_read(A_DMSTATUS, value);
    if (!value[ST_NDMRESETPENDING] || !value[ST_ALLUNAVAIL])
      fail($sformatf("dmstatus %08h right after ndmreset", value));
    watch_reset("pulse", write_cycle, RESET_CYCLES);
    if (invals_in_sequence == invals) fail("no cache invalidation during the reset");
    for (int h = 0; h < NH; h++) if (resets_seen[h] != resets + 1) fail($sformatf("hart %0d not reset", h));
    wait_status("running after reset", ST_ALLRUNNING, 1);

    // havereset survives dmactive
    dmi_write(A_DMCONTROL, dmcontrol(.dmactive(0)));
    activate();
    for (int i = 0; i < 8; i++) tb_progbuf[i] = 32'd0;
    for (int i = 0; i < 8; i++) write_progbuf(i, NOP);
    dmi_write(A_HAWINDOW, 32'h0000_ffff);
    dmi_write(A_DMCONTROL, dmcontrol(.hasel(1)));
    expect_reg("havereset kept over dmactive", A_DMSTATUS, 32'd3 << ST_ANYHAVERESET,
               32'd3 << ST_ANYHAVERESET);
    dmi_write(A_DMCONTROL, dmcontrol(.hasel(1), .ackhavereset(1)));
    stop_delay_max = 20;
    end_case("ndmreset_pulse");
  endtask

  task automatic case_ndmreset_held();
    logic [31:0] value;
    int write_cycle, starts, pulses, rise, release_cycle;
    begin_case();
    dmi_write(A_DMCONTROL, dmcontrol(.hasel(1), .ndmreset(1)));
    write_cycle = access_cycle;
    tick(60);
    if (!t_hart_reset) fail("harts not held in reset");
    rise = reset_rise;
    pulses = resume_pulses[2];
    starts = starts_seen;
    exp_start = 0;
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(2), .ndmreset(1)));
    dmi_write(A_COMMAND, access_register(16'h1001));
    expect_cmderr("command for an unavailable hart", 4);
    clear_cmderr();
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(2), .resumereq(1), .ndmreset(1)));
    tick(60);
    if (!t_hart_reset || reset_rise != rise) fail("a second ndmreset write restarted the sequence");
    if (resume_pulses[2] != pulses) fail("resumereq reached an unavailable hart");
    if (starts_seen != starts) fail("a command reached an unavailable hart");
    dmi_write(A_DMCONTROL, dmcontrol(.hasel(1)));
    release_cycle = access_cycle;
    watch_reset("held", write_cycle, 100);
    if (reset_fall != release_cycle + 3) fail($sformatf("release at %0d after ndmreset 0 at %0d", reset_fall, release_cycle));
    dmi_write(A_DMCONTROL, dmcontrol(.hasel(1), .ackhavereset(1)));
    wait_status("running after held reset", ST_ALLRUNNING, 1);
    end_case("ndmreset_held");
  endtask

  task automatic case_ndmreset_command();
    logic [31:0] value;
    int write_cycle, busy_fall;
    begin_case();
    dmi_write(A_DMCONTROL, dmcontrol());
    halt_harts("halt hart 10", 10);
    write_progbuf(0, LOOP);
    dmi_write(A_DATA0, 32'h3333_0000);
    dmi_read(A_DATA1, value);
    expect_command(10, access_register(16'h1001, .transfer(0), .postexec(1)), 32'h3333_0000, value);
    dmi_write(A_COMMAND, access_register(16'h1001, .transfer(0), .postexec(1)));
    tick(20);
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(10), .ndmreset(1)));
    write_cycle = access_cycle;
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(10)));
    busy_fall = -1;
    for (int n = 0; n < 200 && busy_fall < 0; n++) begin
      dmi_read(A_ABSTRACTCS, value);
      if (!value[12]) busy_fall = cyc;
    end
    if (busy_fall < 0) fail("busy never fell");
    else if (reset_rise > write_cycle && reset_rise < busy_fall) fail("busy still up when the harts were reset");
    expect_cmderr("stopped command", 4);
    expect_reg("data0 after stop", A_DATA0, 32'h3333_0000);
    exp_start = 0;
    clear_cmderr();
    watch_reset("command", write_cycle, RESET_CYCLES);
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(10), .ackhavereset(1)));
    write_progbuf(0, NOP);
    end_case("ndmreset_command");
  endtask

  // A command accepted in one cycle meets ndmreset 1 or dmactive 0 in the next,
  // before its start has left the module. The start is dropped, nothing reaches
  // the hart, and busy falls at once.
  task automatic case_command_cancel();
    logic [31:0] value;
    int starts, aborts, cancels, command_cycle, write_cycle, inactive_cycle;
    begin_case();
    dmi_write(A_DMCONTROL, dmcontrol());
    halt_harts("halt hart 9", 9);
    dmi_write(A_DATA0, 32'h5555_0009);
    exp_start = 0;

    // Debug reset
    starts = starts_seen;
    aborts = aborts_seen;
    cancels = cancels_seen;
    dmi_write(A_COMMAND, access_register(16'h1003));
    command_cycle = access_cycle;
    dmi_write(A_DMCONTROL, dmcontrol(.haltreq(1), .hartsel(9), .ndmreset(1)));
    write_cycle = access_cycle;
    dmi_write(A_DMCONTROL, dmcontrol(.haltreq(1), .hartsel(9)));
    if (write_cycle != command_cycle + 1) fail("ndmreset did not follow the command by one cycle");
    dmi_read(A_ABSTRACTCS, value);
    if (value[12]) fail($sformatf("busy still up after the cancel (abstractcs %08h)", value));
    if (cancels_seen != cancels + 1) fail("the command was not cancelled by the debug reset");
    expect_cmderr("command cancelled by the debug reset", 4);
    expect_reg("data0 after the cancel", A_DATA0, 32'h5555_0009);
    clear_cmderr();
    watch_reset("cancel", write_cycle, RESET_CYCLES);
    if (starts_seen != starts) fail("a cancelled command started after the debug reset");
    if (aborts_seen != aborts) fail("a cancelled command sent an abort");
    wait_status("hart 9 halted again after the reset", ST_ALLHALTED, 1);
    dmi_write(A_HAWINDOW, 32'h0000_ffff);
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(9), .hasel(1), .ackhavereset(1)));

    // Deactivation
    cancels = cancels_seen;
    dmi_write(A_COMMAND, access_register(16'h1003));
    command_cycle = access_cycle;
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(9), .dmactive(0)));
    write_cycle = access_cycle;
    if (write_cycle != command_cycle + 1) fail("dmactive 0 did not follow the command by one cycle");
    inactive_cycle = -1;
    for (int n = 0; n < 20 && inactive_cycle < 0; n++) begin
      dmi_read(A_DMCONTROL, value);
      if (!value[0]) inactive_cycle = access_cycle;
    end
    if (inactive_cycle < 0) fail("dmactive never read 0");
    else if (inactive_cycle > write_cycle + 2)
      fail($sformatf("dmactive read 0 at %0d after the write at %0d", inactive_cycle, write_cycle));
    if (cancels_seen != cancels + 1) fail("the command was not cancelled by the deactivation");
    tick(20);
    if (starts_seen != starts) fail("a command started after the deactivation");
    if (aborts_seen != aborts) fail("a cancelled command sent an abort");
    for (int i = 0; i < 8; i++) tb_progbuf[i] = 32'd0;
    activate();
    expect_reg("abstractcs after the deactivation", A_ABSTRACTCS, ABSTRACTCS_RESET);
    expect_reg("hart 9 still halted", A_HALTSUM0, 32'h0000_0200);
    for (int i = 0; i < 8; i++) write_progbuf(i, NOP);
    resume_harts("resume hart 9", 9);
    end_case("command_cancel");
  endtask

  task automatic case_halt_on_reset();
    logic [31:0] value;
    int write_cycle;
    begin_case();
    dmi_write(A_HAWINDOW, 32'h0000_8108);
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(16), .hasel(1), .setrh(1)));
    tick(2);
    if (m_dbg_reset_halt !== 16'h8108) fail($sformatf("halt-on-reset flags %04h", m_dbg_reset_halt));
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(8), .clrrh(1)));
    tick(2);
    if (m_dbg_reset_halt !== 16'h8008) fail($sformatf("flags %04h after clearing hart 8", m_dbg_reset_halt));
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(8), .setrh(1), .clrrh(1)));
    tick(2);
    if (m_dbg_reset_halt !== 16'h8108) fail("set and clear together did not set");
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(8), .clrrh(1)));

    dmi_write(A_DMCONTROL, dmcontrol(.ndmreset(1)));
    write_cycle = access_cycle;
    dmi_write(A_DMCONTROL, dmcontrol());
    watch_reset("halt on reset", write_cycle, RESET_CYCLES);
    tick(10);
    expect_reg("halted by reset", A_HALTSUM0, 32'h0000_8008);
    if (m_dbg_reset_halt !== 16'h8008) fail("flags lost in the reset");
    dmi_write(A_HAWINDOW, 32'h0000_ffff);
    dmi_write(A_DMCONTROL, dmcontrol(.hasel(1), .clrrh(1), .ackhavereset(1)));
    tick(2);
    if (m_dbg_reset_halt !== 16'h0000) fail("flags not cleared");
    dmi_write(A_HAWINDOW, 32'h0000_8008);
    resume_harts("resume after halt on reset", 3, 16'h8008);
    dmi_write(A_DMCONTROL, dmcontrol());
    end_case("halt_on_reset");
  endtask

  // SYSTEM BUS ACCESS

  function automatic logic [31:0] sbcs_value(input int access, input bit autoincrement = 0,
                                             input bit readonaddr = 0, input bit readondata = 0);
    return (32'(readonaddr) << 20) | (32'(access) << 17) | (32'(autoincrement) << 16) |
        (32'(readondata) << 15);
  endfunction

  task automatic expect_sberror(input string what, input int code);
    expect_reg({what, " sberror"}, A_SBCS, 32'(code) << 12, 32'h0000_7000);
  endtask

  task automatic case_sb_errors();
    logic [31:0] value;
    int writes, reads;
    begin_case();
    writes = sba_writes;
    reads = sba_reads;

    // Sizes not supported
    for (int access = 3; access < 8; access++) begin
      dmi_write(A_SBCS, sbcs_value(access));
      dmi_write(A_SBADDRESS0, 32'h2000_0100);
      dmi_write(A_SBDATA0, 32'h1);
      expect_sberror($sformatf("sbaccess %0d", access), 4);
      dmi_write(A_SBCS, sbcs_value(2) | (32'h3 << 12));
      expect_sberror("partial clear", 4);
      dmi_write(A_SBCS, sbcs_value(2) | (32'h4 << 12));
      expect_sberror("clear", 0);
    end

    // Alignment
    dmi_write(A_SBCS, sbcs_value(1));
    dmi_write(A_SBADDRESS0, 32'h2000_0101);
    dmi_write(A_SBDATA0, 32'h1);
    expect_sberror("halfword at an odd address", 3);
    dmi_write(A_SBCS, sbcs_value(2) | (32'h7 << 12));
    dmi_write(A_SBADDRESS0, 32'h2000_0102);
    dmi_write(A_SBDATA0, 32'h1);
    expect_sberror("word at offset 2", 3);

    // No access while sberror is set
    dmi_write(A_SBCS, sbcs_value(2, 0, 1));
    dmi_write(A_SBADDRESS0, 32'h2000_0104);
    dmi_write(A_SBDATA0, 32'h1);
    tick(10);
    expect_sberror("blocked", 3);
    expect_reg("blocked address stored", A_SBADDRESS0, 32'h2000_0104);
    if (sba_writes != writes || sba_reads != reads) fail("an access started with an error pending");
    dmi_write(A_SBCS, sbcs_value(2, 0, 1) | (32'h7 << 12));
    dmi_write(A_SBADDRESS0, 32'h2000_0106);
    expect_sberror("read at offset 2", 3);
    dmi_write(A_SBCS, sbcs_value(2) | (32'h7 << 12));

    // Error responses: no increment, sbdata0 kept
    dmi_write(A_SBADDRESS0, 32'h2000_0108);
    dmi_write(A_SBDATA0, 32'h2222_3333);
    wait_sb_idle("okay write");
    dmi_write(A_SBCS, sbcs_value(2, 1, 1));
    dmi_write(A_SBADDRESS0, 32'hf000_0010);
    wait_sb_idle("decerr read");
    expect_sberror("DECERR", 2);
    expect_reg("no increment after DECERR", A_SBADDRESS0, 32'hf000_0010);
    expect_reg("sbdata0 after DECERR", A_SBDATA0, 32'h2222_3333);
    dmi_write(A_SBCS, sbcs_value(2, 1) | (32'h7 << 12));
    dmi_write(A_SBADDRESS0, 32'he000_0020);
    dmi_write(A_SBDATA0, 32'h4444_5555);
    wait_sb_idle("slverr write");
    expect_sberror("SLVERR", 7);
    expect_reg("no increment after SLVERR", A_SBADDRESS0, 32'he000_0020);
    dmi_write(A_SBCS, sbcs_value(1, 1, 1) | (32'h7 << 12));
    dmi_write(A_SBADDRESS0, 32'he000_0022);
    wait_sb_idle("slverr read");
    expect_sberror("SLVERR read", 7);
    dmi_write(A_SBCS, sbcs_value(2) | (32'h7 << 12));
    expect_reg("sbcs clean", A_SBCS, SBCS_RESET);
    end_case("sb_errors");
  endtask

  task automatic case_sb_busyerror();
    logic [31:0] value;
    int writes;
    begin_case();
    sba_rsp_fixed = 20;
    dmi_write(A_SBCS, sbcs_value(2));
    dmi_write(A_SBADDRESS0, 32'h2000_0200);
    writes = sba_writes;
    dmi_write(A_SBDATA0, 32'h0101_0101);
    expect_reg("sbbusy", A_SBCS, 32'd1 << 21, 32'd3 << 21);
    dmi_write(A_SBDATA0, 32'h0202_0202);
    expect_reg("sbbusyerror after a write", A_SBCS, 32'd3 << 21, 32'd3 << 21);
    dmi_write(A_SBADDRESS0, 32'h2000_0300);
    dmi_read(A_SBDATA0, value);
    check32("sbdata0 read while busy", value, 32'h0101_0101);
    wait_sb_idle("busy write");
    expect_reg("address kept", A_SBADDRESS0, 32'h2000_0200);
    expect_reg("data kept", A_SBDATA0, 32'h0101_0101);
    if (sba_writes != writes + 1) fail("a refused write reached the bus");

    // sbbusyerror blocks further accesses until cleared
    dmi_write(A_SBDATA0, 32'h0303_0303);
    tick(30);
    if (sba_writes != writes + 1) fail("an access started with sbbusyerror set");
    dmi_write(A_SBCS, sbcs_value(2) | (32'd1 << 22));
    expect_reg("sbbusyerror cleared", A_SBCS, SBCS_RESET);
    dmi_write(A_SBDATA0, 32'h0404_0404);
    wait_sb_idle("write after clear");
    if (sba_writes != writes + 2) fail("no access after clearing sbbusyerror");

    // A read of sbdata0 during a read also sets it
    dmi_write(A_SBCS, sbcs_value(2, 0, 1, 1));
    dmi_write(A_SBADDRESS0, 32'h2000_0200);
    dmi_read(A_SBDATA0, value);
    expect_reg("sbbusyerror after a read", A_SBCS, 32'd1 << 22, 32'd1 << 22);
    wait_sb_idle("read after busy read");
    expect_reg("read data", A_SBDATA0, 32'h0404_0404);
    dmi_write(A_SBCS, sbcs_value(2) | (32'd1 << 22));
    sba_rsp_fixed = -1;
    end_case("sb_busyerror");
  endtask

  task automatic case_sb_streams();
    logic [31:0] value, base, expected;
    logic [31:0] written[20];
    int bytes;
    begin_case();
    for (int access = 0; access < 3; access++) begin
      bytes = 1 << access;
      base = 32'h3000_0000 + 32'(access) * 32'h100 + 32'(bytes) * 3;

      // Write stream with autoincrement
      dmi_write(A_SBCS, sbcs_value(access, 1));
      dmi_write(A_SBADDRESS0, base);
      for (int i = 0; i < 20; i++) begin
        written[i] = $urandom();
        dmi_write(A_SBDATA0, written[i]);
        wait_sb_idle("stream write");
      end
      expect_reg("address after write stream", A_SBADDRESS0, base + 32'(20 * bytes));
      for (int i = 0; i < 20; i++) begin
        for (int b = 0; b < bytes; b++) begin
          if (memory_byte(base + 32'(i * bytes + b)) !== written[i][8*b+:8])
            fail($sformatf("size %0d element %0d byte %0d not in memory", bytes, i, b));
        end
      end

      // Read stream started by the address and continued by each data read
      dmi_write(A_SBCS, sbcs_value(access, 1, 1, 1));
      dmi_write(A_SBADDRESS0, base);
      wait_sb_idle("first stream read");
      for (int i = 0; i < 20; i++) begin
        expected = (bytes == 4) ? written[i] : (written[i] & ((32'd1 << (8 * bytes)) - 1));
        dmi_read(A_SBDATA0, value);
        check32($sformatf("size %0d element %0d", bytes, i), value, expected);
        wait_sb_idle("stream read");
      end
      expect_reg("address after read stream", A_SBADDRESS0, base + 32'(21 * bytes));

      // Read of memory never written, every lane of the beat
      dmi_write(A_SBCS, sbcs_value(access, 1, 1));
      dmi_write(A_SBADDRESS0, 32'h3800_0000);
      for (int i = 0; i < 16 / bytes; i++) begin
        wait_sb_idle("lane read");
        expected = 0;
        for (int b = 0; b < bytes; b++)
          expected[8*b+:8] = memory_byte(32'h3800_0000 + 32'(i * bytes + b));
        dmi_read(A_SBDATA0, value);
        check32($sformatf("size %0d lane %0d", bytes, i), value, expected);
        dmi_write(A_SBADDRESS0, 32'h3800_0000 + 32'((i + 1) * bytes));
      end
      wait_sb_idle("last lane read");
    end
    dmi_write(A_SBCS, sbcs_value(2));
    expect_reg("sbcs after streams", A_SBCS, SBCS_RESET);
    end_case("sb_streams");
  endtask

  task automatic case_cache_inval();
    int invals;
    begin_case();
    halt_harts("halt hart 12", 12);
    invals = invals_seen;
    dmi_write(A_SBCS, sbcs_value(2));
    dmi_write(A_SBADDRESS0, 32'h2000_0400);
    dmi_write(A_SBDATA0, 32'h0000_0013);
    wait_sb_idle("patch write");
    resume_harts("resume after patch", 12);
    if (invals_seen == invals) fail("no invalidation before the resume");

    // A resume right behind the write, while it is still on the bus
    halt_harts("halt hart 12 again", 12);
    sba_rsp_fixed = 10;
    dmi_write(A_SBDATA0, 32'h0000_0073);
    dmi_write(A_DMCONTROL, dmcontrol(.resumereq(1), .hartsel(12)));
    wait_sb_idle("write behind the resume");
    wait_status("resume behind the write", ST_ALLRESUMEACK, 1);
    halt_harts("halt hart 12 a third time", 12);
    resume_harts("resume after the late write", 12);
    sba_rsp_fixed = -1;
    end_case("cache_inval");
  endtask

  task automatic case_cluster_reset();
    logic [31:0] value;
    begin_case();
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(1), .setrh(1)));
    dmi_write(A_DMCONTROL, dmcontrol(.hartsel(2), .haltreq(1)));
    dmi_write(A_DATA0, 32'h9999_9999);
    tick(4);
    cluster_reset();
    if (m_dbg_reset_halt !== 16'h0000 || m_dbg_halt_req !== 16'h0000)
      fail("flags or requests survived the cluster reset");
    expect_reg("dmcontrol after cluster reset", A_DMCONTROL, 32'd0);
    activate();
    expect_reg("data0 after cluster reset", A_DATA0, 32'd0);
    dmi_write(A_HAWINDOW, 32'h0000_ffff);
    dmi_write(A_DMCONTROL, dmcontrol(.hasel(1)));
    expect_reg("havereset after cluster reset", A_DMSTATUS, 32'd3 << ST_ANYHAVERESET,
               32'd3 << ST_ANYHAVERESET);
    end_case("cluster_reset");
  endtask
