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

  function automatic void tb_error(string msg);
    case_errors++;
    total_errors++;
    if (case_errors <= 20) $display("[%0d] ERROR: %s", cycle, msg);
    $fflush();
  endfunction

  function automatic void tb_info(string msg);
    $display("[%0d] %s", cycle, msg);
    $fflush();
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
    for (int h = 0; h < 16; h++) begin
      event_cycle[h] = 0;
      wfi_retire_cycle[h] = 0;
      wfi_enter_cycle[h] = 0;
      trace_retired[h] = 0;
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
