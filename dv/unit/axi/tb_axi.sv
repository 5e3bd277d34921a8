class axi_txn;
  bit                 write;
  int unsigned        id;
  int unsigned        offset;
  int unsigned        upper;
  int unsigned        len;
  int unsigned        size;
  int unsigned        burst;
  bit                 lock;
  logic        [63:0] wdata     [$];
  logic        [ 7:0] wstrb     [$];
  logic        [63:0] exp_data  [$];
  logic        [ 7:0] exp_mask  [$];
  logic        [ 1:0] exp_resp  [$];
  logic        [ 1:0] exp_bresp;
  int unsigned        lo;
  int unsigned        hi;
  int unsigned        words;
  int unsigned        beat;
endclass

// A DMA burst as tri_dma presents it, with its write beats
class dma_burst;
  bit                 write;
  int unsigned        channel;
  logic        [31:0] addr;
  int unsigned        len;
  logic       [127:0] data      [$];
  logic        [15:0] strb      [$];
  int unsigned        beat;
endclass

// A system bus access as tri_dbg presents it
class sba_op;
  bit                 write;
  logic        [31:0] addr;
  logic        [ 2:0] size;
  logic       [127:0] data;
  logic        [15:0] strb;
  bit                 accepted;
endclass

// An AW seen on the master port, with the source it was taken from
class mem_write;
  logic     [ 3:0] id;
  logic     [31:0] addr;
  int unsigned     len;
  dma_burst        dma;
  sba_op           sba;
endclass

