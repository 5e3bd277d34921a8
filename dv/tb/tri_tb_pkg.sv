package tri_tb_pkg;

  // WINDOW AND REGISTERS
  localparam logic [31:0] WINDOW_BASE = 32'h1000_0000;
  localparam logic [19:0] REGS = 20'h8_0000;
  localparam logic [19:0] CTRL = REGS + 20'h0_0000;
  localparam logic [19:0] SYNC = REGS + 20'h0_1000;
  localparam logic [19:0] DMA = REGS + 20'h0_2000;

  localparam logic [19:0] CTRL_ID = CTRL + 20'h000;
  localparam logic [19:0] CTRL_CONFIG = CTRL + 20'h004;
  localparam logic [19:0] CTRL_FETCH_EN = CTRL + 20'h008;
  localparam logic [19:0] CTRL_ERR_STATUS = CTRL + 20'h00C;
  localparam logic [19:0] CTRL_ERR_IRQ_EN = CTRL + 20'h010;
  localparam logic [19:0] CTRL_ECC_CE_COUNT = CTRL + 20'h014;
  localparam logic [19:0] CTRL_ECC_UE_COUNT = CTRL + 20'h018;
  localparam logic [19:0] CTRL_ECC_LAST_ADDR = CTRL + 20'h01C;
  localparam logic [19:0] CTRL_BUSERR_ADDR = CTRL + 20'h020;
  localparam logic [19:0] CTRL_BUSERR_HART = CTRL + 20'h024;
  localparam logic [19:0] CTRL_ECC_INJ_CTRL = CTRL + 20'h028;
  localparam logic [19:0] CTRL_ECC_INJ_MASK = CTRL + 20'h02C;
  localparam logic [19:0] CTRL_ECC_INJ_CHECK = CTRL + 20'h030;
  localparam logic [19:0] CTRL_BOOT_ADDR = CTRL + 20'h040;
  localparam logic [19:0] CTRL_REGION = CTRL + 20'h080;
  localparam logic [19:0] CTRL_PERF = CTRL + 20'h400;

  localparam logic [19:0] SYNC_MTIME_LO = SYNC + 20'h000;
  localparam logic [19:0] SYNC_MTIME_HI = SYNC + 20'h004;
  localparam logic [19:0] SYNC_EVENT_SEND = SYNC + 20'h010;
  localparam logic [19:0] SYNC_MSIP = SYNC + 20'h100;
  localparam logic [19:0] SYNC_MTIMECMP = SYNC + 20'h200;
  localparam logic [19:0] SYNC_BAR = SYNC + 20'h400;

  localparam logic [31:0] ID_VALUE = 32'h5452_4931;

  // MAILBOX (last 4 KiB of the scratchpad)
  localparam logic [19:0] MBOX = 20'h7_F000;
  localparam logic [19:0] MBOX_STATUS = MBOX + 20'h000;  // one word per hart
  localparam logic [19:0] MBOX_VALUE = MBOX + 20'h040;  // one word per hart
  localparam logic [19:0] MBOX_HART_REQ = MBOX + 20'h080;  // hart to testbench
  localparam logic [19:0] MBOX_TB_ACK = MBOX + 20'h0C0;  // testbench to hart
  localparam logic [19:0] MBOX_ARG = MBOX + 20'h100;  // testbench to hart
  localparam logic [19:0] STATE_BASE = 20'h7_8000;  // one area per hart, from tri_finish
  localparam int STATE_STRIDE = 'h400;
  localparam int STATE_BYTES = 'h300;
  localparam logic [31:0] MBOX_PASS = 32'h0000_600D;
  localparam logic [31:0] MBOX_FAIL = 32'h0BAD_0000;
  localparam logic [31:0] MBOX_TRAP = 32'h0BAD_C000;

  // AXI CODES
  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_EXOKAY = 2'd1;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;

  // SCORE
  int case_errors;
  int total_errors;
  longint unsigned cycle;

  // The simulator copies package functions and module tasks into every call site, but keeps
  // class methods as one body, so the reports and the host transactions live in classes.
  class tb_log;
    static function void error(string msg);
      case_errors++;
      total_errors++;
      if (case_errors <= 20) $display("[%0d] ERROR: %s", cycle, msg);
      $fflush();
    endfunction

    static function void info(string msg);
      $display("[%0d] %s", cycle, msg);
      $fflush();
    endfunction
  endclass

  function automatic void tb_error(string msg);
    tb_log::error(msg);
  endfunction

  function automatic void tb_info(string msg);
    tb_log::info(msg);
  endfunction

  // AXI BEAT ADDRESS
  function automatic logic [31:0] beat_addr(logic [31:0] addr, logic [2:0] size, logic [7:0] len,
                                            logic [1:0] burst, int beat);
    logic [31:0] bytes;
    logic [31:0] aligned;
    logic [31:0] wrap_bytes;
    logic [31:0] wrap_base;
    logic [31:0] next;
    bytes   = 32'd1 << size;
    aligned = addr & ~(bytes - 1);
    case (burst)
      BURST_FIXED: return addr;
      BURST_WRAP: begin
        wrap_bytes = bytes * (32'(len) + 1);
        wrap_base = addr & ~(wrap_bytes - 1);
        next = aligned + bytes * beat;
        return wrap_base + ((next - wrap_base) & (wrap_bytes - 1));
      end
      default: return (beat == 0) ? addr : aligned + bytes * beat;
    endcase
  endfunction

  // LATENCY STATISTICS (filled by the bound core monitors)
  localparam int LAT_LIMIT = 40;
  int lat_max_all;  // any scalar load or AMO, any hart
  int lat_max_store;
  int lat_local_min, lat_local_max, lat_local_n;  // uncontended window only
  int lat_remote_min, lat_remote_max, lat_remote_n;
  int lat_over_limit;
  int rsp_errors;  // spurious or missing responses at a core port
  bit lat_uncontended;  // testbench marks single-hart windows
  // address use: gap between a load and the next load presented within ADDR_USE_WINDOW cycles
  localparam int ADDR_USE_WINDOW = 12;
  bit addr_use_on;
  int addr_use_local_min, addr_use_local_max, addr_use_local_n;
  int addr_use_remote_min, addr_use_remote_max, addr_use_remote_n;
  longint unsigned lat_requests;

  // BARRIER AND WFI OBSERVATION
  longint unsigned event_cycle[16];  // last event_pulse seen at the core port
  longint unsigned wfi_retire_cycle[16];
  longint unsigned wfi_enter_cycle[16];
  int release_max;  // WFI retire minus (event pulse - 2)
  int release_n;
  int wfi_same_cycle_hits;  // pulse in the first cycle a WFI sits in execute, where it starts to wait
  int wfi_inflight_hits;  // pulse while a WFI was in the pipeline
  longint unsigned trace_retired[16];
  longint unsigned fence_i_cycle;  // last FENCE.I pulse of any hart
  // Barrier leaves: the first WFI a hart retires after a BAR_ARRIVE store must
  // follow a release, taken from the generation registers of tri_sync, that
  // includes the hart and came after the store
  bit barrier_leave_on;
  longint unsigned bar_release_cycle[16];
  int barrier_releases;
  int barrier_leaves;
  int barrier_early_leaves;

  function automatic void clear_stats();
    lat_max_all = 0;
    lat_max_store = 0;
    lat_local_min = 1 << 30;
    lat_local_max = 0;
    lat_local_n = 0;
    lat_remote_min = 1 << 30;
    lat_remote_max = 0;
    lat_remote_n = 0;
    lat_over_limit = 0;
    rsp_errors = 0;
    lat_requests = 0;
    addr_use_local_min = 1 << 30;
    addr_use_local_max = 0;
    addr_use_local_n = 0;
    addr_use_remote_min = 1 << 30;
    addr_use_remote_max = 0;
    addr_use_remote_n = 0;
    release_max = 0;
    release_n = 0;
    wfi_same_cycle_hits = 0;
    wfi_inflight_hits = 0;
    barrier_releases = 0;
    barrier_leaves = 0;
    barrier_early_leaves = 0;
    for (int h = 0; h < 16; h++) begin
      event_cycle[h] = 0;
      wfi_retire_cycle[h] = 0;
      wfi_enter_cycle[h] = 0;
      trace_retired[h] = 0;
      bar_release_cycle[h] = 0;
    end
  endfunction

  // Tile of a window offset under the default (word-interleaved) map. The
  // latency windows only touch words outside every 2D region.
  function automatic int default_tile(logic [31:0] addr);
    return int'(addr[6:5]);
  endfunction

  // DMA OBSERVATION (bound monitors)
  longint unsigned dma_abort_cycle[2];
  int dma_abort_corr_banks[2];  // banks with a queued correction when the abort was performed
  int corr_pending_banks;
  int wfifo_busy_banks;  // banks whose write FIFO held an entry at the last edge
  // DMA read quads, from tri_dma_quad_mon
  int dma_quad_reads[2];
  int dma_quad_disordered[2];  // some word before a lower lane's word
  int dma_quad_reversed[2];  // four words, each lane strictly before the one below it
  int dma_four_tile_cycles[2];  // read responses from all four tiles in one cycle
  // Read quad words per channel, tile and lane: cycles from the quad's grant
  // to the word's response, and the first and last read quad grant
  longint unsigned dma_word_latency_sum[2][4][4];
  int dma_word_latency_count[2][4][4];
  int dma_word_latency_min[2][4][4];
  int dma_word_latency_max[2][4][4];
  longint unsigned dma_read_first_grant[2];
  longint unsigned dma_read_last_grant[2];
  longint unsigned dma_word_read_cycle[2][int];  // {bank, row} -> last read quad grant
  // Quad departures: cycles with a quad waiting at the lanes and cycles in
  // which one left, and the channel of the quad waiting now
  longint unsigned dma_quad_waiting_cycles;
  longint unsigned dma_quad_departures;
  int dma_quad_waiting_channel;  // -1 when no quad waits unserved
  int dma_words_owed[2];  // scratchpad requests without a response
  longint unsigned dma_last_grant[2];
  longint unsigned dma_last_rsp[2];
  // Bank arbiters, from tri_bulk_wait_mon: longest wait of a bulk head
  // below the system node lane, the lane's own, and system node grants made
  // while a lower head waited
  int bulk_lower_wait_max;
  int bulk_node_wait_max;
  longint unsigned bulk_node_over_lower;

  // SCALAR GRANT CENSUS
  // tri_grant_mon logs every scalar grant at the banks of census_tile while
  // census_on is set, with the address the core presented for that slot.
  typedef struct {
    longint unsigned cycle;
    int bank;
    int hart;
    logic [3:0] op;
    logic [31:0] addr;
  } grant_t;
  bit census_on;
  int census_tile;
  grant_t census_grants[$];
  logic [31:0] core_slot_addr[16][2];  // address of the request in each core slot

  // ONE AXI BURST (memory model and host master bookkeeping)
  class axi_burst;
    int id;
    logic [31:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    longint unsigned due;
    longint unsigned issued;
    int beat;
    bit complete;
    bit aborted;  // abandoned by a reset
    bit lock;
    logic [127:0] data[$];
    logic [15:0] strb[$];
    logic [1:0] resp[$];

    // Bus lane of byte k of the beat at beat_address, on a bus of bus_bytes bytes
    function int lane(logic [31:0] beat_address, int k, int bus_bytes);
      int n;
      n = 1 << size;
      return int'(((beat_address & ~(32'(n) - 1)) + k) % bus_bytes);
    endfunction

    // Lays the bytes of every beat into their lanes of a bus of bus_bytes bytes.
    function void pack(logic [7:0] bytes[$], bit enables[$], int bus_bytes);
      int n;
      n = 1 << size;
      for (int beat = 0; beat <= int'(len); beat++) begin
        logic [ 31:0] a;
        logic [127:0] beat_data;
        logic [ 15:0] beat_strb;
        a = beat_addr(addr, size, len, burst, beat);
        beat_data = '0;
        beat_strb = '0;
        for (int k = 0; k < n; k++) begin
          beat_data[8*lane(a, k, bus_bytes)+:8] = bytes[beat*n+k];
          beat_strb[lane(a, k, bus_bytes)] = enables[beat*n+k];
        end
        data.push_back(beat_data);
        strb.push_back(beat_strb);
      end
    endfunction

    // The bytes of every beat in address order, as a read returned them.
    function void unpack(int bus_bytes, output logic [7:0] bytes[$]);
      int n;
      n = 1 << size;
      bytes.delete();
      for (int beat = 0; beat <= int'(len); beat++) begin
        logic [31:0] a;
        a = beat_addr(addr, size, len, burst, beat);
        for (int k = 0; k < n; k++) bytes.push_back(data[beat][8*lane(a, k, bus_bytes)+:8]);
      end
    endfunction
  endclass

  // HOST TRANSACTIONS
  // tri_axi_host drives its channels from these queues and raises clock_done once it has
  // handled each clock edge, so a transaction sees its completion in the same cycle.
  class axi_host_port;
    int bus_bytes;
    axi_burst aw_q[$];  // waiting for the AW handshake
    axi_burst w_q[$];  // waiting for their W beats, in AW order
    axi_burst ar_q[$];
    event clock_done;

    function new(int bus_bytes);
      this.bus_bytes = bus_bytes;
    endfunction

    function axi_burst burst_of(logic [31:0] addr, logic [2:0] size, logic [7:0] len,
                                logic [1:0] burst, int id, bit lock);
      axi_burst b;
      b = new();
      b.id = id;
      b.addr = addr;
      b.size = size;
      b.len = len;
      b.burst = burst;
      b.lock = lock;
      b.issued = cycle;
      return b;
    endfunction

    // As write, with one enable per data byte (sparse and empty strobes).
    task write_strobed(logic [31:0] addr, logic [2:0] size, logic [7:0] len, logic [1:0] burst,
                       logic [7:0] bytes[$], bit enables[$], int id, output logic [1:0] resp,
                       input bit lock = 0);
      axi_burst b;
      if ((addr & ((32'd1 << size) - 1)) != 0)
        tb_error($sformatf("host write at %h not aligned to its size %0d", addr, size));
      b = burst_of(addr, size, len, burst, id, lock);
      b.pack(bytes, enables, bus_bytes);
      aw_q.push_back(b);
      w_q.push_back(b);
      while (!b.complete) @(clock_done);
      resp = b.aborted ? 2'bxx : b.resp[0];
    endtask

    task write(logic [31:0] addr, logic [2:0] size, logic [7:0] len, logic [1:0] burst,
               logic [7:0] bytes[$], int id, output logic [1:0] resp, input bit lock = 0);
      bit enables[$];
      for (int k = 0; k < bytes.size(); k++) enables.push_back(1'b1);
      write_strobed(addr, size, len, burst, bytes, enables, id, resp, lock);
    endtask

    task read(logic [31:0] addr, logic [2:0] size, logic [7:0] len, logic [1:0] burst,
              output logic [7:0] bytes[$], input int id, output logic [1:0] resp[$],
              input bit lock = 0);
      axi_burst b;
      b = burst_of(addr, size, len, burst, id, lock);
      ar_q.push_back(b);
      while (!b.complete) @(clock_done);
      bytes.delete();
      resp = b.resp;
      if (b.aborted) return;
      b.unpack(bus_bytes, bytes);
    endtask

    // Word access at a window offset; an unexpected response is an error.
    task write32(logic [19:0] offset, logic [31:0] value, logic [1:0] expect_resp);
      logic [7:0] bytes[$];
      logic [1:0] resp;
      for (int k = 0; k < 4; k++) bytes.push_back(value[8*k+:8]);
      write(WINDOW_BASE | 32'(offset), 3'd2, 8'd0, BURST_INCR, bytes, 0, resp);
      if (resp !== expect_resp)
        tb_error($sformatf("s_axi write %h: resp %0d, expected %0d", offset, resp, expect_resp));
    endtask

    task read32(logic [19:0] offset, output logic [31:0] value, input logic [1:0] expect_resp);
      logic [7:0] bytes[$];
      logic [1:0] resp [$];
      read(WINDOW_BASE | 32'(offset), 3'd2, 8'd0, BURST_INCR, bytes, 0, resp);
      value = 'x;
      if (bytes.size() == 4) value = {bytes[3], bytes[2], bytes[1], bytes[0]};
      if (resp.size() != 1 || resp[0] !== expect_resp)
        tb_error($sformatf("s_axi read %h: resp %0d, expected %0d", offset,
                           resp.size() ? resp[0] : 2'bxx, expect_resp));
    endtask

    // Writes a byte image with 64-bit INCR bursts of up to 16 beats, and single transfers of
    // the widest aligned size at the edges. A block that starts or ends inside a word writes
    // that word partly, which the bank performs as a read-modify-write.
    task write_block(logic [19:0] offset, logic [7:0] bytes[$]);
      int pos;
      pos = 0;
      while (pos < bytes.size()) begin
        logic [31:0] a;
        logic [7:0] chunk[$];
        logic [1:0] resp;
        int beats;
        int size;
        a = WINDOW_BASE | 32'(offset) + pos;
        chunk.delete();
        if ((a & 7) == 0 && bytes.size() - pos >= 16) begin
          beats = (bytes.size() - pos) / 8;
          if (beats > 16) beats = 16;
          if (beats > (4096 - (a & 12'hFFF)) / 8) beats = (4096 - (a & 12'hFFF)) / 8;
          for (int k = 0; k < beats * 8; k++) chunk.push_back(bytes[pos+k]);
          write(a, 3'd3, 8'(beats - 1), BURST_INCR, chunk, 1, resp);
          pos += beats * 8;
        end else begin
          size = 3;
          while (size > 0 && ((a & ((1 << size) - 1)) != 0 || bytes.size() - pos < (1 << size)))
          size--;
          for (int k = 0; k < (1 << size); k++) chunk.push_back(bytes[pos+k]);
          write(a, 3'(size), 8'd0, BURST_INCR, chunk, 1, resp);
          pos += 1 << size;
        end
        if (resp !== RESP_OKAY) tb_error($sformatf("s_axi block write at %h: resp %0d", a, resp));
      end
    endtask
  endclass

  // DETERMINISTIC RANDOM SOURCE
  // xorshift64, so every model draws from its own seeded stream and a run
  // does not depend on the simulator's process scheduling
  class tb_rng;
    longint unsigned state;
    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
    endfunction
    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[31:0];
    endfunction
    function int unsigned below(int unsigned n);
      return (n == 0) ? 0 : next() % n;
    endfunction
    function bit percent(int unsigned p);
      return below(100) < p;
    endfunction
  endclass

endpackage
