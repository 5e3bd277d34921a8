module tb_icache;

  localparam int PORTS = 4;
  localparam int LINE_W = 256;
  localparam int BEAT_W = 128;
  localparam logic [31:0] WINDOW_BASE = 32'h1000_0000;
  localparam int unsigned WINDOW_LINE = WINDOW_BASE >> 5;
  localparam int unsigned WINDOW_LINES = (1 << 20) >> 5;
  localparam int NEVER = 32'h7fff_ffff;

  // Line ranges used by the tests
  localparam int unsigned DIRECTED_BASE = 32'h0004_0000 >> 5;
  localparam int unsigned FIT_BASE = 32'h8000_0000 >> 5;
  localparam int FIT_LINES = 48;
  localparam int unsigned BAD_BASE = 32'h2000_0000 >> 5;
  localparam int BAD_LINES = 1024;

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                    rst_n = 1'b0;
  logic [       PORTS-1:0] req_valid = '0;
  logic [       PORTS-1:0] req_ready;
  logic [    PORTS*32-1:0] req_addr = '0;
  logic [       PORTS-1:0] rsp_valid;
  logic [PORTS*LINE_W-1:0] rsp_data;
  logic [       PORTS-1:0] rsp_err;
  logic [       PORTS-1:0] fence_i = '0;
  logic [       PORTS-1:0] fetch_miss;
  logic                    refill_req_valid;
  logic                    refill_req_ready = 1'b0;
  logic [            31:0] refill_req_addr;
  logic                    refill_rsp_valid = 1'b0;
  logic [      BEAT_W-1:0] refill_rsp_data = '0;
  logic                    refill_rsp_last = 1'b0;
  logic                    refill_rsp_err = 1'b0;

  tri_icache #(
      .WINDOW_BASE(WINDOW_BASE)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_fetch_req_valid (req_valid),
      .s_fetch_req_ready (req_ready),
      .s_fetch_req_addr  (req_addr),
      .s_fetch_rsp_valid (rsp_valid),
      .s_fetch_rsp_data  (rsp_data),
      .s_fetch_rsp_err   (rsp_err),
      .fence_i           (fence_i),
      .fetch_miss        (fetch_miss),
      .m_refill_req_valid(refill_req_valid),
      .m_refill_req_ready(refill_req_ready),
      .m_refill_req_addr (refill_req_addr),
      .m_refill_rsp_valid(refill_rsp_valid),
      .m_refill_rsp_data (refill_rsp_data),
      .m_refill_rsp_last (refill_rsp_last),
      .m_refill_rsp_err  (refill_rsp_err)
  );

  // RESULT BOOKKEEPING
  int    cyc = 0;
  string test_name = "";
  int    test_errors = 0;
  int    tests_passed = 0;
  int    tests_failed = 0;
  int    responses_checked = 0;

  function automatic void fail(string msg);
    test_errors++;
    if (test_errors <= 10) $display("ERROR [%s] cycle %0d: %s", test_name, cyc, msg);
  endfunction

  function automatic void expect_true(bit cond, string msg);
    if (!cond) fail(msg);
  endfunction

  // MEMORY MODEL
  // Line data is a hash of the line number and its generation. A host write
  // to external memory is modelled as a new generation, and the cycle it
  // becomes visible is kept so that every response can be matched against
  // the versions it may legally return.
  function automatic logic [31:0] mix32(logic [31:0] x);
    x = x ^ (x >> 16);
    x = x * 32'h7feb_352d;
    x = x ^ (x >> 15);
    x = x * 32'h846c_a68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic logic [LINE_W-1:0] line_data(int unsigned line, int unsigned gen);
    logic [LINE_W-1:0] data;
    for (int word = 0; word < 8; word++) begin
      data[word*32+:32] = mix32((line << 3) + word + gen * 32'h9e37_79b9);
    end
    return data;
  endfunction

  int unsigned gen_of[int unsigned];
  int gen_start[longint unsigned];  // {line, gen} -> first cycle
  bit force_err[int unsigned];
  int refill_count[int unsigned];
  int refills_total = 0;

  function automatic int unsigned current_gen(int unsigned line);
    return gen_of.exists(line) ? gen_of[line] : 0;
  endfunction

  function automatic int version_start(int unsigned line, int unsigned gen);
    longint unsigned key = {32'(line), 32'(gen)};
    if (gen == 0) return -NEVER;
    return gen_start.exists(key) ? gen_start[key] : NEVER;
  endfunction

  function automatic void write_line(int unsigned line);
    int unsigned gen = current_gen(line) + 1;
    gen_of[line] = gen;
    gen_start[{32'(line), 32'(gen)}] = cyc;
  endfunction

  function automatic bit in_window(int unsigned line);
    return line >= WINDOW_LINE && line < WINDOW_LINE + WINDOW_LINES;
  endfunction

  function automatic bit line_bad(int unsigned line);
    if (force_err.exists(line)) return 1'b1;
    return line >= BAD_BASE && line < BAD_BASE + BAD_LINES && mix32(line ^ 32'h5bd1_e995) % 8 == 0;
  endfunction

  typedef struct {
    int unsigned       line;
    logic [LINE_W-1:0] data;
    bit [1:0]          err;
    int                ready_at;
  } refill_t;

  refill_t mem_q[$];
  int mem_beat = 0;
  int lat_min = 2;
  int lat_max = 10;
  int ready_pct = 100;
  int gap_pct = 0;
  bit hold_en = 1'b0;
  int unsigned hold_line = 0;

  // PORT MODEL
  int unsigned port_q[PORTS][$];
  bit port_out[PORTS];
  int unsigned port_line[PORTS];
  int port_ta[PORTS];
  int port_fence[PORTS];
  bit port_missed[PORTS];
  int port_gap[PORTS];
  int port_tv[PORTS];
  int max_wait = 0;
  int port_pc[PORTS];
  int gap_max = 0;
  int last_lat[PORTS];
  bit last_miss[PORTS];
  bit last_err[PORTS];
  logic [LINE_W-1:0] last_data[PORTS];
  int done_count[PORTS];
  int last_rsp_cyc[PORTS];
  int max_lat = 0;
  typedef struct {
    int accepted;
    bit missed;
  } answer_t;
  bit answer_log_en = 1'b0;
  answer_t answer_log[int unsigned][$];

  // TRAFFIC AND EVENT KNOBS
  int last_fence = -NEVER;
  int fence_at = NEVER;
  int fence_port = 0;
  bit rst_drive = 1'b0;
  bit prev_rst_n = 1'b1;
  int reset_left = 0;
  int reset_release = -1;
  bit random_mode = 1'b0;
  int unsigned rand_base = FIT_BASE;
  int rand_lines = FIT_LINES;
  int window_pct = 0;
  int fence_permille = 0;
  int reset_permille = 0;

  function automatic void check_response(int port, logic [LINE_W-1:0] data, bit err);
    int unsigned line = port_line[port];
    int lat = cyc - port_ta[port];
    bit expect_err = in_window(line) || line_bad(line);
    bit found = 1'b0;

    responses_checked++;
    if (lat > max_lat) max_lat = lat;
    if (!port_missed[port] && lat != 1) begin
      fail($sformatf("port %0d line %h: no miss reported but latency %0d", port, line, lat));
    end
    if (in_window(line) && port_missed[port]) begin
      fail($sformatf("port %0d window line %h reported as a miss", port, line));
    end

    if (expect_err != err) begin
      fail($sformatf("port %0d line %h: err %0d, expected %0d", port, line, err, expect_err));
    end else if (!err) begin
      // A version is legal if it was still current after the last fence
      // before the request, and it existed before the response.
      for (int unsigned gen = 0; gen <= current_gen(line); gen++) begin
        int first = version_start(line, gen);
        int last = (gen == current_gen(line)) ? NEVER : version_start(line, gen + 1);
        if (data == line_data(line, gen) && last > port_fence[port] + 1 && first <= cyc) begin
          found = 1'b1;
        end
      end
      if (!found) begin
        fail($sformatf(
             "port %0d line %h: data matches no legal version (gen %0d)",
             port,
             line,
             current_gen(
                 line
             )
             ));
      end
    end

    last_lat[port] = lat;
    last_miss[port] = port_missed[port];
    last_err[port] = err;
    last_data[port] = data;
    last_rsp_cyc[port] = cyc;
    if (answer_log_en)
      answer_log[line].push_back('{accepted: port_ta[port], missed: port_missed[port]});
    done_count[port]++;
  endfunction

  function automatic int unsigned next_random_line(int port);
    int pick = $urandom_range(0, 99);
    int unsigned line;
    if (pick < window_pct) begin
      return WINDOW_LINE + $urandom_range(0, WINDOW_LINES - 1);
    end else if (pick < window_pct + 60) begin
      port_pc[port] = (port_pc[port] + 1) % rand_lines;
    end else if (pick < window_pct + 75) begin
      port_pc[port] = port_pc[port];
    end else begin
      port_pc[port] = $urandom_range(0, rand_lines - 1);
    end
    line = rand_base + port_pc[port];
    return line;
  endfunction

  // CYCLE LOOP
  // Outputs are sampled for the cycle that ends at this edge, then the
  // inputs for the next cycle are driven with nonblocking assignments.
  always @(posedge clk) begin
    // sample: reset behaviour
    if (!rst_n) begin
      expect_true(req_ready == '0, "fetch ready high in reset");
      if (!prev_rst_n) begin
        expect_true(rsp_valid == '0 && fetch_miss == '0 && !refill_req_valid,
                    "outputs active in reset");
      end
    end
    prev_rst_n = rst_n;

    if (rst_n) begin
      // sample: fetch handshakes
      for (int port = 0; port < PORTS; port++) begin
        if (req_valid[port] && req_ready[port]) begin
          if (port_out[port]) fail($sformatf("port %0d accepted with a request outstanding", port));
          port_out[port]  = 1'b1;
          port_line[port] = req_addr[port*32+5+:27];
          port_ta[port]   = cyc;
          if (cyc - port_tv[port] > max_wait) max_wait = cyc - port_tv[port];
          port_fence[port]  = last_fence;
          port_missed[port] = 1'b0;
        end
      end

      // sample: miss pulses for requests accepted in the previous cycle
      for (int port = 0; port < PORTS; port++) begin
        if (fetch_miss[port]) begin
          if (port_ta[port] != cyc - 1)
            fail($sformatf("port %0d fetch_miss without a request", port));
          port_missed[port] = 1'b1;
        end
      end

      // sample: responses
      for (int port = 0; port < PORTS; port++) begin
        if (rsp_valid[port]) begin
          if (!port_out[port] || port_ta[port] >= cyc) begin
            fail($sformatf("port %0d response without a request", port));
          end else begin
            check_response(port, rsp_data[port*LINE_W+:LINE_W], rsp_err[port]);
            port_out[port] = 1'b0;
            port_gap[port] = $urandom_range(0, gap_max);
          end
        end
      end

      // sample: refill requests
      if (refill_req_valid && refill_req_ready) begin
        refill_t entry;
        int unsigned line;
        int unsigned pick;
        line = refill_req_addr >> 5;
        pick = $urandom_range(0, 2);
        if (refill_req_addr[4:0] != 0) fail("refill address not line aligned");
        if (in_window(line)) fail($sformatf("refill inside the window: %h", refill_req_addr));
        entry.line = line;
        entry.data = line_data(line, current_gen(line));
        entry.err = line_bad(line) ? (pick == 0 ? 2'b01 : pick == 1 ? 2'b10 : 2'b11) : 2'b00;
        entry.ready_at = cyc + $urandom_range(lat_min, lat_max);
        mem_q.push_back(entry);
        refill_count[line] = refill_count.exists(line) ? refill_count[line] + 1 : 1;
        refills_total++;
      end
    end

    if (fence_i != '0) last_fence = cyc;

    cyc++;

    // drive: reset
    if (reset_left > 0) begin
      reset_left--;
      rst_drive = 1'b0;
    end else if (!rst_drive) begin
      rst_drive = 1'b1;
      reset_release = cyc;
    end else if (random_mode && $urandom_range(0, 999) < reset_permille) begin
      reset_left = $urandom_range(0, 3);
      rst_drive  = 1'b0;
    end
    rst_n <= rst_drive;

    if (!rst_drive) begin
      // Requesters and the memory are reset with the cluster.
      for (int port = 0; port < PORTS; port++) begin
        port_out[port] = 1'b0;
        port_gap[port] = 0;
      end
      mem_q.delete();
      mem_beat = 0;
      req_valid <= '0;
      refill_req_ready <= 1'b0;
      refill_rsp_valid <= 1'b0;
      fence_i <= '0;
    end else begin
      // drive: random events
      if (random_mode && $urandom_range(0, 999) < fence_permille && fence_at == NEVER) begin
        int changes;
        changes = $urandom_range(0, 3);
        for (int change = 0; change < changes; change++) begin
          write_line(rand_base + $urandom_range(0, rand_lines));
        end
        fence_at   = cyc + 1 + $urandom_range(0, 4);
        fence_port = $urandom_range(0, PORTS - 1);
      end

      // drive: fence pulse
      if (fence_at == cyc) begin
        fence_i <= 4'(1 << fence_port);
        fence_at = NEVER;
      end else begin
        fence_i <= '0;
      end

      // drive: fetch ports
      for (int port = 0; port < PORTS; port++) begin
        bit accepted;
        bit holding;
        accepted = req_valid[port] && req_ready[port] && rst_n;
        holding  = req_valid[port] && !accepted && rst_n;
        if (!holding) begin
          if (random_mode && port_q[port].size() == 0 && !port_out[port] && port_gap[port] == 0) begin
            port_q[port].push_back(next_random_line(port));
          end
          if (!port_out[port] && port_gap[port] == 0 && port_q[port].size() > 0 && !accepted) begin
            int unsigned line;
            line = port_q[port].pop_front();
            req_valid[port] <= 1'b1;
            req_addr[port*32+:32] <= line << 5;
            port_tv[port] = cyc;
          end else begin
            req_valid[port] <= 1'b0;
          end
          if (!port_out[port] && port_gap[port] > 0) port_gap[port]--;
        end
      end

      // drive: refill request acceptance and beats
      refill_req_ready <= ($urandom_range(0, 99) < ready_pct);
      if (mem_q.size() > 0 && mem_q[0].ready_at <= cyc && !(hold_en && mem_q[0].line == hold_line) &&
          $urandom_range(
              0, 99
          ) >= gap_pct) begin
        refill_rsp_valid <= 1'b1;
        refill_rsp_data  <= mem_q[0].data[mem_beat*BEAT_W+:BEAT_W];
        refill_rsp_last  <= (mem_beat == 1);
        refill_rsp_err   <= mem_q[0].err[mem_beat];
        if (mem_beat == 1) begin
          void'(mem_q.pop_front());
          mem_beat = 0;
        end else begin
          mem_beat = 1;
        end
      end else begin
        refill_rsp_valid <= 1'b0;
        refill_rsp_data  <= {BEAT_W{1'bx}};
        refill_rsp_last  <= 1'b0;
        refill_rsp_err   <= 1'b0;
      end
    end
  end

  // SEQUENCING HELPERS
  task automatic tick(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic bit port_idle(int port);
    return !port_out[port] && port_q[port].size() == 0 && !req_valid[port];
  endfunction

  task automatic wait_ports();
    int guard = 0;
    while (!(port_idle(
        0
    ) && port_idle(
        1
    ) && port_idle(
        2
    ) && port_idle(
        3
    ))) begin
      tick(1);
      if (++guard > 20000) begin
        fail("ports never went idle");
        return;
      end
    end
  endtask

  task automatic wait_quiet();
    int quiet = 0;
    int guard = 0;
    while (quiet < 4) begin
      tick(1);
      if (port_idle(
              0
          ) && port_idle(
              1
          ) && port_idle(
              2
          ) && port_idle(
              3
          ) && mem_q.size() == 0 && !refill_req_valid && !refill_rsp_valid)
        quiet++;
      else quiet = 0;
      if (++guard > 40000) begin
        fail("cache never went quiet");
        return;
      end
    end
  endtask

  task automatic fetch(int port, int unsigned line);
    port_q[port].push_back(line);
  endtask

  task automatic fetch_wait(int port, int unsigned line);
    int done = done_count[port];
    int guard = 0;
    fetch(port, line);
    while (done_count[port] == done) begin
      tick(1);
      if (++guard > 20000) begin
        fail($sformatf("port %0d line %h never answered", port, line));
        return;
      end
    end
  endtask

  task automatic wait_refill(int unsigned line, int count);
    int guard = 0;
    while (!(refill_count.exists(
        line
    ) && refill_count[line] >= count)) begin
      tick(1);
      if (++guard > 5000) begin
        fail($sformatf("refill %0d of line %h never requested", count, line));
        return;
      end
    end
  endtask

  function automatic int refills(int unsigned line);
    return refill_count.exists(line) ? refill_count[line] : 0;
  endfunction

  task automatic begin_test(string name);
    test_name      = name;
    test_errors    = 0;
    lat_min        = 2;
    lat_max        = 10;
    ready_pct      = 100;
    gap_pct        = 0;
    gap_max        = 0;
    hold_en        = 1'b0;
    window_pct     = 0;
    fence_permille = 0;
    reset_permille = 0;
    max_lat        = 0;
  endtask

  task automatic end_test();
    wait_quiet();
    if (test_errors == 0) begin
      tests_passed++;
      $display("PASS %s (worst latency %0d)", test_name, max_lat);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors, worst latency %0d)", test_name, test_errors, max_lat);
    end
  endtask

  task automatic apply_reset(int cycles);
    reset_left = cycles;
    tick(cycles + 2);
  endtask

  // DIRECTED TESTS
  task automatic test_first_cycle_after_reset();
    int unsigned line = DIRECTED_BASE;
    begin_test("reset_first_request");
    fetch(0, line);
    reset_left = 5;
    tick(7);
    wait_ports();
    expect_true(port_ta[0] == reset_release, $sformatf(
                "request accepted in cycle %0d, reset released in %0d", port_ta[0], reset_release));
    expect_true(last_miss[0] && !last_err[0], "first fetch after reset did not miss");
    fetch_wait(0, line);
    expect_true(last_lat[0] == 1 && !last_miss[0], "second fetch did not hit");
    end_test();
  endtask

  task automatic test_hit_timing();
    int unsigned line = DIRECTED_BASE + 16;
    begin_test("hit_one_cycle");
    fetch_wait(1, line);
    expect_true(last_miss[1], "cold fetch not reported as a miss");
    for (int round = 0; round < 3; round++) begin
      for (int port = 0; port < PORTS; port++) begin
        fetch_wait(port, line);
        expect_true(last_lat[port] == 1 && !last_miss[port], $sformatf(
                    "port %0d hit latency %0d", port, last_lat[port]));
      end
    end
    end_test();
  endtask

  task automatic test_contention();
    int unsigned base = DIRECTED_BASE + 32;
    int start;
    int rounds = 20;
    begin_test("four_ports_contend");
    for (int index = 0; index < 8; index++) fetch_wait(0, base + index);
    wait_quiet();
    max_lat = 0;
    max_wait = 0;
    start = cyc;
    for (int round = 0; round < rounds; round++) begin
      for (int port = 0; port < PORTS; port++) fetch(port, base + (round + port) % 8);
    end
    wait_ports();
    expect_true(max_lat == 1, $sformatf("worst hit latency %0d under contention", max_lat));
    expect_true(max_wait <= PORTS - 1, $sformatf("a port waited %0d cycles for its turn", max_wait
                ));
    expect_true(cyc - start <= rounds * PORTS + 12, $sformatf(
                "%0d hits took %0d cycles", rounds * PORTS, cyc - start));
    end_test();
  endtask

  task automatic test_hit_under_miss();
    int unsigned base = DIRECTED_BASE + 64;
    int unsigned far_line = DIRECTED_BASE + 4096;
    int miss_done;
    begin_test("hit_under_miss");
    for (int index = 0; index < 3; index++) fetch_wait(index + 1, base + index);
    wait_quiet();
    lat_min = 100;
    lat_max = 100;
    fetch(0, far_line);
    tick(3);
    for (int round = 0; round < 5; round++) begin
      for (int port = 1; port < PORTS; port++) begin
        fetch_wait(port, base + port - 1);
        expect_true(last_lat[port] == 1, $sformatf("hit under miss took %0d", last_lat[port]));
        expect_true(port_out[0], "miss finished before the hits");
      end
    end
    miss_done = done_count[0];
    wait_ports();
    expect_true(done_count[0] == miss_done + 1 && last_miss[0] && last_lat[0] > 100,
                "outstanding miss not answered");
    end_test();
  endtask

  task automatic test_same_line_miss();
    int unsigned line = DIRECTED_BASE + 200;
    begin_test("same_line_waits");
    lat_min = 40;
    lat_max = 40;
    fetch(0, line);
    fetch(1, line);
    tick(3);
    fetch(2, line);
    wait_ports();
    expect_true(refills(line) == 1, $sformatf("line refilled %0d times", refills(line)));
    for (int port = 0; port < 3; port++) begin
      expect_true(last_miss[port] && !last_err[port], $sformatf("port %0d not a miss", port));
    end
    end_test();
  endtask

  task automatic test_prefetch();
    int unsigned line = DIRECTED_BASE + 300;
    int unsigned other = DIRECTED_BASE + 400;
    begin_test("next_line_prefetch");
    lat_min = 30;
    lat_max = 30;
    fetch_wait(0, line);
    wait_quiet();
    expect_true(refills(line + 1) == 1, "next line was not prefetched");
    fetch_wait(2, line + 1);
    expect_true(last_lat[2] == 1 && !last_miss[2], "prefetched line did not hit");
    wait_quiet();

    // a miss on the line being prefetched waits for that refill
    fetch(0, other);
    wait_refill(other + 1, 1);
    fetch(1, other + 1);
    wait_ports();
    expect_true(refills(other + 1) == 1, $sformatf(
                "prefetched line refilled %0d times", refills(other + 1)));
    expect_true(last_miss[1] && !last_err[1], "miss on prefetched line not reported");
    end_test();
  endtask

  task automatic test_demand_busy();
    int unsigned first = DIRECTED_BASE + 500;
    int unsigned second = DIRECTED_BASE + 600;
    begin_test("second_miss_waits_for_slot");
    lat_min = 40;
    lat_max = 40;
    fetch(0, first);
    tick(4);
    fetch(1, second);
    wait_ports();
    expect_true(refills(first) == 1 && refills(second) == 1, "wrong refill count");
    expect_true(last_miss[0] && last_miss[1], "misses not reported");
    expect_true(last_lat[1] > 40, "second miss answered too early");

    // four misses at once are served one demand refill at a time, in turn
    wait_quiet();
    max_lat = 0;
    for (int port = 0; port < PORTS; port++) fetch(port, second + 100 + port * 10);
    wait_ports();
    for (int port = 0; port < PORTS; port++) begin
      expect_true(last_miss[port] && !last_err[port], $sformatf("port %0d not a miss", port));
    end
    expect_true(max_lat <= 4 * 48, $sformatf("a parked port waited %0d cycles", max_lat));
    end_test();
  endtask

  // A prefetch held in memory past a FENCE.I must never install its stale
  // line, and both a new request and a port already waiting on it get the
  // new data.
  task automatic test_fence_prefetch_fresh_request();
    int unsigned line = DIRECTED_BASE + 700;
    begin_test("fence_i_prefetch_held_new_request");
    lat_min   = 20;
    lat_max   = 20;
    hold_en   = 1'b1;
    hold_line = line + 1;
    fetch_wait(0, line);
    wait_refill(line + 1, 1);
    tick(2);
    write_line(line);
    write_line(line + 1);
    tick(2);
    fence_port = 2;
    fence_at   = cyc + 1;
    tick(3);
    fetch(1, line + 1);
    tick(30);
    hold_en = 1'b0;
    wait_ports();
    expect_true(!last_err[1] && last_data[1] == line_data(line + 1, current_gen(line + 1)),
                "new request after FENCE.I got stale data");
    expect_true(refills(line + 1) >= 2, "line not fetched again after FENCE.I");
    fetch_wait(2, line + 1);
    expect_true(last_data[2] == line_data(line + 1, current_gen(line + 1)),
                "stale prefetch was installed");
    fetch_wait(3, line);
    expect_true(last_miss[3] && last_data[3] == line_data(line, current_gen(line)),
                "line survived FENCE.I");
    end_test();
  endtask

  task automatic test_fence_prefetch_waiting_port();
    int unsigned line = DIRECTED_BASE + 800;
    begin_test("fence_i_prefetch_held_waiting_port");
    lat_min   = 20;
    lat_max   = 20;
    hold_en   = 1'b1;
    hold_line = line + 1;
    fetch_wait(0, line);
    wait_refill(line + 1, 1);
    fetch(1, line + 1);
    tick(5);
    expect_true(port_out[1], "port did not wait on the prefetch");
    write_line(line + 1);
    tick(2);
    fence_port = 3;
    fence_at   = cyc + 1;
    tick(10);
    hold_en = 1'b0;
    wait_ports();
    expect_true(!last_err[1] && last_data[1] == line_data(line + 1, current_gen(line + 1)),
                "waiting port got the stale line");
    expect_true(refills(line + 1) == 2, $sformatf(
                "line requested %0d times, expected a replay", refills(line + 1)));
    fetch_wait(2, line + 1);
    expect_true(last_lat[2] == 1 && last_data[2] == line_data(line + 1, current_gen(line + 1)),
                "replayed line not installed");
    end_test();
  endtask

  // Tree pseudo-LRU over four ways never evicts the two most recently used
  // lines of a set.
  task automatic test_replacement();
    int unsigned base = DIRECTED_BASE + 2048 + 5;
    int unsigned older;
    int unsigned newer;
    int unsigned fresh;
    begin_test("replacement_keeps_recent");
    apply_reset(2);
    for (int way = 0; way < 4; way++) fetch_wait(0, base + way * 64);
    older = base + 2 * 64;
    newer = base + 3 * 64;
    for (int round = 0; round < 12; round++) begin
      fresh = base + (4 + round) * 64;
      fetch_wait(round % PORTS, older);
      fetch_wait((round + 1) % PORTS, newer);
      fetch_wait((round + 2) % PORTS, fresh);
      expect_true(last_miss[(round+2)%PORTS], "new line hit");
      fetch_wait(0, older);
      expect_true(last_lat[0] == 1 && !last_miss[0], $sformatf(
                  "round %0d: second most recent line was evicted", round));
      fetch_wait(1, newer);
      expect_true(last_lat[1] == 1 && !last_miss[1], $sformatf(
                  "round %0d: most recent line was evicted", round));
      fetch_wait(2, fresh);
      expect_true(last_lat[2] == 1, $sformatf("round %0d: new line not kept", round));
      if (round % 2 == 0) older = fresh;
      else newer = fresh;
    end
    end_test();
  endtask

  // The victim of a fill is chosen from the set state copied in the cycle of
  // the last beat, so a hit in exactly that cycle must still count. Three
  // ports hit three lines of a full set in turn while the fourth port misses
  // into it, and the memory latency moves the last beat across the rotation.
  // The two lines looked up last before the fill cycle must hit on their
  // next lookup after it.
  task automatic last_two_before(int unsigned lines[4], int fill_cycle, output int unsigned first,
                                 output int unsigned second);
    int best = -1;
    int next_best = -1;
    for (int index = 0; index < 4; index++) begin
      int latest = -1;
      if (answer_log.exists(lines[index])) begin
        foreach (answer_log[lines[index]][entry]) begin
          if (answer_log[lines[index]][entry].accepted < fill_cycle) begin
            latest = answer_log[lines[index]][entry].accepted;
          end
        end
      end
      if (latest > best) begin
        next_best = best;
        second = first;
        best = latest;
        first = lines[index];
      end else if (latest > next_best) begin
        next_best = latest;
        second = lines[index];
      end
    end
  endtask

  task automatic expect_hit_after(int round, int unsigned line, int fill_cycle);
    bit seen = 1'b0;
    if (answer_log.exists(line)) begin
      foreach (answer_log[line][entry]) begin
        if (!seen && answer_log[line][entry].accepted > fill_cycle) begin
          seen = 1'b1;
          expect_true(!answer_log[line][entry].missed, $sformatf(
                      "round %0d: line %h, looked up just before the fill, was evicted", round, line
                      ));
        end
      end
    end
    expect_true(seen, $sformatf("round %0d: line %h not looked up after the fill", round, line));
  endtask

  task automatic test_fill_under_rotating_hits();
    int unsigned base = DIRECTED_BASE + 32'h4000;
    int unsigned lines[4];
    int unsigned fresh;
    int unsigned first;
    int unsigned second;
    begin_test("fill_under_rotating_hits");
    for (int round = 0; round < 18; round++) begin
      int set = 2 * round;  // odd sets take the prefetched next lines
      for (int way = 0; way < 4; way++) lines[way] = base + set + way * 64;
      fresh   = base + set + 4 * 64;
      lat_min = 2 + round % 9;
      lat_max = lat_min;
      for (int way = 0; way < 4; way++) fetch_wait(0, lines[way]);
      wait_quiet();

      answer_log.delete();
      answer_log_en = 1'b1;
      for (int count = 0; count < 40; count++) begin
        for (int port = 1; port < PORTS; port++) fetch(port, lines[port-1]);
      end
      tick(5 + round % 3);
      fetch_wait(0, fresh);
      expect_true(last_miss[0], $sformatf("round %0d: new line hit", round));
      wait_ports();
      answer_log_en = 1'b0;

      last_two_before(lines, last_rsp_cyc[0], first, second);
      expect_hit_after(round, first, last_rsp_cyc[0]);
      expect_hit_after(round, second, last_rsp_cyc[0]);
      wait_quiet();
    end
    end_test();
  endtask

  task automatic test_refill_errors();
    int unsigned line = DIRECTED_BASE + 900;
    int unsigned next = DIRECTED_BASE + 1000;
    begin_test("refill_errors");
    force_err[line] = 1'b1;
    fetch_wait(0, line);
    expect_true(last_err[0] && last_miss[0], "refill error not returned");
    fetch_wait(1, line);
    expect_true(last_err[1] && last_miss[1] && refills(line) == 2, "failed line was installed");
    force_err.delete(line);
    fetch_wait(2, line);
    expect_true(!last_err[2] && last_miss[2], "line still failing after the error cleared");
    fetch_wait(3, line);
    expect_true(!last_err[3] && last_lat[3] == 1, "good line not installed");

    // a failed prefetch is dropped and never installed
    force_err[next+1] = 1'b1;
    fetch_wait(0, next);
    wait_quiet();
    expect_true(refills(next + 1) == 1, "prefetch not issued");
    force_err.delete(next + 1);
    fetch_wait(1, next + 1);
    expect_true(last_miss[1] && !last_err[1] && refills(next + 1) == 2,
                "failed prefetch was installed");
    end_test();
  endtask

  task automatic test_window_fault();
    int count_before;
    begin_test("window_fault");
    count_before = refills_total;
    fetch_wait(2, WINDOW_LINE + 5);
    expect_true(last_err[2] && last_lat[2] == 1 && !last_miss[2],
                "window fetch not faulted at once");
    fetch_wait(2, WINDOW_LINE + WINDOW_LINES - 1);
    expect_true(last_err[2] && last_lat[2] == 1, "last window line not faulted");
    wait_quiet();
    expect_true(refills_total == count_before, "window fetch caused a refill");

    // the line below the window must not prefetch into it
    fetch_wait(0, WINDOW_LINE - 1);
    expect_true(!last_err[0] && last_miss[0], "line below the window failed");
    fetch_wait(1, WINDOW_LINE + WINDOW_LINES);
    expect_true(!last_err[1], "line above the window failed");
    end_test();
  endtask

  task automatic test_reset_mid_traffic();
    int unsigned line = FIT_BASE + 3;
    int count_before;
    begin_test("reset_mid_traffic");
    fetch_wait(0, line);
    lat_min    = 10;
    lat_max    = 60;
    gap_max    = 3;
    rand_base  = FIT_BASE;
    rand_lines = FIT_LINES;
    random_mode = 1'b1;
    tick(400);
    random_mode = 1'b0;
    reset_left  = 3;
    tick(1);
    count_before = refills(line);
    fetch(0, line);
    tick(6);
    wait_ports();
    expect_true(port_ta[0] == reset_release, "no request in the first cycle after reset");
    expect_true(last_miss[0] && refills(line) == count_before + 1, "line survived reset");
    random_mode = 1'b1;
    tick(400);
    random_mode = 1'b0;
    end_test();
  endtask

  // RANDOM TESTS
  task automatic run_random(int unsigned base, int lines, int responses);
    int target = responses_checked + responses;
    int guard = 0;
    rand_base  = base;
    rand_lines = lines;
    for (int port = 0; port < PORTS; port++) port_pc[port] = $urandom_range(0, lines - 1);
    random_mode = 1'b1;
    while (responses_checked < target && guard < 200000) begin
      tick(1);
      guard++;
    end
    random_mode = 1'b0;
    if (responses_checked < target) begin
      fail($sformatf(
           "random traffic stalled: out %b valid %b waiting %b parked %b slots %b/%b mem %0d",
           {
             port_out[3], port_out[2], port_out[1], port_out[0]
           },
           req_valid,
           dut.waiting_reg,
           dut.parked_reg,
           dut.slot_busy,
           dut.u_refill.issued_reg,
           mem_q.size()
           ));
      $display(
          "debug: req_valid %b hold %b/%b order %0d head %b fill %b noinstall %b lines %h %h ports %h %h %h %h",
          refill_req_valid, dut.u_refill.hold_reg, dut.u_refill.hold_slot_reg,
          dut.u_refill.order_count_reg, dut.u_refill.order_head_reg, dut.u_refill.fill_valid_reg,
          dut.u_refill.noinstall_reg, dut.u_refill.line_reg[26:0], dut.u_refill.line_reg[53:27],
          dut.port_line_reg[26:0], dut.port_line_reg[53:27], dut.port_line_reg[80:54],
          dut.port_line_reg[107:81]);
    end
  endtask

  // With one line per set and no fence or error, every line is refilled
  // at most once, so hits, waits and prefetches never fetch a line twice.
  task automatic test_random_fit();
    int over = 0;
    int unsigned line;
    begin_test("random_fit_no_evictions");
    apply_reset(2);
    refill_count.delete();
    lat_min   = 5;
    lat_max   = 60;
    ready_pct = 70;
    gap_pct   = 10;
    gap_max   = 3;
    run_random(FIT_BASE + 64, FIT_LINES, 3000);
    wait_quiet();
    if (refill_count.first(line)) begin
      do begin if (refill_count[line] > 1) over++;
          end while (refill_count.next(line));
    end
    expect_true(over == 0, $sformatf("%0d lines refilled more than once", over));
    end_test();
  endtask

  task automatic test_random_evict_errors();
    begin_test("random_evict_errors");
    lat_min    = 1;
    lat_max    = 120;
    ready_pct  = 60;
    gap_pct    = 20;
    gap_max    = 4;
    window_pct = 3;
    run_random(BAD_BASE, BAD_LINES, 4000);
    end_test();
  endtask

  task automatic test_random_fence_i();
    begin_test("random_fence_i");
    lat_min        = 1;
    lat_max        = 120;
    ready_pct      = 70;
    gap_pct        = 10;
    gap_max        = 4;
    window_pct     = 2;
    fence_permille = 2;
    run_random(BAD_BASE, 96, 3000);
    fence_permille = 0;
    end_test();
  endtask

  task automatic test_random_resets();
    begin_test("random_resets");
    lat_min        = 1;
    lat_max        = 80;
    ready_pct      = 70;
    gap_pct        = 10;
    gap_max        = 4;
    window_pct     = 2;
    fence_permille = 4;
    reset_permille = 2;
    run_random(BAD_BASE, 256, 4000);
    fence_permille = 0;
    reset_permille = 0;
    end_test();
  endtask

  initial begin
    $display("tb_icache: start");
    test_first_cycle_after_reset();
    test_hit_timing();
    test_contention();
    test_hit_under_miss();
    test_same_line_miss();
    test_prefetch();
    test_demand_busy();
    test_fence_prefetch_fresh_request();
    test_fence_prefetch_waiting_port();
    test_replacement();
    test_fill_under_rotating_hits();
    test_refill_errors();
    test_window_fault();
    test_reset_mid_traffic();
    test_random_fit();
    test_random_evict_errors();
    test_random_fence_i();
    test_random_resets();

    $display("tb_icache: %0d responses checked", responses_checked);
    $display("icache: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "icache unit test failed");
    $finish;
  end

endmodule
