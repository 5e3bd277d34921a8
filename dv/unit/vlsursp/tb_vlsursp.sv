// Unit test of tri_vlsu_rsp: out-of-order responses on many lanes, write backpressure and errors.
`include "tri_defs.vh"

module tb_vlsursp;

  localparam int Lanes = `TRI_VLSU_RSP_LANES;
  localparam int RspW = `TRI_RSP_W;
  localparam int Tags = 16;
  localparam int Watchdog = 400000;
  localparam int QuietCycles = Tags + 4;  // answered stores retire one per cycle
  localparam int StreamLatency = 9;
  localparam int StallCycles = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic alloc_ready;
  logic [3:0] alloc_tag;
  logic alloc_valid;
  logic alloc_load;
  logic [4:0] alloc_reg;
  logic [3:0] alloc_reg_offset;
  logic [1:0] alloc_word_offset;
  logic [2:0] alloc_bytes;
  logic alloc_reg_last;
  logic [1:0] alloc_slot;
  logic [29:0] alloc_addr;
  logic [Lanes-1:0] s_mem_rsp_valid;
  logic [Lanes*RspW-1:0] s_mem_rsp;
  logic m_wr_valid;
  logic s_wr_grant;
  logic [4:0] m_wr_reg;
  logic [127:0] m_wr_data;
  logic [15:0] m_wr_be;
  logic m_wr_last;
  logic [1:0] m_wr_slot;
  logic store_free_valid;
  logic [1:0] store_free_slot;
  logic probe_match;
  logic empty;
  logic buserr_valid;
  logic [31:0] buserr_addr;

  logic grant_enable;

  assign s_wr_grant = m_wr_valid && grant_enable;

  tri_vlsu_rsp u_rsp (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_ready      (alloc_ready),
      .alloc_tag        (alloc_tag),
      .alloc_valid      (alloc_valid),
      .alloc_load       (alloc_load),
      .alloc_reg        (alloc_reg),
      .alloc_reg_offset (alloc_reg_offset),
      .alloc_word_offset(alloc_word_offset),
      .alloc_bytes      (alloc_bytes),
      .alloc_reg_last   (alloc_reg_last),
      .alloc_slot       (alloc_slot),
      .alloc_addr       (alloc_addr),
      .s_mem_rsp_valid  (s_mem_rsp_valid),
      .s_mem_rsp        (s_mem_rsp),
      .m_wr_valid       (m_wr_valid),
      .s_wr_grant       (s_wr_grant),
      .m_wr_reg         (m_wr_reg),
      .m_wr_data        (m_wr_data),
      .m_wr_be          (m_wr_be),
      .m_wr_last        (m_wr_last),
      .m_wr_slot        (m_wr_slot),
      .store_free_valid (store_free_valid),
      .store_free_slot  (store_free_slot),
      .empty            (empty),
      .buserr_valid     (buserr_valid),
      .buserr_addr      (buserr_addr),
      .probe_word       (alloc_addr),
      .probe_store      (1'b1),
      .probe_match      (probe_match)
  );

  // UNIT-LEVEL CHECKER
  // The checker of the whole unit watches the same traffic, with each
  // allocation standing for its request.
  logic req_valid;
  logic [`TRI_REQ_W-1:0] req;
  logic done_valid;

  tri_vlsu_checker u_unit_checker (
      .clk            (clk),
      .rst_n          (rst_n),
      .m_wr_valid     (m_wr_valid),
      .s_wr_grant     (s_wr_grant),
      .m_wr_data      (m_wr_data),
      .m_wr_be        (m_wr_be),
      .m_wr_slot      (m_wr_slot),
      .m_done         (done_valid),
      .m_done_valid   (done_valid),
      .m_done_slot    (2'd0),
      .alloc_fire     (alloc_valid && alloc_ready),
      .alloc_tag      (alloc_tag),
      .alloc_slot     (alloc_slot),
      .m_mem_req_valid(req_valid),
      .m_mem_req_ready(1'b1),
      .m_mem_req_dest (`TRI_DEST_BANK),
      .m_mem_req      (req),
      .s_mem_rsp_valid(s_mem_rsp_valid),
      .s_mem_rsp      (s_mem_rsp),
      .buserr_valid   (buserr_valid)
  );

  always #5 clk = ~clk;

  // MODEL
  typedef struct {
    int number;
    bit load;
    logic [4:0] register;
    int reg_offset;
    int word_offset;
    int bytes;
    bit last;
    logic [1:0] slot;
    logic [29:0] addr;
    logic [31:0] data;
    bit err;
    longint due;
    bit answered;
  } access_t;

  typedef struct {
    logic [4:0] register;
    logic [127:0] data;
    logic [15:0] be;
    bit last;
    logic [1:0] slot;
    int number;
  } write_t;

  access_t in_flight[Tags];
  bit tag_busy[Tags];
  write_t writes[$];
  logic [31:0] buserrs[$];
  int expected_tag;
  int unanswered;

  // Register bytes reg_offset.. take the accessed bytes of the word from word_offset on.
  function automatic write_t expected_write(access_t a);
    write_t w;
    w.register = a.register;
    w.slot = a.slot;
    w.data = '0;
    w.be = '0;
    for (int k = 0; k < a.bytes; k++) begin
      w.be[a.reg_offset+k] = 1'b1;
      w.data[8*(a.reg_offset+k)+:8] = a.data[8*(a.word_offset+k)+:8];
    end
    w.last   = a.last;
    w.number = a.number;
    return w;
  endfunction

  // PHASE SETTINGS
  string phase_name;
  int phase_failed;
  int passed = 0;
  int failed = 0;
  int alloc_percent;
  int load_percent;
  int grant_percent;
  int err_percent;
  int delay_min;
  int delay_max;
  int lanes_min;
  int lanes_max;
  bit in_order;
  int hold_responses;
  longint cycle = 0;
  int allocated = 0;
  int numbered = 0;

  task automatic fail(string what);
    phase_failed++;
    if (phase_failed <= 10) $display("CASE %s: FAIL %s (cycle %0d)", phase_name, what, cycle);
  endtask

  // WRITE HOLD
  logic held_valid = 1'b0;
  logic [4:0] held_reg;
  logic [127:0] held_data;
  logic [15:0] held_be;
  logic held_last;

  // STREAM MEASUREMENT
  longint first_write;
  longint last_write;
  int write_count;
  bit reached_full;
  int quiet;
  longint phase_start;
  int phase_accesses;
  int phase_writes;
  int phase_buserrs;

  task automatic observe();
    // a refused write stays unchanged
    if (held_valid) begin
      if (!m_wr_valid) fail("write withdrawn before its grant");
      else if (m_wr_reg !== held_reg || m_wr_data !== held_data || m_wr_be !== held_be ||
               m_wr_last !== held_last)
        fail("write changed before its grant");
    end

    if (buserr_valid) begin
      phase_buserrs++;
      if (buserrs.size() == 0) fail($sformatf("unexpected bus error at %h", buserr_addr));
      else begin
        logic [31:0] addr = buserrs.pop_front();
        if (buserr_addr !== addr)
          fail($sformatf("bus error at %h, expected %h", buserr_addr, addr));
      end
    end

    if ((unanswered != 0 || writes.size() != 0) && empty) fail("empty with accesses in flight");
    if (unanswered == 0 && writes.size() == 0) quiet++;
    else quiet = 0;
    if (quiet > QuietCycles && !empty) fail("not empty after every access completed");

    if (unanswered == Tags && alloc_ready) fail("alloc_ready with 16 tags unanswered");
    if (unanswered == Tags) reached_full = 1;
  endtask

  task automatic drive_alloc(int remaining);
    access_t a;
    alloc_valid = 1'b0;
    req_valid = 1'b0;
    alloc_load = 1'($urandom());
    alloc_reg = 5'($urandom());
    alloc_reg_offset = 4'($urandom());
    alloc_word_offset = 2'($urandom());
    alloc_bytes = 3'($urandom());
    alloc_reg_last = 1'($urandom());
    alloc_slot = 2'($urandom());
    alloc_addr = 30'($urandom());
    if (remaining == 0 || !alloc_ready || $urandom_range(0, 99) >= alloc_percent) return;

    if (alloc_tag !== 4'(expected_tag))
      fail($sformatf("tag %0d, expected %0d", alloc_tag, expected_tag));
    a.number = numbered++;
    a.load = $urandom_range(0, 99) < load_percent;
    a.register = 5'($urandom());
    a.bytes = $urandom_range(1, 4);
    a.word_offset = $urandom_range(0, 4 - a.bytes);
    a.reg_offset = $urandom_range(0, 16 - a.bytes);
    a.last = 1'($urandom());
    a.slot = 2'($urandom());
    a.addr = 30'($urandom());
    a.data = $urandom();
    a.err = $urandom_range(0, 99) < err_percent;
    a.answered = 0;
    if (in_order) a.due = cycle + StreamLatency;
    else a.due = cycle + $urandom_range(delay_min, delay_max);

    req_valid = 1'b1;
    req = {$urandom(), $urandom(), $urandom()};
    req[`TRI_REQ_TAG_LSB+:`TRI_TAG_W] = 5'(expected_tag);
    req[`TRI_REQ_SRC_LSB+:`TRI_SRC_W] = `TRI_SRC_VLSU_BASE;
    req[`TRI_REQ_CLS_LSB] = `TRI_CLS_BULK;
    req[`TRI_REQ_OP_LSB+:`TRI_OP_W] = a.load ? `TRI_OP_READ : `TRI_OP_WRITE;
    alloc_valid = 1'b1;
    alloc_load = a.load;
    alloc_reg = a.register;
    alloc_reg_offset = 4'(a.reg_offset);
    alloc_word_offset = 2'(a.word_offset);
    alloc_bytes = 3'(a.bytes);
    alloc_reg_last = a.last;
    alloc_slot = a.slot;
    alloc_addr = a.addr;

    if (tag_busy[expected_tag]) fail($sformatf("tag %0d allocated twice", expected_tag));
    in_flight[expected_tag] = a;
    tag_busy[expected_tag]  = 1;
    if (a.load) writes.push_back(expected_write(a));
    if (a.err) buserrs.push_back({a.addr, 2'b00});
    expected_tag = (expected_tag + 1) % Tags;
    unanswered++;
    allocated++;
  endtask

  task automatic drive_responses();
    int due_tags[$];
    int lanes[$];
    int count;
    logic [RspW-1:0] rsp;

    for (int l = 0; l < Lanes; l++) begin
      s_mem_rsp[l*RspW+:RspW] = {$urandom(), $urandom()};
      lanes.push_back(l);
    end
    s_mem_rsp_valid = '0;
    if (hold_responses > 0) return;

    for (int t = 0; t < Tags; t++)
      if (tag_busy[t] && !in_flight[t].answered && in_flight[t].due <= cycle) due_tags.push_back(t);
    if (due_tags.size() == 0) return;
    due_tags.shuffle();
    lanes.shuffle();
    count = $urandom_range(lanes_min, lanes_max);
    if (count > due_tags.size()) count = due_tags.size();

    for (int k = 0; k < count; k++) begin
      access_t a = in_flight[due_tags[k]];
      rsp = {$urandom(), $urandom()};
      rsp[`TRI_RSP_TAG_LSB+:`TRI_TAG_W] = 5'(due_tags[k]);
      rsp[`TRI_RSP_SRC_LSB+:`TRI_SRC_W] = `TRI_SRC_VLSU_BASE + 6'($urandom_range(0, 15));
      rsp[`TRI_RSP_CLS_LSB] = `TRI_CLS_BULK;
      rsp[`TRI_RSP_ERR_LSB] = a.err;
      rsp[`TRI_RSP_DATA_LSB+:32] = a.data;
      s_mem_rsp[lanes[k]*RspW+:RspW] = rsp;
      s_mem_rsp_valid[lanes[k]] = 1'b1;
      in_flight[due_tags[k]].answered = 1;
      unanswered--;
    end
  endtask

  // A load entry's tag is freed by its write, a store's by its response; the model
  // frees both at the response, which is all the tag check needs.
  task automatic retire_answered();
    for (int t = 0; t < Tags; t++) if (tag_busy[t] && in_flight[t].answered) tag_busy[t] = 0;
  endtask

  task automatic accept_write();
    write_t w;
    if (!(m_wr_valid && grant_enable)) return;
    write_count++;
    phase_writes++;
    if (write_count == 1) first_write = cycle;
    last_write = cycle;
    if (writes.size() == 0) begin
      fail("write without a load");
      return;
    end
    w = writes.pop_front();
    if (m_wr_slot !== w.slot) fail($sformatf("load %0d wrote with slot %0d", w.number, m_wr_slot));
    if (m_wr_reg !== w.register || m_wr_be !== w.be || m_wr_last !== w.last ||
        (m_wr_data & bytes_to_bits(
            w.be
        )) !== w.data)
      fail($sformatf(
           "load %0d wrote v%0d %h be %h last %b, expected v%0d %h be %h last %b",
           w.number,
           m_wr_reg,
           m_wr_data & bytes_to_bits(
               m_wr_be
           ),
           m_wr_be,
           m_wr_last,
           w.register,
           w.data,
           w.be,
           w.last
           ));
  endtask

  function automatic logic [127:0] bytes_to_bits(logic [15:0] be);
    logic [127:0] mask;
    for (int k = 0; k < 16; k++) mask[8*k+:8] = {8{be[k]}};
    return mask;
  endfunction

  // One cycle: check what the last edge produced, then drive the inputs that the next edge
  // takes, and update the model with them.
  task automatic step(int remaining);
    @(negedge clk);
    cycle++;
    observe();
    retire_answered();
    drive_alloc(remaining);
    drive_responses();
    if (hold_responses > 0) hold_responses--;
    grant_enable = $urandom_range(0, 99) < grant_percent;
    accept_write();
    held_valid = m_wr_valid && !grant_enable;
    held_reg   = m_wr_reg;
    held_data  = m_wr_data;
    held_be    = m_wr_be;
    held_last  = m_wr_last;
  endtask

  task automatic open_phase(string name);
    phase_name = name;
    phase_failed = 0;
    phase_start = cycle;
    phase_accesses = allocated;
    phase_writes = 0;
    phase_buserrs = 0;
  endtask

  task automatic run_phase(int accesses);
    int start = allocated;
    int drain = 0;
    int stalled = 0;
    write_count  = 0;
    reached_full = 0;
    while (allocated - start < accesses && stalled < StallCycles) begin
      int previous = allocated;
      step(accesses - (allocated - start));
      if (allocated == previous) stalled++;
      else stalled = 0;
    end
    if (stalled == StallCycles) fail("no tag allocated for too long");
    while ((unanswered != 0 || writes.size() != 0 || !empty) && drain < StallCycles) begin
      step(0);
      drain++;
    end
    repeat (QuietCycles + 2) step(0);
    done_valid = empty;
    step(0);
    done_valid = 1'b0;
    if (unanswered != 0 || writes.size() != 0) fail("accesses left at the end");
    if (buserrs.size() != 0) fail($sformatf("%0d bus errors never raised", buserrs.size()));
  endtask

  task automatic close_phase();
    $display("%s: %0d accesses, %0d writes, %0d bus errors in %0d cycles", phase_name,
             allocated - phase_accesses, phase_writes, phase_buserrs, cycle - phase_start);
    if (phase_failed == 0) passed++;
    else failed++;
  endtask

  initial begin
    void'($urandom(7));
    alloc_valid = 0;
    alloc_load = 0;
    alloc_reg = 0;
    alloc_reg_offset = 0;
    alloc_word_offset = 0;
    alloc_bytes = 0;
    alloc_reg_last = 0;
    alloc_slot = 0;
    alloc_addr = 0;
    s_mem_rsp_valid = 0;
    s_mem_rsp = 0;
    grant_enable = 0;
    req_valid = 0;
    req = 0;
    done_valid = 0;
    expected_tag = 0;
    unanswered = 0;
    hold_responses = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // RANDOM ORDER
    alloc_percent = 80;
    load_percent = 70;
    grant_percent = 70;
    err_percent = 5;
    delay_min = 1;
    delay_max = 30;
    lanes_min = 1;
    lanes_max = Lanes;
    in_order = 0;
    open_phase("random_order");
    run_phase(3000);
    close_phase();

    // MANY LANES AT ONCE
    // Sixteen requests are held back, then answered together in one cycle.
    alloc_percent = 100;
    grant_percent = 100;
    err_percent = 10;
    delay_min = 1;
    delay_max = 1;
    lanes_min = Lanes;
    open_phase("all_lanes");
    for (int round = 0; round < 20; round++) begin
      hold_responses = 24;
      run_phase(16);
      if (!reached_full) fail("sixteen tags never in flight");
    end
    close_phase();

    // WRITE BACKPRESSURE
    alloc_percent = 90;
    load_percent = 100;
    grant_percent = 15;
    err_percent = 3;
    delay_min = 1;
    delay_max = 12;
    lanes_max = 4;
    open_phase("backpressure");
    lanes_min = 1;
    run_phase(800);
    close_phase();

    // STORES AND ERRORS
    load_percent = 20;
    grant_percent = 60;
    err_percent = 40;
    delay_min = 2;
    delay_max = 20;
    lanes_max = 8;
    open_phase("stores_errors");
    run_phase(800);
    close_phase();

    // STREAMING LOADS
    // In-order responses after a fixed latency must give one write per cycle.
    alloc_percent = 100;
    load_percent = 100;
    grant_percent = 100;
    err_percent = 0;
    in_order = 1;
    open_phase("stream");
    run_phase(400);
    if (write_count != 400 || last_write - first_write != 399)
      fail($sformatf("%0d writes took %0d cycles", write_count, last_write - first_write + 1));
    close_phase();

    $display("vlsursp: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "vlsursp: %0d cases failed", failed);
    $finish;
  end

  initial begin
    #(Watchdog * 10);
    $display("CASE watchdog: FAIL simulation ran past %0d cycles", Watchdog);
    $display("vlsursp: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "vlsursp: watchdog");
  end

endmodule
