`include "tri_defs.vh"

module tb_tile_dbg;

  localparam int CPT = `TRI_CORES_PER_TILE;
  localparam int LW = `TRI_LINE_W;
  localparam int CYCLES = 40000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int cyc = 0;
  int errors = 0;
  int cases_passed = 0;
  int cases_failed = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 40) $display("ERROR %0d @%0d: %s", errors, cyc, msg);
  endtask

  // LINK FROM THE SYSTEM NODE
  logic [CPT-1:0] s_halt_req = '0, s_resume_req = '0, s_reset_halt = '0;
  logic s_stop = 1'b0, s_hart_reset = 1'b0, s_cache_inval = 1'b0;
  logic s_cmd_start = 1'b0, s_cmd_abort = 1'b0, s_fetch_valid = 1'b0, s_fetch_err = 1'b0;
  logic [1:0] s_cmd_core = '0, s_fetch_core = '0;
  logic [31:0] s_cmd_data0 = '0, s_cmd_data1 = '0;
  logic [LW-1:0] s_fetch_data = '0;

  // CORE SIDE
  logic [CPT-1:0] c_halted = '0, c_running = '0, c_stopped = '0, c_resume_ack = '0;
  logic [CPT-1:0] c_fetch_valid = '0, c_done_valid = '0, c_done_exception = '0;
  logic [CPT*27-1:0] c_fetch_addr = '0;
  logic [CPT*32-1:0] c_done_data0 = '0, c_done_data1 = '0;

  // OUTPUTS
  logic [CPT-1:0] m_halted, m_running, m_stopped, m_resume_ack;
  logic m_fetch_valid, m_done_valid, m_done_exception;
  logic [1:0] m_fetch_core, m_done_core;
  logic [26:0] m_fetch_addr;
  logic [31:0] m_done_data0, m_done_data1;
  logic core_rst_n, cache_inval, core_stop, core_fetch_rsp_err;
  logic [CPT-1:0] core_halt_req, core_resume_req, core_reset_halt;
  logic [CPT-1:0] core_cmd_start, core_cmd_abort, core_fetch_rsp_valid;
  logic [31:0] core_cmd_data0, core_cmd_data1;
  logic [LW-1:0] core_fetch_rsp_data;

  tri_tile_dbg dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_dbg_halt_req      (s_halt_req),
      .s_dbg_resume_req    (s_resume_req),
      .s_dbg_reset_halt    (s_reset_halt),
      .s_dbg_stop          (s_stop),
      .s_dbg_hart_reset    (s_hart_reset),
      .s_dbg_cache_inval   (s_cache_inval),
      .s_dbg_cmd_start     (s_cmd_start),
      .s_dbg_cmd_abort     (s_cmd_abort),
      .s_dbg_cmd_core      (s_cmd_core),
      .s_dbg_cmd_data0     (s_cmd_data0),
      .s_dbg_cmd_data1     (s_cmd_data1),
      .s_dbg_fetch_valid   (s_fetch_valid),
      .s_dbg_fetch_core    (s_fetch_core),
      .s_dbg_fetch_err     (s_fetch_err),
      .s_dbg_fetch_data    (s_fetch_data),
      .m_dbg_halted        (m_halted),
      .m_dbg_running       (m_running),
      .m_dbg_stopped       (m_stopped),
      .m_dbg_resume_ack    (m_resume_ack),
      .m_dbg_fetch_valid   (m_fetch_valid),
      .m_dbg_fetch_core    (m_fetch_core),
      .m_dbg_fetch_addr    (m_fetch_addr),
      .m_dbg_done_valid    (m_done_valid),
      .m_dbg_done_core     (m_done_core),
      .m_dbg_done_exception(m_done_exception),
      .m_dbg_done_data0    (m_done_data0),
      .m_dbg_done_data1    (m_done_data1),
      .core_rst_n          (core_rst_n),
      .cache_inval         (cache_inval),
      .core_halt_req       (core_halt_req),
      .core_resume_req     (core_resume_req),
      .core_reset_halt     (core_reset_halt),
      .core_stop           (core_stop),
      .core_cmd_start      (core_cmd_start),
      .core_cmd_abort      (core_cmd_abort),
      .core_cmd_data0      (core_cmd_data0),
      .core_cmd_data1      (core_cmd_data1),
      .core_fetch_rsp_valid(core_fetch_rsp_valid),
      .core_fetch_rsp_err  (core_fetch_rsp_err),
      .core_fetch_rsp_data (core_fetch_rsp_data),
      .core_halted         (c_halted),
      .core_running        (c_running),
      .core_stopped        (c_stopped),
      .core_resume_ack     (c_resume_ack),
      .core_fetch_valid    (c_fetch_valid),
      .core_fetch_addr     (c_fetch_addr),
      .core_done_valid     (c_done_valid),
      .core_done_exception (c_done_exception),
      .core_done_data0     (c_done_data0),
      .core_done_data1     (c_done_data1)
  );

  // EXPECTED OUTPUTS
  // One register each way. A payload is checked only with its valid bit, since that is the
  // only time the cores and tri_dbg read it.
  logic [CPT-1:0] e_halt_req, e_resume_req, e_reset_halt, e_cmd_start, e_cmd_abort, e_rsp_valid;
  logic e_stop, e_hart_reset, e_cache_inval, e_rsp_err;
  logic [31:0] e_cmd_data0, e_cmd_data1;
  logic [LW-1:0] e_rsp_data;
  logic [CPT-1:0] e_halted, e_running, e_stopped, e_resume_ack;
  logic e_fetch_valid, e_done_valid, e_done_exception;
  logic [1:0] e_fetch_core, e_done_core;
  logic [26:0] e_fetch_addr;
  logic [31:0] e_done_data0, e_done_data1;

  function automatic int one_index(logic [CPT-1:0] bits);
    for (int c = 0; c < CPT; c++) if (bits[c]) return c;
    return 0;
  endfunction

  always @(posedge clk) begin
    int f, d;
    f = one_index(c_fetch_valid);
    d = one_index(c_done_valid);
    if (!rst_n) begin
      e_halt_req    <= '0;
      e_resume_req  <= '0;
      e_reset_halt  <= '0;
      e_stop        <= 1'b0;
      e_hart_reset  <= 1'b0;
      e_cache_inval <= 1'b0;
      e_cmd_start   <= '0;
      e_cmd_abort   <= '0;
      e_rsp_valid   <= '0;
      e_halted      <= '0;
      e_running     <= '0;
      e_stopped     <= '0;
      e_resume_ack  <= '0;
      e_fetch_valid <= 1'b0;
      e_done_valid  <= 1'b0;
    end else begin
      e_halt_req    <= s_halt_req;
      e_resume_req  <= s_resume_req;
      e_reset_halt  <= s_reset_halt;
      e_stop        <= s_stop;
      e_hart_reset  <= s_hart_reset;
      e_cache_inval <= s_cache_inval;
      e_cmd_start   <= s_cmd_start ? CPT'(1) << s_cmd_core : '0;
      e_cmd_abort   <= s_cmd_abort ? CPT'(1) << s_cmd_core : '0;
      e_rsp_valid   <= s_fetch_valid ? CPT'(1) << s_fetch_core : '0;
      e_halted      <= c_halted;
      e_running     <= c_running;
      e_stopped     <= c_stopped;
      e_resume_ack  <= c_resume_ack;
      e_fetch_valid <= |c_fetch_valid;
      e_done_valid  <= |c_done_valid;
    end
    if (s_cmd_start) begin
      e_cmd_data0 <= s_cmd_data0;
      e_cmd_data1 <= s_cmd_data1;
    end
    if (s_fetch_valid) begin
      e_rsp_err  <= s_fetch_err;
      e_rsp_data <= s_fetch_data;
    end
    e_fetch_core     <= 2'(f);
    e_fetch_addr     <= c_fetch_addr[f*27+:27];
    e_done_core      <= 2'(d);
    e_done_exception <= c_done_exception[d];
    e_done_data0     <= c_done_data0[d*32+:32];
    e_done_data1     <= c_done_data1[d*32+:32];
  end

  // COMPARE
  int starts = 0, aborts = 0, answers = 0, fetches = 0, dones = 0, exceptions = 0;
  int hart_resets = 0, resets = 0;

  task automatic check(input string what, input logic [LW-1:0] got, input logic [LW-1:0] exp);
    if (got !== exp) fail($sformatf("%s: got %0h, expected %0h", what, got, exp));
  endtask

  always @(negedge clk) begin
    check("core_rst_n", LW'(core_rst_n), LW'(rst_n && !e_hart_reset));
    check("core_halt_req", LW'(core_halt_req), LW'(e_halt_req));
    check("core_resume_req", LW'(core_resume_req), LW'(e_resume_req));
    check("core_reset_halt", LW'(core_reset_halt), LW'(e_reset_halt));
    check("core_stop", LW'(core_stop), LW'(e_stop));
    check("cache_inval", LW'(cache_inval), LW'(e_cache_inval));
    check("core_cmd_start", LW'(core_cmd_start), LW'(e_cmd_start));
    check("core_cmd_abort", LW'(core_cmd_abort), LW'(e_cmd_abort));
    check("core_fetch_rsp_valid", LW'(core_fetch_rsp_valid), LW'(e_rsp_valid));
    if (core_cmd_start != '0) begin
      check("core_cmd_data0", LW'(core_cmd_data0), LW'(e_cmd_data0));
      check("core_cmd_data1", LW'(core_cmd_data1), LW'(e_cmd_data1));
    end
    if (core_fetch_rsp_valid != '0) begin
      check("core_fetch_rsp_err", LW'(core_fetch_rsp_err), LW'(e_rsp_err));
      check("core_fetch_rsp_data", core_fetch_rsp_data, e_rsp_data);
    end

    check("m_dbg_halted", LW'(m_halted), LW'(e_halted));
    check("m_dbg_running", LW'(m_running), LW'(e_running));
    check("m_dbg_stopped", LW'(m_stopped), LW'(e_stopped));
    check("m_dbg_resume_ack", LW'(m_resume_ack), LW'(e_resume_ack));
    check("m_dbg_fetch_valid", LW'(m_fetch_valid), LW'(e_fetch_valid));
    check("m_dbg_done_valid", LW'(m_done_valid), LW'(e_done_valid));
    if (m_fetch_valid) begin
      check("m_dbg_fetch_core", LW'(m_fetch_core), LW'(e_fetch_core));
      check("m_dbg_fetch_addr", LW'(m_fetch_addr), LW'(e_fetch_addr));
    end
    if (m_done_valid) begin
      check("m_dbg_done_core", LW'(m_done_core), LW'(e_done_core));
      check("m_dbg_done_exception", LW'(m_done_exception), LW'(e_done_exception));
      check("m_dbg_done_data0", LW'(m_done_data0), LW'(e_done_data0));
      check("m_dbg_done_data1", LW'(m_done_data1), LW'(e_done_data1));
    end

    if (rst_n) begin
      if (core_cmd_start != '0) starts++;
      if (core_cmd_abort != '0) aborts++;
      if (core_fetch_rsp_valid != '0) answers++;
      if (m_fetch_valid) fetches++;
      if (m_done_valid) dones++;
      if (m_done_valid && m_done_exception) exceptions++;
      if (!core_rst_n) hart_resets++;
    end
  end

  // STIMULUS
  // Only the core that runs a program fetches and reports its end, so at most one core of the
  // tile drives the fetch and done fields in a cycle.
  function automatic logic [LW-1:0] random_line();
    logic [LW-1:0] line;
    for (int w = 0; w < LW / 32; w++) line[w*32+:32] = $urandom;
    return line;
  endfunction

  task automatic drive_random(input int pulse_percent);
    int active;
    active = $urandom_range(0, CPT - 1);
    s_halt_req    <= CPT'($urandom);
    s_resume_req  <= ($urandom_range(0, 99) < pulse_percent) ? CPT'($urandom) : '0;
    s_reset_halt  <= CPT'($urandom);
    s_stop        <= ($urandom_range(0, 9) == 0);
    s_hart_reset  <= ($urandom_range(0, 9) == 0);
    s_cache_inval <= ($urandom_range(0, 99) < pulse_percent);
    s_cmd_start   <= ($urandom_range(0, 99) < pulse_percent);
    s_cmd_abort   <= ($urandom_range(0, 99) < pulse_percent);
    s_cmd_core    <= 2'($urandom);
    s_cmd_data0   <= $urandom;
    s_cmd_data1   <= $urandom;
    s_fetch_valid <= ($urandom_range(0, 99) < pulse_percent);
    s_fetch_core  <= 2'($urandom);
    s_fetch_err   <= 1'($urandom);
    s_fetch_data  <= random_line();

    c_halted      <= CPT'($urandom);
    c_stopped     <= CPT'($urandom);
    c_resume_ack  <= ($urandom_range(0, 99) < pulse_percent) ? CPT'($urandom) : '0;
    c_running     <= ($urandom_range(0, 1) == 0) ? CPT'(1) << active : '0;
    c_fetch_valid <= ($urandom_range(0, 99) < pulse_percent) ? CPT'(1) << active : '0;
    c_done_valid  <= ($urandom_range(0, 99) < pulse_percent) ? CPT'(1) << active : '0;
    for (int c = 0; c < CPT; c++) begin
      c_done_exception[c]     <= 1'($urandom);
      c_fetch_addr[c*27+:27]  <= 27'($urandom);
      c_done_data0[c*32+:32]  <= $urandom;
      c_done_data1[c*32+:32]  <= $urandom;
    end
  endtask

  // A case passes when it adds no error
  task automatic run_case(input string name, input int cycles, input int pulse_percent,
                          input int reset_percent);
    int errors_before;
    errors_before = errors;
    for (int n = 0; n < cycles; n++) begin
      @(posedge clk);
      cyc++;
      drive_random(pulse_percent);
      if ($urandom_range(0, 999) < reset_percent) begin
        rst_n <= 1'b0;
        resets++;
      end else begin
        rst_n <= 1'b1;
      end
    end
    if (errors == errors_before) begin
      cases_passed++;
      $display("CASE %s: PASS", name);
    end else begin
      cases_failed++;
      $display("CASE %s: FAIL (%0d errors)", name, errors - errors_before);
    end
  endtask

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    run_case("tile_dbg_sparse", CYCLES / 4, 10, 2);
    run_case("tile_dbg_busy", CYCLES / 2, 60, 5);
    run_case("tile_dbg_every_cycle", CYCLES / 4, 100, 10);

    $display("coverage: starts %0d, aborts %0d, answers %0d, fetches %0d, dones %0d", starts,
             aborts, answers, fetches, dones);
    $display("coverage: exceptions %0d, debug reset cycles %0d, resets %0d", exceptions,
             hart_resets, resets);
    $display("tile_dbg: %0d passed, %0d failed", cases_passed, cases_failed);
    if (cases_failed != 0 || errors != 0) $fatal(1, "tile_dbg: %0d errors", errors);
    $finish;
  end

endmodule