module tb_axi;

  localparam int ID_W = 4;
  localparam int NUM_IDS = 1 << ID_W;
  localparam int SPACE = 'h8_4000;  // scratchpad and the register blocks up to the debug module
  localparam int WORDS = SPACE / 4;
  localparam int MAX_INFLIGHT = 12;
  localparam int PHASE_TIMEOUT = 200000;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;
  localparam int FIXED = 0;
  localparam int INCR = 1;
  localparam int WRAP = 2;

  // Transaction shapes
  localparam int K_INCR = 0;
  localparam int K_NARROW = 1;
  localparam int K_UNALIGNED = 2;
  localparam int K_WRAP = 3;
  localparam int K_FIXED = 4;
  localparam int K_LONG = 5;
  localparam int K_REGS = 6;
  localparam int K_DECERR = 7;
  localparam int K_CROSS = 8;
  localparam int K_EXCL = 9;
  localparam int NUM_KINDS = 10;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic [3:0] m_axi_awid;
  logic [31:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready = 1'b0;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready = 1'b0;
  logic [3:0] m_axi_bid = '0;
  logic [1:0] m_axi_bresp = '0;
  logic m_axi_bvalid = 1'b0;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [31:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready = 1'b0;
  logic [3:0] m_axi_rid = '0;
  logic [127:0] m_axi_rdata = '0;
  logic [1:0] m_axi_rresp = '0;
  logic m_axi_rlast = 1'b0;
  logic m_axi_rvalid = 1'b0;
  logic m_axi_rready;
  logic [3:0] s_refill_req_valid = '0;
  logic [3:0] s_refill_req_ready;
  logic [127:0] s_refill_req_addr = '0;
  logic [3:0] s_refill_rsp_valid;
  logic [511:0] s_refill_rsp_data;
  logic [3:0] s_refill_rsp_last;
  logic [3:0] s_refill_rsp_err;
  logic [ID_W-1:0] s_axi_awid = '0;
  logic [31:0] s_axi_awaddr = '0;
  logic [7:0] s_axi_awlen = '0;
  logic [2:0] s_axi_awsize = '0;
  logic [1:0] s_axi_awburst = '0;
  logic s_axi_awlock = 1'b0;
  logic [3:0] s_axi_awcache = '0;
  logic [2:0] s_axi_awprot = '0;
  logic s_axi_awvalid = 1'b0;
  logic s_axi_awready;
  logic [63:0] s_axi_wdata = '0;
  logic [7:0] s_axi_wstrb = '0;
  logic s_axi_wlast = 1'b0;
  logic s_axi_wvalid = 1'b0;
  logic s_axi_wready;
  logic [ID_W-1:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic s_axi_bready = 1'b0;
  logic [ID_W-1:0] s_axi_arid = '0;
  logic [31:0] s_axi_araddr = '0;
  logic [7:0] s_axi_arlen = '0;
  logic [2:0] s_axi_arsize = '0;
  logic [1:0] s_axi_arburst = '0;
  logic s_axi_arlock = 1'b0;
  logic [3:0] s_axi_arcache = '0;
  logic [2:0] s_axi_arprot = '0;
  logic s_axi_arvalid = 1'b0;
  logic s_axi_arready;
  logic [ID_W-1:0] s_axi_rid;
  logic [63:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_rvalid;
  logic s_axi_rready = 1'b0;
  logic m_host_req_valid;
  logic m_host_req_ready = 1'b0;
  logic [19:0] m_host_req_addr;
  logic m_host_req_write;
  logic [3:0] m_host_req_be;
  logic [31:0] m_host_req_wdata;
  logic [4:0] m_host_req_tag;
  logic m_host_rsp_valid = 1'b0;
  logic [4:0] m_host_rsp_tag = '0;
  logic [31:0] m_host_rsp_data = '0;
  logic m_host_rsp_err = 1'b0;
  logic [1:0] s_dma_ar_valid = '0;
  logic [1:0] s_dma_ar_ready;
  logic [63:0] s_dma_ar_addr = '0;
  logic [15:0] s_dma_ar_len = '0;
  logic [1:0] s_dma_r_valid;
  logic [127:0] s_dma_r_data;
  logic s_dma_r_err;
  logic s_dma_r_decerr;
  logic s_dma_r_last;
  logic s_dma_aw_valid = 1'b0;
  logic s_dma_aw_ready;
  logic s_dma_aw_channel = 1'b0;
  logic [31:0] s_dma_aw_addr = '0;
  logic [7:0] s_dma_aw_len = '0;
  logic s_dma_w_valid = 1'b0;
  logic s_dma_w_ready;
  logic [127:0] s_dma_w_data = '0;
  logic [15:0] s_dma_w_strb = '0;
  logic s_dma_w_last = 1'b0;
  logic [1:0] s_dma_b_valid;
  logic s_dma_b_err;
  logic s_dma_b_decerr;
  logic s_sba_ar_valid = 1'b0;
  logic s_sba_ar_ready;
  logic [31:0] s_sba_ar_addr = '0;
  logic [2:0] s_sba_ar_size = '0;
  logic s_sba_r_valid;
  logic [127:0] s_sba_r_data;
  logic [1:0] s_sba_r_resp;
  logic s_sba_aw_valid = 1'b0;
  logic s_sba_aw_ready;
  logic [31:0] s_sba_aw_addr = '0;
  logic [2:0] s_sba_aw_size = '0;
  logic [127:0] s_sba_w_data = '0;
  logic [15:0] s_sba_w_strb = '0;
  logic s_sba_b_valid;
  logic [1:0] s_sba_b_resp;

  tri_axi #(
      .S_AXI_ID_W(ID_W)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .s_refill_req_valid(s_refill_req_valid),
      .s_refill_req_ready(s_refill_req_ready),
      .s_refill_req_addr (s_refill_req_addr),
      .s_refill_rsp_valid(s_refill_rsp_valid),
      .s_refill_rsp_data (s_refill_rsp_data),
      .s_refill_rsp_last (s_refill_rsp_last),
      .s_refill_rsp_err  (s_refill_rsp_err),
      .s_dma_ar_valid    (s_dma_ar_valid),
      .s_dma_ar_ready    (s_dma_ar_ready),
      .s_dma_ar_addr     (s_dma_ar_addr),
      .s_dma_ar_len      (s_dma_ar_len),
      .s_dma_r_valid     (s_dma_r_valid),
      .s_dma_r_data      (s_dma_r_data),
      .s_dma_r_err       (s_dma_r_err),
      .s_dma_r_decerr    (s_dma_r_decerr),
      .s_dma_r_last      (s_dma_r_last),
      .s_dma_aw_valid    (s_dma_aw_valid),
      .s_dma_aw_ready    (s_dma_aw_ready),
      .s_dma_aw_channel  (s_dma_aw_channel),
      .s_dma_aw_addr     (s_dma_aw_addr),
      .s_dma_aw_len      (s_dma_aw_len),
      .s_dma_w_valid     (s_dma_w_valid),
      .s_dma_w_ready     (s_dma_w_ready),
      .s_dma_w_data      (s_dma_w_data),
      .s_dma_w_strb      (s_dma_w_strb),
      .s_dma_w_last      (s_dma_w_last),
      .s_dma_b_valid     (s_dma_b_valid),
      .s_dma_b_err       (s_dma_b_err),
      .s_dma_b_decerr    (s_dma_b_decerr),
      .s_sba_ar_valid    (s_sba_ar_valid),
      .s_sba_ar_ready    (s_sba_ar_ready),
      .s_sba_ar_addr     (s_sba_ar_addr),
      .s_sba_ar_size     (s_sba_ar_size),
      .s_sba_r_valid     (s_sba_r_valid),
      .s_sba_r_data      (s_sba_r_data),
      .s_sba_r_resp      (s_sba_r_resp),
      .s_sba_aw_valid    (s_sba_aw_valid),
      .s_sba_aw_ready    (s_sba_aw_ready),
      .s_sba_aw_addr     (s_sba_aw_addr),
      .s_sba_aw_size     (s_sba_aw_size),
      .s_sba_w_data      (s_sba_w_data),
      .s_sba_w_strb      (s_sba_w_strb),
      .s_sba_b_valid     (s_sba_b_valid),
      .s_sba_b_resp      (s_sba_b_resp),
      .s_axi_awid        (s_axi_awid),
      .s_axi_awaddr      (s_axi_awaddr),
      .s_axi_awlen       (s_axi_awlen),
      .s_axi_awsize      (s_axi_awsize),
      .s_axi_awburst     (s_axi_awburst),
      .s_axi_awlock      (s_axi_awlock),
      .s_axi_awcache     (s_axi_awcache),
      .s_axi_awprot      (s_axi_awprot),
      .s_axi_awvalid     (s_axi_awvalid),
      .s_axi_awready     (s_axi_awready),
      .s_axi_wdata       (s_axi_wdata),
      .s_axi_wstrb       (s_axi_wstrb),
      .s_axi_wlast       (s_axi_wlast),
      .s_axi_wvalid      (s_axi_wvalid),
      .s_axi_wready      (s_axi_wready),
      .s_axi_bid         (s_axi_bid),
      .s_axi_bresp       (s_axi_bresp),
      .s_axi_bvalid      (s_axi_bvalid),
      .s_axi_bready      (s_axi_bready),
      .s_axi_arid        (s_axi_arid),
      .s_axi_araddr      (s_axi_araddr),
      .s_axi_arlen       (s_axi_arlen),
      .s_axi_arsize      (s_axi_arsize),
      .s_axi_arburst     (s_axi_arburst),
      .s_axi_arlock      (s_axi_arlock),
      .s_axi_arcache     (s_axi_arcache),
      .s_axi_arprot      (s_axi_arprot),
      .s_axi_arvalid     (s_axi_arvalid),
      .s_axi_arready     (s_axi_arready),
      .s_axi_rid         (s_axi_rid),
      .s_axi_rdata       (s_axi_rdata),
      .s_axi_rresp       (s_axi_rresp),
      .s_axi_rlast       (s_axi_rlast),
      .s_axi_rvalid      (s_axi_rvalid),
      .s_axi_rready      (s_axi_rready),
      .m_host_req_valid  (m_host_req_valid),
      .m_host_req_ready  (m_host_req_ready),
      .m_host_req_addr   (m_host_req_addr),
      .m_host_req_write  (m_host_req_write),
      .m_host_req_be     (m_host_req_be),
      .m_host_req_wdata  (m_host_req_wdata),
      .m_host_req_tag    (m_host_req_tag),
      .m_host_rsp_valid  (m_host_rsp_valid),
      .m_host_rsp_tag    (m_host_rsp_tag),
      .m_host_rsp_data   (m_host_rsp_data),
      .m_host_rsp_err    (m_host_rsp_err)
  );

  // KNOBS
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned gen_remaining = 0;
  bit [NUM_KINDS-1:0] kind_mask = '1;
  int unsigned lock_pct = 0;
  bit host_err_inject = 0;
  bit ext_err_inject = 0;
  int unsigned refill_remaining = 0;
  int unsigned refill_pct = 30;
  int unsigned gap_pct = 30;
  int unsigned aw_late_pct = 20;
  int unsigned rready_pct = 80;
  int unsigned bready_pct = 80;
  int unsigned req_ready_pct = 80;
  int unsigned rsp_lat_max = 20;
  int unsigned mem_arready_pct = 70;
  int unsigned mem_lat_max = 40;
  int unsigned mem_gap_pct = 20;
  int unsigned dma_read_remaining = 0;
  int unsigned dma_write_remaining = 0;
  int unsigned dma_pct = 30;
  int unsigned dma_w_gap_pct = 20;
  int unsigned sba_remaining = 0;
  int unsigned sba_pct = 20;
  int unsigned sba_write_pct = 50;
  int unsigned mem_awready_pct = 70;
  int unsigned mem_wready_pct = 70;
  int unsigned reset_request = 0;  // cycles of reset to apply
  bit probe_after_reset = 0;
  bit need_sba_behind = 0;  // the phase must queue a system bus write behind DMA bursts
  bit need_sba_cover = 0;  // the phase must see every access size and response

  // COVERAGE COUNTS
  int unsigned count_txn[NUM_KINDS];
  int unsigned count_resp[4];
  int unsigned count_bresp[4];
  int unsigned count_refill_err = 0;
  int unsigned count_refill_beats = 0;
  int unsigned max_inflight_seen = 0;
  int unsigned max_host_pending = 0;
  int unsigned count_probe_ok = 0;
  int unsigned count_reset_checks = 0;
  int unsigned count_w_early = 0;
  int unsigned aw_accepted = 0;
  int unsigned w_started = 0;
  bit first_w_beat = 1;
  int unsigned max_ar_queue = 0;
  int unsigned max_aw_queue = 0;
  int unsigned max_read_slots = 0;
  int unsigned max_write_bursts = 0;
  int unsigned count_dma_reads = 0;
  int unsigned count_dma_writes = 0;
  int unsigned count_dma_err = 0;
  int unsigned count_sba[2][3];  // read or write, by size
  int unsigned count_sba_resp[4];
  int unsigned count_sba_behind = 0;  // system bus writes queued behind open DMA bursts
  int unsigned count_dma_w_held = 0;  // cycles a DMA beat waited for a system bus beat

  // SHADOW AND DEVICE MEMORIES
  logic [7:0] shadow[SPACE];
  bit known[SPACE];
  logic [31:0] host_mem[WORDS];

  // HOST SIDE STATE
  axi_txn inflight[$];
  axi_txn ar_q[$];
  axi_txn aw_q[$];
  axi_txn w_q[$];
  axi_txn rd_exp[NUM_IDS][$];
  axi_txn wr_exp[NUM_IDS][$];
  axi_txn w_cur;
  axi_txn candidate;
  int unsigned w_beat;
  int unsigned ar_gap;
  int unsigned aw_gap;
  int unsigned w_gap;
  longint unsigned words_expected;
  longint unsigned words_seen;
  bit phase_had_reset;
  bit probe_armed;
  int unsigned error_prints = 0;

  // HOST STREAM RESPONDER STATE
  typedef struct {
    logic [4:0]  tag;
    logic [31:0] data;
    logic        err;
    int unsigned due;
  } host_pending_t;
  host_pending_t host_pending[$];
  bit [31:0] host_tag_open;

  // REFILL REQUESTER STATE
  logic [31:0] refill_exp[4][$];
  int unsigned refill_beat[4];
  int unsigned refill_accepted;
  int unsigned refill_completed;

  // MEMORY MODEL STATE
  typedef struct {
    logic [31:0] addr;
    int unsigned len;
    int unsigned due;
  } mem_burst_t;
  mem_burst_t mem_q[16][$];
  int unsigned mem_beat[16];
  typedef struct {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } mem_beat_t;
  typedef struct {
    logic [3:0]  id;
    logic [1:0]  resp;
    int unsigned due;
  } mem_resp_t;
  mem_write mem_aw_q[$];
  mem_beat_t mem_w_q[$];
  mem_resp_t mem_b_q[$];

  // DMA AND SYSTEM BUS REQUESTER STATE
  dma_burst dma_ar_cur[2];
  dma_burst dma_ar_sent[2][$];  // reads taken at the DMA port, not yet on the master port
  dma_burst dma_rd_open[2][$];  // reads whose last beat has not come back
  dma_burst dma_aw_cur;
  dma_burst dma_aw_sent[$];  // writes taken at the DMA port, not yet on the master port
  dma_burst dma_w_order[$];  // writes whose beats are still to be sent
  dma_burst dma_b_open[2][$];
  int unsigned dma_w_sent;
  int unsigned dma_writes_out;
  sba_op sba_cur;
  bit sba_on_bus;

  // HELPERS
  function automatic logic [31:0] mix(logic [31:0] value);
    logic [31:0] x = value;
    x = x ^ (x >> 16);
    x = x * 32'h7feb_352d;
    x = x ^ (x >> 15);
    x = x * 32'h846c_a68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic bit poisoned(int unsigned word_index);
    return host_err_inject && ((mix(word_index ^ 32'h1357_9bdf) & 32'hf) == 0);
  endfunction

  function automatic logic [127:0] ext_data(logic [31:0] addr);
    return {mix(addr + 12), mix(addr + 8), mix(addr + 4), mix(addr)};
  endfunction

  function automatic logic [1:0] ext_resp(logic [31:0] addr);
    logic [3:0] pick = mix(addr ^ 32'h5a5a_5a5a) & 4'hf;
    if (!ext_err_inject) return OKAY;
    if (pick == 0) return SLVERR;
    if (pick == 1) return DECERR;
    return OKAY;
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (error_prints < 30) begin
      error_prints++;
      $display("ERROR @%0d: %s", cycle, msg);
    end
  endfunction

  // BURST ARITHMETIC
  // Beat addresses and byte lanes follow the AXI pseudo code for a
  // 64-bit data bus.
  function automatic void beat_lanes(axi_txn t, int unsigned n, output int unsigned container,
                                     output logic [7:0] lanes);
    int unsigned nb = 1 << t.size;
    int unsigned aligned = (t.offset / nb) * nb;
    int unsigned total = nb * (t.len + 1);
    int unsigned boundary = (t.offset / total) * total;
    int unsigned addr_n;
    int unsigned lower;
    int unsigned upper;
    if (n == 0 || t.burst == FIXED) begin
      addr_n = t.offset;
      lower  = t.offset - (t.offset / 8) * 8;
      upper  = aligned + nb - 1 - (t.offset / 8) * 8;
    end else begin
      addr_n = aligned + n * nb;
      if (t.burst == WRAP) begin
        addr_n = boundary + ((aligned - boundary + n * nb) % total);
      end
      lower = addr_n - (addr_n / 8) * 8;
      upper = lower + nb - 1;
    end
    container = (addr_n / 8) * 8;
    lanes = '0;
    for (int b = 0; b < 8; b++) begin
      if (b >= lower && b <= upper) lanes[b] = 1'b1;
    end
  endfunction

  function automatic int unsigned pick_scratch();
    case ($urandom % 4)
      0, 1: return $urandom % 'h2000;
      2: return 'h7_e000 + $urandom % 'h2000;
      default: return $urandom % 'h8_0000;
    endcase
  endfunction

  function automatic axi_txn make_txn(int kind);
    axi_txn t = new;
    int unsigned nb;
    int unsigned page_end;
    t.write  = $urandom % 2;
    t.id     = $urandom % NUM_IDS;
    t.upper  = $urandom % 'h1000;
    t.lock   = chance(lock_pct);
    t.burst  = INCR;
    t.size   = 3;
    t.len    = $urandom % 8;
    t.offset = pick_scratch() & ~32'h7;
    case (kind)
      K_INCR:  t.len = $urandom % 16;
      K_NARROW: begin
        t.size   = $urandom % 3;
        t.len    = $urandom % 16;
        t.offset = pick_scratch();
      end
      K_UNALIGNED: begin
        t.size   = 1 + $urandom % 3;
        t.offset = pick_scratch();
      end
      K_WRAP: begin
        t.burst  = WRAP;
        t.size   = $urandom % 4;
        t.len    = (2 << ($urandom % 4)) - 1;
        t.offset = pick_scratch() & ~((32'd1 << t.size) - 1);
      end
      K_FIXED: begin
        t.burst  = FIXED;
        t.size   = $urandom % 4;
        t.offset = pick_scratch();
      end
      K_LONG: begin
        t.size = 2 + $urandom % 2;
        t.len  = 64 + $urandom % 192;
      end
      K_REGS: begin
        t.size   = $urandom % 4;
        t.burst  = $urandom % 3;
        t.len    = (t.burst == WRAP) ? (2 << ($urandom % 4)) - 1 : $urandom % 8;
        t.offset = 'h8_0000 + $urandom % 'h4000;
        if (t.burst == WRAP) t.offset &= ~((32'd1 << t.size) - 1);
      end
      K_DECERR: begin
        t.size   = $urandom % 4;
        t.burst  = $urandom % 3;
        t.len    = (t.burst == WRAP) ? (2 << ($urandom % 4)) - 1 : $urandom % 8;
        t.offset = 'h8_4000 + $urandom % ('h10_0000 - 'h8_4000);
        if (t.burst == WRAP) t.offset &= ~((32'd1 << t.size) - 1);
      end
      K_CROSS: begin
        // Crosses from the register block into the reserved range, which a
        // legal master never does (4 KiB rule), to show per-beat decode.
        t.size   = 3;
        t.len    = 4 + $urandom % 12;
        t.offset = 'h8_4000 - 8 * (1 + $urandom % 4);
      end
      K_EXCL: begin
        t.lock   = 1'b1;
        t.size   = $urandom % 4;
        t.burst  = $urandom % 3;
        t.len    = (t.burst == WRAP) ? (2 << ($urandom % 4)) - 1 : $urandom % 4;
        t.offset = pick_scratch();
        if (t.burst == WRAP) t.offset &= ~((32'd1 << t.size) - 1);
      end
      default: ;
    endcase

    // INCR bursts stay inside their 4 KiB page
    nb = 1 << t.size;
    if (t.burst == INCR && kind != K_CROSS) begin
      page_end = (t.offset | 'hfff) + 1;
      while (((t.offset / nb) * nb) + (t.len + 1) * nb > page_end) t.len--;
    end

    count_txn[kind]++;
    return t;
  endfunction

  function automatic void fill_range(axi_txn t);
    int unsigned container;
    logic [7:0] lanes;
    t.lo = 32'hffff_ffff;
    t.hi = 0;
    for (int unsigned n = 0; n <= t.len; n++) begin
      beat_lanes(t, n, container, lanes);
      if (container < t.lo) t.lo = container;
      if (container + 8 > t.hi) t.hi = container + 8;
    end
  endfunction

  function automatic bit conflicts(axi_txn t);
    foreach (inflight[i]) begin
      if ((t.write || inflight[i].write) && t.lo < inflight[i].hi && inflight[i].lo < t.hi) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Fills write data and computes the expected responses. A write updates
  // the shadow here, because nothing that overlaps it is in flight.
  function automatic void fill_expect(axi_txn t);
    int unsigned container;
    logic [7:0] lanes;
    logic [7:0] strb;
    logic [63:0] data;
    logic [63:0] expect_data;
    logic [7:0] mask;
    bit decerr_any = 0;
    bit slverr_any = 0;
    bit beat_err;
    t.words = 0;
    for (int unsigned n = 0; n <= t.len; n++) begin
      beat_lanes(t, n, container, lanes);
      if (t.write) begin
        data = {$urandom, $urandom};
        case ($urandom % 4)
          0: strb = $urandom & lanes;
          default: strb = lanes;
        endcase
        t.wdata.push_back(data);
        t.wstrb.push_back(strb);
        if (container >= SPACE) begin
          decerr_any = 1;
        end else begin
          for (int w = 0; w < 2; w++) begin
            if (strb[4*w+:4] != 0) begin
              t.words++;
              if (poisoned((container / 4) + w)) begin
                slverr_any = 1;
              end else begin
                for (int b = 0; b < 4; b++) begin
                  if (strb[4*w+b]) begin
                    shadow[container+4*w+b] = data[8*(4*w+b)+:8];
                    known[container+4*w+b]  = 1'b1;
                  end
                end
              end
            end
          end
        end
      end else begin
        expect_data = '0;
        mask = '0;
        if (container >= SPACE) begin
          t.exp_resp.push_back(DECERR);
        end else begin
          beat_err = 0;
          for (int w = 0; w < 2; w++) begin
            if (lanes[4*w+:4] != 0) begin
              t.words++;
              if (poisoned((container / 4) + w)) beat_err = 1;
            end
          end
          t.exp_resp.push_back(beat_err ? SLVERR : OKAY);
          if (!beat_err) begin
            for (int b = 0; b < 8; b++) begin
              if (lanes[b] && known[container+b]) begin
                mask[b] = 1'b1;
                expect_data[8*b+:8] = shadow[container+b];
              end
            end
          end
        end
        t.exp_data.push_back(expect_data);
        t.exp_mask.push_back(mask);
      end
    end
    t.exp_bresp = decerr_any ? DECERR : (slverr_any ? SLVERR : OKAY);
  endfunction

  function automatic void commit(axi_txn t);
    fill_expect(t);
    inflight.push_back(t);
    words_expected += t.words;
    if (t.write) begin
      aw_q.push_back(t);
      w_q.push_back(t);
      wr_exp[t.id].push_back(t);
    end else begin
      ar_q.push_back(t);
      rd_exp[t.id].push_back(t);
    end
    if (inflight.size() > max_inflight_seen) max_inflight_seen = inflight.size();
  endfunction

  function automatic void retire(axi_txn t);
    foreach (inflight[i]) begin
      if (inflight[i] == t) begin
        inflight.delete(i);
        return;
      end
    end
    fail("retired transaction not in flight");
  endfunction

  function automatic int pick_kind();
    int kind;
    do kind = $urandom % NUM_KINDS; while (!kind_mask[kind]);
    return kind;
  endfunction

  // HOST AXI MASTER
  function automatic void host_generate();
    if (candidate == null && gen_remaining > 0) begin
      candidate = make_txn(pick_kind());
      fill_range(candidate);
    end
    if (candidate != null && inflight.size() < MAX_INFLIGHT && !conflicts(candidate)) begin
      commit(candidate);
      candidate = null;
      gen_remaining--;
    end
  endfunction

  task automatic host_drive();
    axi_txn t;
    // read address
    if (!(s_axi_arvalid && !s_axi_arready)) begin
      s_axi_arvalid <= 1'b0;
      if (ar_gap > 0) begin
        ar_gap--;
      end else if (ar_q.size() > 0) begin
        t = ar_q.pop_front();
        s_axi_arvalid <= 1'b1;
        s_axi_arid <= t.id[ID_W-1:0];
        s_axi_araddr <= {t.upper[11:0], t.offset[19:0]};
        s_axi_arlen <= t.len[7:0];
        s_axi_arsize <= t.size[2:0];
        s_axi_arburst <= t.burst[1:0];
        s_axi_arlock <= t.lock;
        s_axi_arcache <= $urandom;
        s_axi_arprot <= $urandom;
        ar_gap = chance(gap_pct) ? $urandom % 4 : 0;
      end
    end
    // write address
    if (!(s_axi_awvalid && !s_axi_awready)) begin
      s_axi_awvalid <= 1'b0;
      if (aw_gap > 0) begin
        aw_gap--;
      end else if (aw_q.size() > 0) begin
        t = aw_q.pop_front();
        s_axi_awvalid <= 1'b1;
        s_axi_awid <= t.id[ID_W-1:0];
        s_axi_awaddr <= {t.upper[11:0], t.offset[19:0]};
        s_axi_awlen <= t.len[7:0];
        s_axi_awsize <= t.size[2:0];
        s_axi_awburst <= t.burst[1:0];
        s_axi_awlock <= t.lock;
        s_axi_awcache <= $urandom;
        s_axi_awprot <= $urandom;
        aw_gap = chance(gap_pct) ? $urandom % 4 : 0;
        // a late AW lets its W beats run ahead
        if (chance(aw_late_pct)) aw_gap += 4 + $urandom % 8;
      end
    end
    // write data, which may run ahead of its address
    if (!(s_axi_wvalid && !s_axi_wready)) begin
      s_axi_wvalid <= 1'b0;
      if (w_gap > 0) begin
        w_gap--;
      end else begin
        if (w_cur == null && w_q.size() > 0) begin
          w_cur  = w_q.pop_front();
          w_beat = 0;
        end
        if (w_cur != null) begin
          s_axi_wvalid <= 1'b1;
          s_axi_wdata  <= w_cur.wdata[w_beat];
          s_axi_wstrb  <= w_cur.wstrb[w_beat];
          s_axi_wlast  <= (w_beat == w_cur.len);
          w_beat++;
          if (w_beat > w_cur.len) w_cur = null;
          w_gap = chance(gap_pct) ? $urandom % 3 : 0;
        end
      end
    end
    s_axi_rready <= chance(rready_pct);
    s_axi_bready <= chance(bready_pct);
  endtask

  function automatic void host_monitor();
    axi_txn t;
    int unsigned n;
    int unsigned busy_bursts;
    if (s_axi_awvalid && s_axi_awready) aw_accepted++;
    if (s_axi_wvalid && s_axi_wready && first_w_beat) begin
      if (w_started >= aw_accepted) count_w_early++;
      w_started++;
    end
    if (s_axi_wvalid && s_axi_wready) first_w_beat = s_axi_wlast;
    // occupancy inside the slave, for the coverage summary only
    if (dut.slave.ar_queue.count_reg > max_ar_queue) max_ar_queue = dut.slave.ar_queue.count_reg;
    if (dut.slave.aw_queue.count_reg > max_aw_queue) max_aw_queue = dut.slave.aw_queue.count_reg;
    if (dut.slave.read_engine.count_reg > max_read_slots)
      max_read_slots = dut.slave.read_engine.count_reg;
    busy_bursts = $countones(dut.slave.write_engine.entry_valid_reg);
    if (busy_bursts > max_write_bursts) max_write_bursts = busy_bursts;
    if (s_axi_rvalid && s_axi_rready) begin
      if (rd_exp[s_axi_rid].size() == 0) begin
        fail($sformatf("R beat for ID %0d with no read outstanding", s_axi_rid));
      end else begin
        t = rd_exp[s_axi_rid][0];
        n = t.beat;
        count_resp[s_axi_rresp]++;
        if (s_axi_rresp !== t.exp_resp[n]) begin
          fail($sformatf(
               "read id %0d ofs %05h len %0d size %0d burst %0d beat %0d: RRESP %0d expected %0d",
               t.id,
               t.offset,
               t.len,
               t.size,
               t.burst,
               n,
               s_axi_rresp,
               t.exp_resp[n]
               ));
        end
        for (int b = 0; b < 8; b++) begin
          if (t.exp_mask[n][b] && s_axi_rdata[8*b+:8] !== t.exp_data[n][8*b+:8]) begin
            fail($sformatf(
                 "read id %0d ofs %05h len %0d size %0d burst %0d beat %0d byte %0d: %02h expected %02h",
                 t.id,
                 t.offset,
                 t.len,
                 t.size,
                 t.burst,
                 n,
                 b,
                 s_axi_rdata[8*b+:8],
                 t.exp_data[n][8*b+:8]
                 ));
          end
        end
        if (s_axi_rlast !== (n == t.len)) begin
          fail($sformatf("read id %0d beat %0d of %0d: RLAST %0d", t.id, n, t.len + 1, s_axi_rlast
               ));
        end
        t.beat++;
        if (n == t.len) begin
          void'(rd_exp[s_axi_rid].pop_front());
          retire(t);
        end
      end
    end
    if (s_axi_bvalid && s_axi_bready) begin
      if (wr_exp[s_axi_bid].size() == 0) begin
        fail($sformatf("B for ID %0d with no write outstanding", s_axi_bid));
      end else begin
        t = wr_exp[s_axi_bid].pop_front();
        count_bresp[s_axi_bresp]++;
        if (s_axi_bresp !== t.exp_bresp) begin
          fail($sformatf(
               "write id %0d ofs %05h len %0d size %0d burst %0d: BRESP %0d expected %0d",
               t.id,
               t.offset,
               t.len,
               t.size,
               t.burst,
               s_axi_bresp,
               t.exp_bresp
               ));
        end
        retire(t);
      end
    end
  endfunction

  // HOST WORD RESPONDER
  task automatic host_responder();
    host_pending_t entry;
    int unsigned index;
    int due_list[$];
    if (m_host_req_valid && m_host_req_ready) begin
      words_seen++;
      if (m_host_req_addr >= SPACE || m_host_req_addr[1:0] != 0) begin
        fail($sformatf("host request to offset %05h", m_host_req_addr));
      end else begin
        index = m_host_req_addr >> 2;
        if (host_tag_open[m_host_req_tag]) fail($sformatf("host tag %0d reused", m_host_req_tag));
        if (m_host_req_write && m_host_req_be == 0) fail("host write without byte enables");
        entry.tag  = m_host_req_tag;
        entry.err  = poisoned(index);
        entry.data = m_host_req_write ? 32'd0 : host_mem[index];
        if (m_host_req_write && !entry.err) begin
          for (int b = 0; b < 4; b++) begin
            if (m_host_req_be[b]) host_mem[index][8*b+:8] = m_host_req_wdata[8*b+:8];
          end
        end
        entry.due = cycle + 1 + $urandom % rsp_lat_max;
        host_pending.push_back(entry);
        host_tag_open[m_host_req_tag] = 1'b1;
        if (host_pending.size() > max_host_pending) max_host_pending = host_pending.size();
      end
    end
    m_host_req_ready <= chance(req_ready_pct);
    m_host_rsp_valid <= 1'b0;
    foreach (host_pending[i]) if (host_pending[i].due <= cycle) due_list.push_back(i);
    if (due_list.size() > 0) begin
      index = due_list[$urandom%due_list.size()];
      entry = host_pending[index];
      host_pending.delete(index);
      host_tag_open[entry.tag] = 1'b0;
      m_host_rsp_valid <= 1'b1;
      m_host_rsp_tag   <= entry.tag;
      m_host_rsp_data  <= entry.data;
      m_host_rsp_err   <= entry.err;
    end
  endtask

  // REFILL REQUESTERS
  task automatic refill_requesters();
    logic [31:0] addr;
    logic [31:0] line;
    logic [ 1:0] resp;
    for (int tile = 0; tile < 4; tile++) begin
      if (s_refill_req_valid[tile] && s_refill_req_ready[tile]) begin
        refill_exp[tile].push_back(s_refill_req_addr[tile*32+:32]);
        refill_accepted++;
        if (refill_exp[tile].size() > 2)
          fail($sformatf("tile %0d has three refills accepted", tile));
      end
      if (!(s_refill_req_valid[tile] && !s_refill_req_ready[tile])) begin
        s_refill_req_valid[tile] <= 1'b0;
        if (refill_remaining > 0 && chance(refill_pct)) begin
          refill_remaining--;
          addr = (32'h4000_0000 | ($urandom & 32'h0fff_ffff)) & ~32'h1f;
          s_refill_req_valid[tile] <= 1'b1;
          s_refill_req_addr[tile*32+:32] <= addr;
        end
      end
      if (s_refill_rsp_valid[tile]) begin
        count_refill_beats++;
        if (refill_exp[tile].size() == 0) begin
          fail($sformatf("refill beat for tile %0d with nothing outstanding", tile));
        end else begin
          line = refill_exp[tile][0];
          resp = ext_resp(line + 16 * refill_beat[tile]);
          if (s_refill_rsp_err[tile] !== (resp != OKAY)) begin
            fail($sformatf(
                 "tile %0d line %08h beat %0d: err %0d expected %0d",
                 tile,
                 line,
                 refill_beat[tile],
                 s_refill_rsp_err[tile],
                 resp != OKAY
                 ));
          end
          if (resp != OKAY) count_refill_err++;
          if (resp == OKAY && s_refill_rsp_data[tile*128+:128] !== ext_data(
                  line + 16 * refill_beat[tile]
              )) begin
            fail($sformatf(
                 "tile %0d line %08h beat %0d: data mismatch", tile, line, refill_beat[tile]));
          end
          if (s_refill_rsp_last[tile] !== (refill_beat[tile] == 1)) begin
            fail($sformatf(
                 "tile %0d line %08h beat %0d: last %0d",
                 tile,
                 line,
                 refill_beat[tile],
                 s_refill_rsp_last[tile]
                 ));
          end
          refill_beat[tile]++;
          if (refill_beat[tile] == 2) begin
            refill_beat[tile] = 0;
            void'(refill_exp[tile].pop_front());
            refill_completed++;
          end
        end
      end
    end
  endtask

  // SYSTEM MEMORY ON THE MASTER PORT
  // Beat data and responses are functions of the 16-byte beat address, so
  // every read can be checked where it is delivered.
  function automatic logic [31:0] beat_address(logic [31:0] addr, int unsigned n);
    return {addr[31:4], 4'd0} + 16 * n;
  endfunction

  function automatic void check_ar();
    int channel;
    dma_burst burst;
    if (m_axi_arid < 4) begin
      if (m_axi_arlen != 1 || m_axi_arsize != 4 || m_axi_arburst != 2'b01 ||
          m_axi_arprot != 3'b100 || m_axi_arcache != 4'b0010 || m_axi_arlock != 0 ||
          m_axi_araddr[4:0] != 0) begin
        fail($sformatf(
             "refill AR fields: id %0d addr %08h len %0d size %0d burst %0d prot %0d cache %0d lock %0d",
             m_axi_arid,
             m_axi_araddr,
             m_axi_arlen,
             m_axi_arsize,
             m_axi_arburst,
             m_axi_arprot,
             m_axi_arcache,
             m_axi_arlock
             ));
      end
    end else if (m_axi_arid == 4 || m_axi_arid == 6) begin
      channel = (m_axi_arid - 4) / 2;
      if (dma_ar_sent[channel].size() == 0) begin
        fail($sformatf("DMA read on ID %0d that the channel did not request", m_axi_arid));
      end else begin
        burst = dma_ar_sent[channel].pop_front();
        if (m_axi_araddr != burst.addr || m_axi_arlen != burst.len || m_axi_arsize != 4 ||
            m_axi_arburst != 2'b01 || m_axi_arprot != 3'b000 || m_axi_arcache != 4'b0010 ||
            m_axi_arlock != 0) begin
          fail($sformatf(
               "DMA AR fields: id %0d addr %08h len %0d size %0d prot %0d, expected addr %08h len %0d",
               m_axi_arid,
               m_axi_araddr,
               m_axi_arlen,
               m_axi_arsize,
               m_axi_arprot,
               burst.addr,
               burst.len
               ));
        end
      end
    end else if (m_axi_arid == 8) begin
      if (sba_cur == null || sba_cur.write || !sba_cur.accepted || sba_on_bus) begin
        fail("system bus read on the master port that the port did not request");
      end else begin
        sba_on_bus = 1;
        if (m_axi_araddr != sba_cur.addr || m_axi_arsize != sba_cur.size || m_axi_arlen != 0 ||
            m_axi_arburst != 2'b01 || m_axi_arprot != 3'b001 || m_axi_arcache != 4'b0010 ||
            m_axi_arlock != 0) begin
          fail($sformatf(
               "system bus AR fields: addr %08h size %0d len %0d prot %0d cache %0d, expected addr %08h size %0d",
               m_axi_araddr,
               m_axi_arsize,
               m_axi_arlen,
               m_axi_arprot,
               m_axi_arcache,
               sba_cur.addr,
               sba_cur.size
               ));
        end
      end
    end else begin
      fail($sformatf("AR with unknown ID %0d", m_axi_arid));
    end
  endfunction

  function automatic mem_write check_aw();
    mem_write w = new;
    int channel;
    w.id   = m_axi_awid;
    w.addr = m_axi_awaddr;
    w.len  = m_axi_awlen;
    if (m_axi_awid == 5 || m_axi_awid == 7) begin
      channel = (m_axi_awid - 5) / 2;
      if (dma_aw_sent.size() == 0) begin
        fail($sformatf("DMA write on ID %0d that the DMA did not request", m_axi_awid));
      end else begin
        w.dma = dma_aw_sent.pop_front();
        if (w.dma.channel != channel || m_axi_awaddr != w.dma.addr || m_axi_awlen != w.dma.len ||
            m_axi_awsize != 4 || m_axi_awburst != 2'b01 || m_axi_awprot != 3'b000 ||
            m_axi_awcache != 4'b0010 || m_axi_awlock != 0) begin
          fail($sformatf(
               "DMA AW fields: id %0d addr %08h len %0d size %0d prot %0d, expected channel %0d addr %08h len %0d",
               m_axi_awid,
               m_axi_awaddr,
               m_axi_awlen,
               m_axi_awsize,
               m_axi_awprot,
               w.dma.channel,
               w.dma.addr,
               w.dma.len
               ));
        end
      end
    end else if (m_axi_awid == 8) begin
      if (sba_cur == null || !sba_cur.write || !sba_cur.accepted || sba_on_bus) begin
        fail("system bus write on the master port that the port did not request");
      end else begin
        sba_on_bus = 1;
        w.sba = sba_cur;
        if (m_axi_awaddr != sba_cur.addr || m_axi_awsize != sba_cur.size || m_axi_awlen != 0 ||
            m_axi_awburst != 2'b01 || m_axi_awprot != 3'b001 || m_axi_awcache != 4'b0010 ||
            m_axi_awlock != 0) begin
          fail($sformatf(
               "system bus AW fields: addr %08h size %0d len %0d prot %0d cache %0d, expected addr %08h size %0d",
               m_axi_awaddr,
               m_axi_awsize,
               m_axi_awlen,
               m_axi_awprot,
               m_axi_awcache,
               sba_cur.addr,
               sba_cur.size
               ));
        end
      end
    end else begin
      fail($sformatf("AW with ID %0d, which no write source uses", m_axi_awid));
    end
    return w;
  endfunction

  function automatic logic [127:0] lane_mask(logic [15:0] strb);
    logic [127:0] mask;
    for (int b = 0; b < 16; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  // The beats of a write are those that follow the previous write's beats,
  // because AXI4 has no WID.
  function automatic void check_write_beats(mem_write w, mem_beat_t beats[$]);
    logic [127:0] want_data;
    logic [ 15:0] want_strb;
    foreach (beats[n]) begin
      if (beats[n].last !== (n == w.len)) begin
        fail($sformatf("write ID %0d addr %08h beat %0d: WLAST %0d", w.id, w.addr, n,
                       beats[n].last));
      end
      if (w.dma != null) begin
        want_data = w.dma.data[n];
        want_strb = w.dma.strb[n];
      end else if (w.sba != null) begin
        want_data = w.sba.data;
        want_strb = w.sba.strb;
      end else begin
        continue;
      end
      if (beats[n].strb !== want_strb || ((beats[n].data ^ want_data) & lane_mask(want_strb)) != 0)
      begin
        fail($sformatf(
             "write ID %0d addr %08h beat %0d: W beat %032h/%04h, expected %032h/%04h",
             w.id,
             w.addr,
             n,
             beats[n].data,
             beats[n].strb,
             want_data,
             want_strb
             ));
      end
    end
  endfunction

  task automatic memory_model();
    mem_burst_t burst;
    mem_write w;
    mem_beat_t beat;
    mem_beat_t beats[$];
    mem_resp_t rsp;
    int due_ids[$];
    int due_b[$];
    bit older;
    int id;
    // read address
    if (m_axi_arvalid && m_axi_arready) begin
      check_ar();
      burst.addr = m_axi_araddr;
      burst.len  = m_axi_arlen;
      burst.due  = cycle + 1 + (chance(5) ? 120 : $urandom % mem_lat_max);
      mem_q[m_axi_arid].push_back(burst);
    end
    m_axi_arready <= chance(mem_arready_pct);
    // read data
    if (m_axi_rvalid && m_axi_rready) begin
      id = m_axi_rid;
      mem_beat[id]++;
      if (mem_beat[id] > mem_q[id][0].len) begin
        mem_beat[id] = 0;
        void'(mem_q[id].pop_front());
      end
    end
    if (!(m_axi_rvalid && !m_axi_rready)) begin
      m_axi_rvalid <= 1'b0;
      for (int i = 0; i < 16; i++) begin
        if (mem_q[i].size() > 0 && mem_q[i][0].due <= cycle) due_ids.push_back(i);
      end
      if (due_ids.size() > 0 && !chance(mem_gap_pct)) begin
        id = due_ids[$urandom%due_ids.size()];
        burst = mem_q[id][0];
        m_axi_rvalid <= 1'b1;
        m_axi_rid <= id[3:0];
        m_axi_rdata <= ext_data(beat_address(burst.addr, mem_beat[id]));
        m_axi_rresp <= ext_resp(beat_address(burst.addr, mem_beat[id]));
        m_axi_rlast <= (mem_beat[id] == burst.len);
      end
    end
    // write address and data, matched in AW order
    if (m_axi_awvalid && m_axi_awready) mem_aw_q.push_back(check_aw());
    if (m_axi_wvalid && m_axi_wready) begin
      beat.data = m_axi_wdata;
      beat.strb = m_axi_wstrb;
      beat.last = m_axi_wlast;
      mem_w_q.push_back(beat);
    end
    m_axi_awready <= chance(mem_awready_pct);
    m_axi_wready  <= chance(mem_wready_pct);
    while (mem_aw_q.size() > 0 && mem_w_q.size() > mem_aw_q[0].len) begin
      w = mem_aw_q.pop_front();
      beats.delete();
      for (int n = 0; n <= w.len; n++) beats.push_back(mem_w_q.pop_front());
      check_write_beats(w, beats);
      rsp.id = w.id;
      rsp.resp = ext_resp(beat_address(w.addr, 0));
      rsp.due = cycle + 1 + $urandom % mem_lat_max;
      mem_b_q.push_back(rsp);
    end
    // write response, in order per ID
    if (m_axi_bvalid && m_axi_bready) begin
      foreach (mem_b_q[i]) begin
        if (mem_b_q[i].id == m_axi_bid) begin
          mem_b_q.delete(i);
          break;
        end
      end
    end
    if (!(m_axi_bvalid && !m_axi_bready)) begin
      m_axi_bvalid <= 1'b0;
      foreach (mem_b_q[i]) begin
        older = 0;
        for (int k = 0; k < i; k++) if (mem_b_q[k].id == mem_b_q[i].id) older = 1;
        if (!older && mem_b_q[i].due <= cycle) due_b.push_back(i);
      end
      if (due_b.size() > 0 && !chance(mem_gap_pct)) begin
        rsp = mem_b_q[due_b[$urandom%due_b.size()]];
        m_axi_bvalid <= 1'b1;
        m_axi_bid <= rsp.id;
        m_axi_bresp <= rsp.resp;
      end
    end
  endtask

  // DMA REQUESTERS
  // They follow the rules of tri_dma at this port: one channel presents AR at
  // a time, a presented request stays until its ready, a write burst's beats
  // are sent only after its AW was taken, and at most eight writes are open.
  function automatic dma_burst make_dma(bit write, int unsigned channel);
    dma_burst b = new;
    b.write   = write;
    b.channel = channel;
    b.len     = $urandom % 16;
    b.addr    = (32'h2000_0000 | ($urandom & 32'h0fff_fff0));
    b.beat    = 0;
    if (write) begin
      for (int n = 0; n <= b.len; n++) begin
        b.data.push_back({$urandom, $urandom, $urandom, $urandom});
        b.strb.push_back(chance(20) ? 16'($urandom) : 16'hffff);
      end
    end
    return b;
  endfunction

  task automatic dma_requesters();
    int open_reads = 0;
    int channel;
    logic [1:0] resp;
    dma_burst b;
    // read address
    for (int c = 0; c < 2; c++) begin
      if (s_dma_ar_valid[c] && s_dma_ar_ready[c]) begin
        dma_ar_sent[c].push_back(dma_ar_cur[c]);
        dma_rd_open[c].push_back(dma_ar_cur[c]);
        dma_ar_cur[c] = null;
        count_dma_reads++;
      end
      open_reads += dma_rd_open[c].size();
    end
    if ((s_dma_ar_valid & ~s_dma_ar_ready) == 2'b00) begin
      s_dma_ar_valid <= 2'b00;
      if (dma_read_remaining > 0 && open_reads < 8 && chance(dma_pct)) begin
        dma_read_remaining--;
        channel = $urandom % 2;
        b = make_dma(0, channel);
        dma_ar_cur[channel] = b;
        s_dma_ar_valid[channel] <= 1'b1;
        s_dma_ar_addr[channel*32+:32] <= b.addr;
        s_dma_ar_len[channel*8+:8] <= b.len[7:0];
      end
    end
    // read data
    for (int c = 0; c < 2; c++) begin
      if (s_dma_r_valid[c]) begin
        if (dma_rd_open[c].size() == 0) begin
          fail($sformatf("DMA R beat for channel %0d with no read open", c));
        end else begin
          b = dma_rd_open[c][0];
          resp = ext_resp(beat_address(b.addr, b.beat));
          if ({s_dma_r_err, s_dma_r_decerr} !== resp) begin
            fail($sformatf("DMA channel %0d read %08h beat %0d: response %0d expected %0d", c,
                           b.addr, b.beat, {s_dma_r_err, s_dma_r_decerr}, resp));
          end
          if (resp != OKAY) count_dma_err++;
          if (resp == OKAY && s_dma_r_data !== ext_data(beat_address(b.addr, b.beat))) begin
            fail($sformatf("DMA channel %0d read %08h beat %0d: data mismatch", c, b.addr, b.beat));
          end
          if (s_dma_r_last !== (b.beat == b.len)) begin
            fail($sformatf("DMA channel %0d read %08h beat %0d: last %0d", c, b.addr, b.beat,
                           s_dma_r_last));
          end
          b.beat++;
          if (b.beat > b.len) void'(dma_rd_open[c].pop_front());
        end
      end
    end
    // write address
    if (s_dma_aw_valid && s_dma_aw_ready) begin
      dma_aw_sent.push_back(dma_aw_cur);
      dma_w_order.push_back(dma_aw_cur);
      dma_b_open[dma_aw_cur.channel].push_back(dma_aw_cur);
      dma_aw_cur = null;
      count_dma_writes++;
    end
    if (!(s_dma_aw_valid && !s_dma_aw_ready)) begin
      s_dma_aw_valid <= 1'b0;
      if (dma_write_remaining > 0 && dma_writes_out < 8 && chance(dma_pct)) begin
        dma_write_remaining--;
        dma_writes_out++;
        b = make_dma(1, $urandom % 2);
        dma_aw_cur = b;
        s_dma_aw_valid <= 1'b1;
        s_dma_aw_channel <= b.channel[0];
        s_dma_aw_addr <= b.addr;
        s_dma_aw_len <= b.len[7:0];
      end
    end
    // write data
    if (s_dma_w_valid && !s_dma_w_ready && dut.master.sba_w_due) count_dma_w_held++;
    if (s_dma_w_valid && s_dma_w_ready) begin
      dma_w_sent++;
      if (s_dma_w_last) begin
        void'(dma_w_order.pop_front());
        dma_w_sent = 0;
      end
    end
    if (!(s_dma_w_valid && !s_dma_w_ready)) begin
      s_dma_w_valid <= 1'b0;
      if (dma_w_order.size() > 0 && !chance(dma_w_gap_pct)) begin
        b = dma_w_order[0];
        s_dma_w_valid <= 1'b1;
        s_dma_w_data  <= b.data[dma_w_sent];
        s_dma_w_strb  <= b.strb[dma_w_sent];
        s_dma_w_last  <= (dma_w_sent == b.len);
      end
    end
    // write response
    for (int c = 0; c < 2; c++) begin
      if (s_dma_b_valid[c]) begin
        if (dma_b_open[c].size() == 0) begin
          fail($sformatf("DMA B for channel %0d with no write open", c));
        end else begin
          b = dma_b_open[c].pop_front();
          dma_writes_out--;
          resp = ext_resp(beat_address(b.addr, 0));
          if ({s_dma_b_err, s_dma_b_decerr} !== resp) begin
            fail($sformatf("DMA channel %0d write %08h: response %0d expected %0d", c, b.addr,
                           {s_dma_b_err, s_dma_b_decerr}, resp));
          end
        end
      end
    end
  endtask

  // SYSTEM BUS REQUESTER
  // One access at a time, its request held until ready, as tri_dbg does.
  function automatic sba_op make_sba();
    sba_op op = new;
    int unsigned bytes;
    op.write = chance(sba_write_pct);
    op.size = $urandom % 3;
    bytes = 1 << op.size;
    op.addr = (32'h6000_0000 | ($urandom & 32'h0fff_ffff)) & ~(bytes - 1);
    op.data = {$urandom, $urandom, $urandom, $urandom};
    op.strb = 16'((32'd1 << bytes) - 1) << op.addr[3:0];
    op.accepted = 0;
    return op;
  endfunction

  task automatic sba_requester();
    logic [1:0] resp;
    if (s_sba_ar_valid && s_sba_ar_ready) begin
      sba_cur.accepted = 1;
      s_sba_ar_valid <= 1'b0;
    end
    if (s_sba_aw_valid && s_sba_aw_ready) begin
      sba_cur.accepted = 1;
      s_sba_aw_valid <= 1'b0;
    end
    if (s_sba_r_valid || s_sba_b_valid) begin
      if (sba_cur == null || !sba_cur.accepted || (s_sba_r_valid && s_sba_b_valid) ||
          (s_sba_r_valid && sba_cur.write) || (s_sba_b_valid && !sba_cur.write)) begin
        fail("system bus response without its access");
      end else begin
        resp = ext_resp(beat_address(sba_cur.addr, 0));
        if ((sba_cur.write ? s_sba_b_resp : s_sba_r_resp) !== resp) begin
          fail($sformatf("system bus %s %08h: response %0d expected %0d",
                         sba_cur.write ? "write" : "read", sba_cur.addr,
                         sba_cur.write ? s_sba_b_resp : s_sba_r_resp, resp));
        end
        if (!sba_cur.write && resp == OKAY &&
            s_sba_r_data !== ext_data(beat_address(sba_cur.addr, 0))) begin
          fail($sformatf("system bus read %08h: data mismatch", sba_cur.addr));
        end
        count_sba[sba_cur.write][sba_cur.size]++;
        count_sba_resp[resp]++;
        sba_cur = null;
        sba_on_bus = 0;
      end
    end
    if (sba_cur == null && sba_remaining > 0 && chance(sba_pct)) begin
      sba_remaining--;
      sba_cur = make_sba();
      if (sba_cur.write) begin
        s_sba_aw_valid <= 1'b1;
        s_sba_aw_addr  <= sba_cur.addr;
        s_sba_aw_size  <= sba_cur.size;
        s_sba_w_data   <= sba_cur.data;
        s_sba_w_strb   <= sba_cur.strb;
      end else begin
        s_sba_ar_valid <= 1'b1;
        s_sba_ar_addr  <= sba_cur.addr;
        s_sba_ar_size  <= sba_cur.size;
      end
    end
    if (dut.master.sba_aw_send && dut.master.dma_bursts_next != 0) count_sba_behind++;
  endtask

  // RESET
  // Writes in flight at reset may or may not have reached the memory, so
  // their bytes are no longer compared.
  task automatic drop_traffic();
    foreach (inflight[i]) begin
      if (inflight[i].write) begin
        for (int unsigned b = inflight[i].lo; b < inflight[i].hi && b < SPACE; b++) known[b] = 1'b0;
      end
    end
    inflight.delete();
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    for (int i = 0; i < NUM_IDS; i++) begin
      rd_exp[i].delete();
      wr_exp[i].delete();
    end
    w_cur = null;
    first_w_beat = 1;
    aw_accepted = 0;
    w_started = 0;
    ar_gap = 0;
    aw_gap = 0;
    w_gap = 0;
    host_pending.delete();
    host_tag_open = '0;
    for (int tile = 0; tile < 4; tile++) begin
      refill_exp[tile].delete();
      refill_beat[tile] = 0;
    end
    for (int i = 0; i < 16; i++) begin
      mem_q[i].delete();
      mem_beat[i] = 0;
    end
    mem_aw_q.delete();
    mem_w_q.delete();
    mem_b_q.delete();
    for (int c = 0; c < 2; c++) begin
      dma_ar_cur[c] = null;
      dma_ar_sent[c].delete();
      dma_rd_open[c].delete();
      dma_b_open[c].delete();
    end
    dma_aw_cur = null;
    dma_aw_sent.delete();
    dma_w_order.delete();
    dma_w_sent = 0;
    dma_writes_out = 0;
    sba_cur = null;
    sba_on_bus = 0;
    s_dma_ar_valid <= '0;
    s_dma_aw_valid <= 1'b0;
    s_dma_w_valid <= 1'b0;
    s_sba_ar_valid <= 1'b0;
    s_sba_aw_valid <= 1'b0;
    m_axi_bvalid <= 1'b0;
    s_axi_arvalid <= 1'b0;
    s_axi_awvalid <= 1'b0;
    s_axi_wvalid <= 1'b0;
    s_refill_req_valid <= '0;
    m_host_rsp_valid <= 1'b0;
    m_axi_rvalid <= 1'b0;
  endtask

  function automatic void check_reset_outputs();
    count_reset_checks++;
    if (s_axi_awready || s_axi_wready || s_axi_arready || s_axi_rvalid || s_axi_bvalid ||
        m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_axi_rready || m_axi_bready ||
        (|s_refill_req_ready) || (|s_refill_rsp_valid) || m_host_req_valid || s_sba_ar_ready ||
        s_sba_aw_ready || s_sba_r_valid || s_sba_b_valid || (|s_dma_r_valid) || (|s_dma_b_valid)) begin
      fail("READY or VALID output high in reset");
    end
  endfunction

  // Forces one read and one write onto AR, AW and W in the first cycle
  // after reset.
  function automatic void arm_probe();
    axi_txn t;
    for (int i = 0; i < 2; i++) begin
      t = make_txn(K_INCR);
      t.write = (i == 1);
      t.len = 0;
      t.offset = 'h1_0000 + 8 * i;
      fill_range(t);
      commit(t);
    end
    probe_armed = 1;
  endfunction

  function automatic void check_probe();
    probe_armed = 0;
    if (s_axi_arvalid && s_axi_arready && s_axi_awvalid && s_axi_awready && s_axi_wvalid &&
        s_axi_wready && (&s_refill_req_ready)) begin
      count_probe_ok++;
    end else begin
      fail("first cycle after reset did not accept AR, AW, W and refills");
    end
  endfunction

  // CYCLE
  int unsigned reset_left = 0;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) check_reset_outputs();
    if (reset_request > 0) begin
      reset_left = reset_request;
      reset_request = 0;
      phase_had_reset = 1;
      rst_n <= 1'b0;
      drop_traffic();
    end else if (reset_left > 0) begin
      reset_left--;
      drop_traffic();
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        if (probe_after_reset) arm_probe();
        gap_reset();
        host_drive();
        refill_force();
      end
    end else begin
      if (probe_armed) check_probe();
      host_monitor();
      host_responder();
      refill_requesters();
      dma_requesters();
      sba_requester();
      memory_model();
      host_generate();
      host_drive();
    end
  end

  function automatic void gap_reset();
    ar_gap = 0;
    aw_gap = 0;
    w_gap  = 0;
  endfunction

  // Refill requests in the first cycle after reset, so that their ready is
  // seen as well.
  task automatic refill_force();
    for (int tile = 0; tile < 4; tile++) begin
      if (refill_remaining > 0) begin
        refill_remaining--;
        s_refill_req_valid[tile] <= 1'b1;
        s_refill_req_addr[tile*32+:32] <= 32'h4000_1000 + 32 * tile;
      end
    end
  endtask

  // PHASES
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void defaults();
    kind_mask = '0;
    lock_pct = 0;
    host_err_inject = 0;
    ext_err_inject = 0;
    refill_remaining = 0;
    refill_pct = 30;
    gap_pct = 30;
    aw_late_pct = 20;
    rready_pct = 80;
    bready_pct = 80;
    req_ready_pct = 80;
    rsp_lat_max = 20;
    mem_arready_pct = 70;
    mem_lat_max = 40;
    mem_gap_pct = 20;
    probe_after_reset = 0;
    need_sba_behind = 0;
    need_sba_cover = 0;
    dma_read_remaining = 0;
    dma_write_remaining = 0;
    dma_pct = 30;
    dma_w_gap_pct = 20;
    sba_remaining = 0;
    sba_pct = 20;
    sba_write_pct = 50;
    mem_awready_pct = 70;
    mem_wready_pct = 70;
  endfunction

  function automatic bit idle();
    bit busy = (gen_remaining > 0) || (candidate != null) || (inflight.size() > 0) ||
        (refill_remaining > 0) || (host_pending.size() > 0) || (reset_left > 0) ||
        (reset_request > 0) || (|s_refill_req_valid);
    for (int tile = 0; tile < 4; tile++) busy |= (refill_exp[tile].size() > 0);
    busy |= (dma_read_remaining > 0) || (dma_write_remaining > 0) || (sba_remaining > 0) ||
        (sba_cur != null) || (dma_writes_out > 0) || (dma_aw_cur != null) ||
        (mem_aw_q.size() > 0) || (mem_w_q.size() > 0) || (mem_b_q.size() > 0);
    for (int c = 0; c < 2; c++) busy |= (dma_rd_open[c].size() > 0) || (dma_ar_cur[c] != null);
    return !busy;
  endfunction

  function automatic int unsigned memory_mismatches();
    int unsigned count = 0;
    for (int unsigned b = 0; b < SPACE; b++) begin
      if (known[b] && host_mem[b/4][8*(b%4)+:8] !== shadow[b]) begin
        if (count < 5)
          $display(
              "ERROR: memory byte %05h is %02h, expected %02h",
              b,
              host_mem[b/4][8*(b%4)+:8],
              shadow[b]
          );
        count++;
      end
    end
    return count;
  endfunction

  task automatic run_phase(string name, int unsigned txns, int unsigned reset_at,
                           int unsigned reset_len);
    int unsigned start_errors = errors;
    int unsigned start_cycle = cycle;
    int unsigned mismatches;
    int unsigned start_behind = count_sba_behind;
    int unsigned start_sba[2][3] = count_sba;
    int unsigned start_sba_resp[4] = count_sba_resp;
    words_expected = 0;
    words_seen = 0;
    phase_had_reset = 0;
    gen_remaining = txns;
    if (reset_at > 0) begin
      repeat (reset_at) @(posedge clk);
      reset_request = reset_len;
      repeat (reset_len + 2) @(posedge clk);
    end
    while (!idle() && cycle - start_cycle < PHASE_TIMEOUT) @(posedge clk);
    repeat (4) @(posedge clk);
    if (!idle()) begin
      fail($sformatf(
           "%s: traffic did not drain (%0d in flight, %0d refills open)",
           name,
           inflight.size(),
           refill_accepted - refill_completed
           ));
    end
    if (!phase_had_reset && words_seen != words_expected) begin
      fail($sformatf("%s: %0d word requests, expected %0d", name, words_seen, words_expected));
    end
    if (need_sba_behind && count_sba_behind == start_behind) begin
      fail($sformatf("%s: no system bus write waited behind a DMA burst", name));
    end
    if (need_sba_cover) begin
      for (int wr = 0; wr < 2; wr++) begin
        for (int size = 0; size < 3; size++) begin
          if (count_sba[wr][size] == start_sba[wr][size]) begin
            fail($sformatf("%s: no system bus %s of %0d bytes", name, wr ? "write" : "read",
                           1 << size));
          end
        end
      end
      for (int r = 0; r < 4; r++) begin
        if (r != 1 && count_sba_resp[r] == start_sba_resp[r]) begin
          fail($sformatf("%s: no system bus response %0d", name, r));
        end
      end
    end
    mismatches = memory_mismatches();
    if (mismatches > 0)
      fail($sformatf("%s: %0d memory bytes differ from the shadow", name, mismatches));
    if (errors == start_errors) begin
      passed++;
      $display("PASS %s (%0d cycles)", name, cycle - start_cycle);
    end else begin
      failed++;
      $display("FAIL %s (%0d cycles, %0d errors)", name, cycle - start_cycle,
               errors - start_errors);
    end
  endtask

  initial begin
    for (int unsigned w = 0; w < WORDS; w++) begin
      host_mem[w] = mix(w);
      for (int b = 0; b < 4; b++) begin
        shadow[4*w+b] = host_mem[w][8*b+:8];
        known[4*w+b]  = 1'b1;
      end
    end
    for (int i = 0; i < NUM_KINDS; i++) count_txn[i] = 0;
    for (int i = 0; i < 4; i++) begin
      count_resp[i]  = 0;
      count_bresp[i] = 0;
      refill_beat[i] = 0;
    end
    for (int i = 0; i < 16; i++) mem_beat[i] = 0;
    for (int i = 0; i < 4; i++) count_sba_resp[i] = 0;
    for (int wr = 0; wr < 2; wr++) for (int size = 0; size < 3; size++) count_sba[wr][size] = 0;
    dma_w_sent = 0;
    dma_writes_out = 0;
    sba_on_bus = 0;
    host_tag_open = '0;
    refill_accepted = 0;
    refill_completed = 0;
    w_cur = null;
    candidate = null;
    probe_armed = 0;
    gap_reset();

    // first access after the power-on reset
    defaults();
    probe_after_reset = 1;
    refill_remaining = 8;
    reset_request = 6;
    run_phase("first_cycle_after_reset", 0, 0, 0);

    defaults();
    kind_mask[K_INCR] = 1;
    refill_remaining  = 40;
    run_phase("incr_aligned", 200, 0, 0);

    defaults();
    kind_mask[K_NARROW] = 1;
    kind_mask[K_UNALIGNED] = 1;
    run_phase("narrow_unaligned", 300, 0, 0);

    defaults();
    kind_mask[K_WRAP] = 1;
    run_phase("wrap", 300, 0, 0);

    defaults();
    kind_mask[K_FIXED] = 1;
    run_phase("fixed", 200, 0, 0);

    defaults();
    kind_mask[K_LONG] = 1;
    kind_mask[K_INCR] = 1;
    run_phase("long_incr", 40, 0, 0);

    defaults();
    kind_mask[K_REGS] = 1;
    run_phase("register_block", 200, 0, 0);

    defaults();
    kind_mask[K_DECERR] = 1;
    kind_mask[K_CROSS]  = 1;
    kind_mask[K_INCR]   = 1;
    run_phase("decerr", 200, 0, 0);

    defaults();
    host_err_inject = 1;
    kind_mask = '1;
    kind_mask[K_LONG] = 0;
    run_phase("slverr", 300, 0, 0);

    defaults();
    kind_mask[K_EXCL] = 1;
    run_phase("exclusive_okay", 200, 0, 0);

    defaults();
    kind_mask = '1;
    lock_pct = 10;
    gap_pct = 0;
    rready_pct = 100;
    bready_pct = 100;
    req_ready_pct = 100;
    rsp_lat_max = 40;
    refill_remaining = 200;
    refill_pct = 80;
    mem_arready_pct = 100;
    mem_gap_pct = 0;
    run_phase("many_in_flight", 600, 0, 0);

    defaults();
    kind_mask = '1;
    host_err_inject = 1;
    gap_pct = 60;
    rready_pct = 30;
    bready_pct = 30;
    req_ready_pct = 30;
    rsp_lat_max = 60;
    refill_remaining = 100;
    mem_arready_pct = 30;
    mem_gap_pct = 60;
    run_phase("backpressure", 300, 0, 0);

    defaults();
    ext_err_inject = 1;
    refill_remaining = 600;
    refill_pct = 70;
    mem_lat_max = 60;
    kind_mask[K_INCR] = 1;
    run_phase("refills_with_errors", 50, 0, 0);

    defaults();
    dma_read_remaining = 150;
    dma_write_remaining = 150;
    dma_pct = 60;
    ext_err_inject = 1;
    run_phase("dma_bursts", 0, 0, 0);

    defaults();
    sba_remaining = 400;
    sba_pct = 50;
    ext_err_inject = 1;
    need_sba_cover = 1;
    run_phase("system_bus_sizes_and_errors", 0, 0, 0);

    defaults();
    kind_mask[K_INCR] = 1;
    refill_remaining = 200;
    dma_read_remaining = 300;
    dma_write_remaining = 300;
    dma_pct = 70;
    dma_w_gap_pct = 40;
    sba_remaining = 300;
    sba_pct = 60;
    sba_write_pct = 70;
    ext_err_inject = 1;
    need_sba_behind = 1;
    run_phase("system_bus_with_dma", 100, 0, 0);

    defaults();
    refill_remaining = 100;
    dma_read_remaining = 200;
    dma_write_remaining = 200;
    dma_pct = 80;
    dma_w_gap_pct = 0;
    sba_remaining = 200;
    sba_pct = 60;
    mem_arready_pct = 30;
    mem_awready_pct = 20;
    mem_wready_pct = 40;
    mem_gap_pct = 50;
    need_sba_behind = 1;
    run_phase("system_bus_with_dma_backpressure", 0, 0, 0);

    defaults();
    kind_mask = '1;
    kind_mask[K_LONG] = 0;
    gap_pct = 10;
    host_err_inject = 1;
    ext_err_inject = 1;
    refill_remaining = 300;
    refill_pct = 60;
    probe_after_reset = 1;
    dma_read_remaining = 100;
    dma_write_remaining = 100;
    sba_remaining = 100;
    run_phase("reset_mid_traffic", 400, 300, 5);

    defaults();
    kind_mask = '1;
    kind_mask[K_LONG] = 0;
    refill_remaining = 100;
    probe_after_reset = 1;
    run_phase("reset_mid_traffic_again", 300, 150, 1);

    $display(
        "coverage: txns incr %0d narrow %0d unaligned %0d wrap %0d fixed %0d long %0d regs %0d decerr %0d cross %0d excl %0d",
        count_txn[K_INCR], count_txn[K_NARROW], count_txn[K_UNALIGNED], count_txn[K_WRAP],
        count_txn[K_FIXED], count_txn[K_LONG], count_txn[K_REGS], count_txn[K_DECERR],
        count_txn[K_CROSS], count_txn[K_EXCL]);
    $display(
        "coverage: R okay %0d exokay %0d slverr %0d decerr %0d; B okay %0d exokay %0d slverr %0d decerr %0d",
        count_resp[0], count_resp[1], count_resp[2], count_resp[3], count_bresp[0], count_bresp[1],
        count_bresp[2], count_bresp[3]);
    $display(
        "coverage: refills %0d, refill beats %0d, refill error beats %0d, max transactions in flight %0d, max host words pending %0d, first-cycle probes %0d, reset cycles checked %0d",
        refill_completed, count_refill_beats, count_refill_err, max_inflight_seen,
        max_host_pending, count_probe_ok, count_reset_checks);
    $display(
        "coverage: W bursts started ahead of their AW %0d, max AR queue %0d, max AW queue %0d, max read beat slots %0d, max write bursts %0d",
        count_w_early, max_ar_queue, max_aw_queue, max_read_slots, max_write_bursts);
    $display(
        "coverage: DMA reads %0d, DMA writes %0d, DMA error beats %0d, system bus reads %0d/%0d/%0d and writes %0d/%0d/%0d of 1/2/4 bytes, responses okay %0d slverr %0d decerr %0d, writes behind DMA bursts %0d, DMA beat cycles held %0d",
        count_dma_reads, count_dma_writes, count_dma_err, count_sba[0][0], count_sba[0][1],
        count_sba[0][2], count_sba[1][0], count_sba[1][1], count_sba[1][2], count_sba_resp[0],
        count_sba_resp[2], count_sba_resp[3], count_sba_behind, count_dma_w_held);
    $display("axi: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "axi: %0d tests failed", failed);
    $finish;
  end

endmodule
