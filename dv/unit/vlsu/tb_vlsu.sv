// Unit testbench of tri_vlsu against a reference model of the V memory rules and the interface notes.
`include "tri_defs.vh"
`include "tri_vec_defs.vh"

module tb_vlsu;

  localparam int HART_ID = 5;
  localparam int TILE_ID = HART_ID / `TRI_CORES_PER_TILE;
  localparam bit [31:0] WINDOW_BASE = `TRI_WINDOW_BASE_DEFAULT;
  localparam int SPM_BYTES = 1 << `TRI_SPM_OFS_W;
  localparam int SPM_WORDS = SPM_BYTES / 4;
  localparam int NREGS = 32;
  localparam int VLENB = `TRI_VLENB;
  localparam int LANES = `TRI_VLSU_RSP_LANES;
  localparam int TAGS = 16;
  localparam int INSTR_TIMEOUT = 20000;
  localparam int PROBE_TIMEOUT = 32;
  localparam int WATCHDOG_CYCLES = 4000000;
  localparam bit [31:0] JUNK = 32'h5a3c_c3a5;

  // Access forms of the model
  localparam int F_UNIT = 0;
  localparam int F_STRIDED = 1;
  localparam int F_INDEXED = 2;
  localparam int F_MASK = 3;
  localparam int F_WHOLE = 4;
  localparam int F_FOF = 5;

  typedef struct {
    int form;
    bit store;
    bit ordered;
    int nf;
    int eew;        // data element bytes
    int idx_eew;    // index element bytes
    int sew;        // bytes
    bit [2:0] lmul;
    bit vm;
    int vd;
    int vs2;
    int whole_n;
    bit [31:0] rs1;
    bit [31:0] rs2;
    int vl;
    int vstart;
  } desc_t;

  // One element field as the model accesses it
  typedef struct {
    int e;
    int f;
    bit [31:0] addr;
    int w;
    int nbytes;
    int rreg;
    int rbyte;
    bit optional;
    bit [3:0] be;
    bit [31:0] data;
  } acc_t;

  // One word request as the model expects it
  typedef struct {
    int w;
    bit [3:0] be;
    bit [31:0] data;
    int first;
    int count;
  } ereq_t;

  // One word request as the unit sent it
  typedef struct {
    bit [`TRI_DEST_W-1:0] dest;
    bit [`TRI_REQ_W-1:0] req;
    longint cycle;
  } areq_t;

  typedef struct {
    longint due;
    int lane;
    bit [`TRI_RSP_W-1:0] rsp;
    int tag;
  } prsp_t;

  // RANDOM NUMBERS
  // A private xorshift generator keeps every run reproducible from +seed alone.
  bit [31:0] rng_state = 32'h1234_5678;

  function automatic bit [31:0] rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rnd_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(rnd() % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(rnd() % 100) < percent;
  endfunction

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #5 clk = ~clk;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic                                     rst_n;
  logic                                     s_req_valid;
  logic                                     s_req_ready;
  logic [                             31:0] s_req_instr;
  logic [                             31:0] s_req_rs1;
  logic [                             31:0] s_req_rs2;
  logic [                             31:0] s_req_vtype;
  logic [                              7:0] s_req_vl;
  logic [                              7:0] s_req_vstart;
  logic                                     m_rd_valid;
  logic                                     s_rd_grant;
  logic [                              4:0] m_rd_reg;
  logic                                     m_rd_last;
  logic [                            127:0] s_rd_data;
  logic                                     m_wr_valid;
  logic                                     s_wr_grant;
  logic [                              4:0] m_wr_reg;
  logic [                            127:0] m_wr_data;
  logic [                             15:0] m_wr_be;
  logic                                     m_wr_last;
  logic                                     m_done;
  logic                                     m_clean_valid;
  logic                                     m_done_valid;
  logic                                     m_done_fault;
  logic                                     m_done_trim;
  logic                                     m_done_misaligned;
  logic                                     m_done_store;
  logic [                             31:0] m_done_vstart;
  logic [                             31:0] m_done_tval;
  logic                                     m_range_valid;
  logic                                     m_range_store;
  logic                                     m_range_indexed;
  logic [                             31:0] m_range_first;
  logic [                             31:0] m_range_last;
  logic                                     s_probe_valid;
  logic [                             29:0] s_probe_word;
  logic                                     s_probe_store;
  logic                                     m_probe_done;
  logic                                     m_probe_hit;
  logic [                             63:0] pmp_cfg;
  logic [                            255:0] pmp_addr;
  logic                                     pmp_machine;
  logic [`TRI_NUM_REGIONS*`TRI_REGION_W-1:0] region_cfg;
  logic                                     m_mem_req_valid;
  logic                                     m_mem_req_ready;
  logic [                  `TRI_DEST_W-1:0] m_mem_req_dest;
  logic [                   `TRI_REQ_W-1:0] m_mem_req;
  logic [                        LANES-1:0] s_mem_rsp_valid;
  logic [              LANES*`TRI_RSP_W-1:0] s_mem_rsp;
  logic                                     buserr_valid;
  logic [                             31:0] buserr_addr;

  tri_vlsu #(
      .HART_ID    (HART_ID),
      .WINDOW_BASE(WINDOW_BASE),
      .ENABLE_PMP (1)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_req_valid      (s_req_valid),
      .s_req_ready      (s_req_ready),
      .s_req_instr      (s_req_instr),
      .s_req_rs1        (s_req_rs1),
      .s_req_rs2        (s_req_rs2),
      .s_req_vtype      (s_req_vtype),
      .s_req_vl         (s_req_vl),
      .s_req_vstart     (s_req_vstart),
      .m_rd_valid       (m_rd_valid),
      .s_rd_grant       (s_rd_grant),
      .m_rd_reg         (m_rd_reg),
      .m_rd_last        (m_rd_last),
      .s_rd_data        (s_rd_data),
      .m_wr_valid       (m_wr_valid),
      .s_wr_grant       (s_wr_grant),
      .m_wr_reg         (m_wr_reg),
      .m_wr_data        (m_wr_data),
      .m_wr_be          (m_wr_be),
      .m_wr_last        (m_wr_last),
      .m_done           (m_done),
      .m_clean_valid    (m_clean_valid),
      .m_done_valid     (m_done_valid),
      .m_done_fault     (m_done_fault),
      .m_done_trim      (m_done_trim),
      .m_done_misaligned(m_done_misaligned),
      .m_done_store     (m_done_store),
      .m_done_vstart    (m_done_vstart),
      .m_done_tval      (m_done_tval),
      .m_range_valid    (m_range_valid),
      .m_range_store    (m_range_store),
      .m_range_indexed  (m_range_indexed),
      .m_range_first    (m_range_first),
      .m_range_last     (m_range_last),
      .s_probe_valid    (s_probe_valid),
      .s_probe_word     (s_probe_word),
      .s_probe_store    (s_probe_store),
      .m_probe_done     (m_probe_done),
      .m_probe_hit      (m_probe_hit),
      .pmp_cfg          (pmp_cfg),
      .pmp_addr         (pmp_addr),
      .pmp_machine      (pmp_machine),
      .region_cfg       (region_cfg),
      .m_mem_req_valid  (m_mem_req_valid),
      .m_mem_req_ready  (m_mem_req_ready),
      .m_mem_req_dest   (m_mem_req_dest),
      .m_mem_req        (m_mem_req),
      .s_mem_rsp_valid  (s_mem_rsp_valid),
      .s_mem_rsp        (s_mem_rsp),
      .buserr_valid     (buserr_valid),
      .buserr_addr      (buserr_addr)
  );

  // TEST STATE
  int passed = 0;
  int failed = 0;
  string case_name = "reset";
  int case_errors = 0;
  int total_errors = 0;

  task automatic error(string msg);
    if (case_errors < 6) $display("CASE %s: FAIL %s", case_name, msg);
    case_errors++;
    total_errors++;
  endtask

  // Knobs of the bus and register file models, set per case
  int ready_percent = 70;
  int lat_local_max = 6;
  int lat_remote_max = 10;
  int rd_delay_max = 3;
  int wr_delay_max = 3;
  int drain_cycles = 12;

  // Scratchpad: the model keeps logical words, the bank model physical {row, bank} words
  bit [31:0] ref_mem[SPM_WORDS];
  bit [31:0] phys[SPM_WORDS];
  bit err_phys[SPM_WORDS];
  bit [31:0] rf[NREGS][4];
  int unsigned err_words[$];

  // REGION MAP
  function automatic int map_index(int w);
    int bank;
    int row;
    bank = w & 31;
    row = w >> 5;
    for (int r = 0; r < `TRI_NUM_REGIONS; r++) begin
      bit [`TRI_REGION_W-1:0] cfg;
      int base;
      int limit;
      int k;
      int block;
      cfg = region_cfg[r*`TRI_REGION_W+:`TRI_REGION_W];
      base = int'(cfg[`TRI_REGION_BASE_LSB+:12]);
      limit = int'(cfg[`TRI_REGION_LIMIT_LSB+:12]);
      k = int'(cfg[`TRI_REGION_K_LSB+:4]);
      block = (w * 4) >> 7;
      if (cfg[`TRI_REGION_EN_LSB] && k >= `TRI_REGION_K_MIN && k <= `TRI_REGION_K_MAX &&
          base <= block && block < limit) begin
        bank = (w & 31) ^ ((w >> (k - 2)) & 31);
        break;
      end
    end
    return (row << 5) | bank;
  endfunction

  function automatic bit [`TRI_DEST_W-1:0] dest_of(int index);
    return ((index & 31) / `TRI_BANKS_PER_TILE == TILE_ID) ? `TRI_DEST_BANK : `TRI_DEST_REMOTE;
  endfunction

  // Rebuild the physical image after a region change, as software would rewrite the data
  task automatic load_phys();
    for (int w = 0; w < SPM_WORDS; w++) begin
      phys[map_index(w)] = ref_mem[w];
      err_phys[w] = 1'b0;
    end
    foreach (err_words[i]) err_phys[map_index(int'(err_words[i]))] = 1'b1;
  endtask

  // PMP MODEL
  // Priority, TOR, NA4 and NAPOT with a 4-byte grain, and M mode passing without a locked match.
  function automatic bit pmp_allows(bit [31:0] addr, int nbytes, bit store);
    for (int i = 0; i < 8; i++) begin
      bit [7:0] cfg;
      int matched;
      cfg = pmp_cfg[8*i+:8];
      matched = 0;
      for (int b = 0; b < nbytes; b++) begin
        bit [33:0] a;
        bit [33:0] lo;
        bit [33:0] hi;
        bit hit;
        a = {2'b00, addr + b};
        hit = 1'b0;
        case (cfg[4:3])
          2'd1: begin
            lo = (i == 0) ? 34'd0 : {pmp_addr[32*(i-1)+:32], 2'b00};
            hi = {pmp_addr[32*i+:32], 2'b00};
            hit = a >= lo && a < hi;
          end
          2'd2: begin
            lo = {pmp_addr[32*i+:32], 2'b00};
            hit = a >= lo && a < lo + 4;
          end
          2'd3: begin
            bit [33:0] size;
            int t;
            t = 0;
            while (t < 32 && pmp_addr[32*i+t]) t++;
            size = 34'd8 << t;
            lo = {pmp_addr[32*i+:32], 2'b00} & ~(size - 1);
            hit = a >= lo && a < lo + size;
          end
          default: hit = 1'b0;
        endcase
        if (hit) matched++;
      end
      if (matched != 0) begin
        if (matched != nbytes) return 1'b0;
        if (pmp_machine && !cfg[7]) return 1'b1;
        return store ? cfg[1] : cfg[0];
      end
    end
    return pmp_machine;
  endfunction

  // INSTRUCTION ENCODING AND SHAPE
  function automatic bit [2:0] width_code(int bytes);
    case (bytes)
      1: return 3'b000;
      2: return 3'b101;
      default: return 3'b110;
    endcase
  endfunction

  function automatic int lmul8(bit [2:0] code);
    case (code)
      `TRI_VLMUL_1: return 8;
      `TRI_VLMUL_2: return 16;
      `TRI_VLMUL_4: return 32;
      `TRI_VLMUL_8: return 64;
      `TRI_VLMUL_F8: return 1;
      `TRI_VLMUL_F4: return 2;
      default: return 4;
    endcase
  endfunction

  function automatic bit [31:0] encode(desc_t d);
    bit [4:0] field_rs2;
    bit [1:0] mop;
    bit [2:0] nf;
    bit [2:0] width;
    width = width_code(d.eew);
    nf = 3'(d.nf - 1);
    mop = 2'b00;
    field_rs2 = 5'b00000;
    case (d.form)
      F_STRIDED: begin
        mop = 2'b10;
        field_rs2 = 5'd11;
      end
      F_INDEXED: begin
        mop = d.ordered ? 2'b11 : 2'b01;
        field_rs2 = 5'(d.vs2);
        width = width_code(d.idx_eew);
      end
      F_MASK: begin
        field_rs2 = 5'b01011;
        nf = 3'd0;
      end
      F_WHOLE: begin
        field_rs2 = 5'b01000;
        nf = 3'(d.whole_n - 1);
      end
      F_FOF: field_rs2 = 5'b10000;
      default: field_rs2 = 5'b00000;
    endcase
    return {nf, 1'b0, mop, d.vm, field_rs2, 5'd10, width, 5'(d.vd),
            d.store ? `TRI_OPC_STORE_FP : `TRI_OPC_LOAD_FP};
  endfunction

  function automatic bit [31:0] vtype_of(desc_t d);
    bit [31:0] v;
    v = 32'd0;
    v[`TRI_VTYPE_VLMUL_LSB+:3] = d.lmul;
    v[`TRI_VTYPE_VSEW_LSB+:3] = (d.sew == 1) ? 3'd0 : (d.sew == 2) ? 3'd1 : 3'd2;
    v[`TRI_VTYPE_VTA_BIT] = d.vl[0];
    v[`TRI_VTYPE_VMA_BIT] = d.vl[1];
    return v;
  endfunction

  // Registers of one field group of the data, at least one
  function automatic int field_regs(desc_t d);
    int emul8;
    emul8 = d.eew * lmul8(d.lmul) / d.sew;
    return emul8 < 8 ? 1 : emul8 / 8;
  endfunction

  function automatic int index_regs(desc_t d);
    int emul8;
    emul8 = d.idx_eew * lmul8(d.lmul) / d.sew;
    return emul8 < 8 ? 1 : emul8 / 8;
  endfunction

  function automatic int evl_of(desc_t d);
    case (d.form)
      F_MASK: return (d.vl + 7) / 8;
      F_WHOLE: return d.whole_n * VLENB / d.eew;
      default: return d.vl;
    endcase
  endfunction

  function automatic bit [7:0] rf_byte(int r, int b);
    return rf[r][b/4][8*(b%4)+:8];
  endfunction

  function automatic bit [31:0] index_value(desc_t d, int e);
    bit [31:0] v;
    int pos;
    v = 32'd0;
    pos = e * d.idx_eew;
    for (int b = 0; b < d.idx_eew; b++) begin
      v[8*b+:8] = rf_byte(d.vs2 + (pos + b) / VLENB, (pos + b) % VLENB);
    end
    return v;
  endfunction

  function automatic bit active(desc_t d, int e);
    if (e < d.vstart || e >= evl_of(d)) return 1'b0;
    if (d.vm) return 1'b1;
    return rf[0][(e/8)/4][8*((e/8)%4)+(e%8)];
  endfunction

  function automatic bit [31:0] elem_addr(desc_t d, int e, int f);
    case (d.form)
      F_STRIDED: return d.rs1 + d.rs2 * e + f * d.eew;
      F_INDEXED: return d.rs1 + index_value(d, e) + f * d.eew;
      F_UNIT, F_FOF: return d.rs1 + e * d.nf * d.eew + f * d.eew;
      default: return d.rs1 + e * d.eew;
    endcase
  endfunction

  function automatic int fields_of(desc_t d);
    return (d.form == F_MASK || d.form == F_WHOLE) ? 1 : d.nf;
  endfunction

  // Misaligned (2) or access fault (1) of one element field, or 0
  function automatic int check_field(desc_t d, bit [31:0] addr);
    if (addr % d.eew != 0) return 2;
    if (addr < WINDOW_BASE || addr + d.eew - 1 > WINDOW_BASE + SPM_BYTES - 1) return 1;
    if (!pmp_allows(addr, d.eew, d.store)) return 1;
    return 0;
  endfunction

  // REFERENCE OF ONE INSTRUCTION
  // The element accesses in order, and the fault the instruction ends with.
  acc_t accs[$];
  int n_mandatory;
  bit exp_fault;
  bit exp_trim;
  bit exp_misaligned;
  int exp_vstart;
  bit [31:0] exp_tval;
  int seq_of_byte[NREGS*VLENB];

  task automatic build_reference(desc_t d);
    int evl;
    int fields;
    int regs;
    accs.delete();
    exp_fault = 1'b0;
    exp_trim = 1'b0;
    exp_misaligned = 1'b0;
    exp_vstart = 0;
    exp_tval = 32'd0;
    n_mandatory = 0;
    evl = evl_of(d);
    fields = fields_of(d);
    regs = field_regs(d);
    for (int e = 0; e < evl; e++) begin
      int kind;
      if (!active(d, e)) continue;
      kind = 0;
      for (int f = 0; f < fields; f++) begin
        acc_t a;
        int pos;
        a.e = e;
        a.f = f;
        a.addr = elem_addr(d, e, f);
        a.nbytes = d.eew;
        kind = check_field(d, a.addr);
        if (kind != 0) begin
          exp_misaligned = (kind == 2);
          exp_vstart = e;
          exp_tval = a.addr;
          if (d.form == F_FOF && e > 0) exp_trim = 1'b1;
          else exp_fault = 1'b1;
          break;
        end
        a.w = int'((a.addr - WINDOW_BASE) >> 2);
        pos = e * d.eew;
        if (d.form == F_WHOLE || d.form == F_MASK) a.rreg = d.vd + pos / VLENB;
        else a.rreg = d.vd + f * regs + pos / VLENB;
        a.rbyte = pos % VLENB;
        a.optional = 1'b0;
        a.be = 4'd0;
        a.data = 32'd0;
        for (int b = 0; b < d.eew; b++) begin
          a.be[(a.addr%4)+b] = 1'b1;
          a.data[8*((a.addr%4)+b)+:8] = rf_byte(a.rreg, a.rbyte + b);
        end
        accs.push_back(a);
      end
      if (kind != 0) begin
        // Fields ahead of the faulting one may or may not be performed
        n_mandatory = accs.size();
        for (int i = 0; i < accs.size(); i++) if (accs[i].e == e) begin
          accs[i].optional = 1'b1;
          n_mandatory--;
        end
        break;
      end
    end
    if (!exp_fault && !exp_trim) n_mandatory = accs.size();
    for (int i = 0; i < NREGS * VLENB; i++) seq_of_byte[i] = -1;
    if (!d.store) begin
      foreach (accs[i]) begin
        for (int b = 0; b < accs[i].nbytes; b++) seq_of_byte[accs[i].rreg*VLENB+accs[i].rbyte+b] = i;
      end
    end
  endtask

  // Request lists allowed for the accesses 0..n-1: one per element field, or, for plain
  // unit-stride forms, one per word and register (with byte enables) or one per contiguous run.
  function automatic bit plain_unit(desc_t d);
    return ((d.form == F_UNIT || d.form == F_FOF) && d.nf == 1) || d.form == F_MASK ||
        d.form == F_WHOLE;
  endfunction

  task automatic pack(int policy, int n, ref ereq_t out[$]);
    out.delete();
    for (int i = 0; i < n; i++) begin
      bit merge;
      merge = 1'b0;
      if (policy != 0 && out.size() != 0) begin
        acc_t p;
        p = accs[i-1];
        merge = out[$].w == accs[i].w && p.rreg == accs[i].rreg &&
            (policy == 1 || accs[i].e == p.e + 1);
      end
      if (merge) begin
        out[$].be |= accs[i].be;
        for (int b = 0; b < 4; b++) if (accs[i].be[b]) out[$].data[8*b+:8] = accs[i].data[8*b+:8];
        out[$].count++;
      end else begin
        ereq_t r;
        r.w = accs[i].w;
        r.be = accs[i].be;
        r.data = accs[i].data;
        r.first = i;
        r.count = 1;
        out.push_back(r);
      end
    end
  endtask

  // BANK AND CROSSBAR MODEL
  areq_t log_reqs[$];
  prsp_t pend[$];
  longint bank_last[`TRI_NUM_BANKS];
  bit [TAGS-1:0] tag_busy = '0;
  int inflight = 0;
  int max_inflight = 0;
  int want_inflight = 0;
  bit [31:0] buserr_seen[$];
  bit mem_ready_reg = 1'b0;
  int req_hold_cycles = 0;
  bit [`TRI_REQ_W-1:0] held_req;
  bit [`TRI_DEST_W-1:0] held_dest;
  bit req_pending_prev = 1'b0;

  assign m_mem_req_ready = mem_ready_reg;

  function automatic bit lane_taken(longint due, int lane);
    foreach (pend[i]) if (pend[i].due == due && pend[i].lane == lane) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_ready_reg <= 1'b0;
      s_mem_rsp_valid <= '0;
      s_mem_rsp <= '0;
    end else begin
      bit [LANES-1:0] valid_next;
      bit [LANES*`TRI_RSP_W-1:0] rsp_next;

      // Responses delivered in this cycle
      for (int i = 0; i < LANES; i++) begin
        if (s_mem_rsp_valid[i]) begin
          int tag;
          tag = int'(s_mem_rsp[i*`TRI_RSP_W+`TRI_RSP_TAG_LSB+:4]);
          tag_busy[tag] = 1'b0;
          inflight--;
        end
      end

      // Stability of a request that was not taken
      if (req_pending_prev) begin
        if (!m_mem_req_valid) error("request withdrawn before it was accepted");
        else if (m_mem_req !== held_req || m_mem_req_dest !== held_dest)
          error("request changed before it was accepted");
      end
      req_pending_prev = m_mem_req_valid && !mem_ready_reg;
      held_req = m_mem_req;
      held_dest = m_mem_req_dest;

      // Accepted request
      if (m_mem_req_valid && mem_ready_reg) begin
        areq_t a;
        prsp_t p;
        int index;
        int bank;
        int tag;
        int lat;
        bit [31:0] word;
        bit [3:0] be;
        bit [`TRI_OP_W-1:0] op;
        if (done_valid_count != 0) error("request after done_valid");
        a.dest = m_mem_req_dest;
        a.req = m_mem_req;
        a.cycle = cycle;
        log_reqs.push_back(a);
        index = int'(m_mem_req[`TRI_REQ_INDEX_LSB+:`TRI_INDEX_W]);
        bank = index & 31;
        tag = int'(m_mem_req[`TRI_REQ_TAG_LSB+:4]);
        op = m_mem_req[`TRI_REQ_OP_LSB+:`TRI_OP_W];
        be = m_mem_req[`TRI_REQ_BE_LSB+:4];
        if (tag_busy[tag]) error($sformatf("tag %0d issued while in flight", tag));
        tag_busy[tag] = 1'b1;
        inflight++;
        if (inflight > max_inflight) max_inflight = inflight;
        if (inflight > TAGS) error($sformatf("%0d requests in flight", inflight));
        word = phys[index];
        if (op == `TRI_OP_WRITE) begin
          for (int b = 0; b < 4; b++)
          if (be[b]) phys[index][8*b+:8] = m_mem_req[`TRI_REQ_DATA_LSB+8*b+:8];
        end
        p.rsp = '0;
        p.rsp[`TRI_RSP_TAG_LSB+:`TRI_TAG_W] = m_mem_req[`TRI_REQ_TAG_LSB+:`TRI_TAG_W];
        p.rsp[`TRI_RSP_SRC_LSB+:`TRI_SRC_W] = m_mem_req[`TRI_REQ_SRC_LSB+:`TRI_SRC_W];
        p.rsp[`TRI_RSP_CLS_LSB] = m_mem_req[`TRI_REQ_CLS_LSB];
        p.rsp[`TRI_RSP_ERR_LSB] = err_phys[index];
        p.rsp[`TRI_RSP_DATA_LSB+:32] = err_phys[index] ? (word ^ JUNK) :
            (op == `TRI_OP_WRITE ? 32'd0 : word);
        p.tag = tag;
        if (bank / `TRI_BANKS_PER_TILE == TILE_ID) begin
          lat = rnd_range(1, 1 + lat_local_max);
          p.lane = bank % `TRI_BANKS_PER_TILE;
        end else begin
          lat = rnd_range(4, 4 + lat_remote_max);
          p.lane = `TRI_BANKS_PER_TILE + (bank / `TRI_BANKS_PER_TILE) * `TRI_LINK_LANES +
              rnd_range(0, `TRI_LINK_LANES - 1);
        end
        p.due = cycle + lat;
        if (p.due <= bank_last[bank]) p.due = bank_last[bank] + 1;
        while (lane_taken(p.due, p.lane)) p.due++;
        bank_last[bank] = p.due;
        pend.push_back(p);
      end

      // Responses for the next cycle
      valid_next = '0;
      rsp_next = '0;
      for (int i = pend.size() - 1; i >= 0; i--) begin
        if (pend[i].due == cycle + 1) begin
          valid_next[pend[i].lane] = 1'b1;
          rsp_next[pend[i].lane*`TRI_RSP_W+:`TRI_RSP_W] = pend[i].rsp;
          pend.delete(i);
        end
      end
      s_mem_rsp_valid <= valid_next;
      s_mem_rsp <= rsp_next;
      mem_ready_reg <= chance(ready_percent);
    end
  end

  // Bus errors reported by the unit
  always @(posedge clk) if (rst_n && buserr_valid) buserr_seen.push_back(buserr_addr);

  // REGISTER FILE MODEL
  int rd_wait = 0;
  int wr_wait = 0;
  bit [NREGS-1:0] rd_last_seen;
  bit [NREGS-1:0] wr_last_seen;
  int wr_count[NREGS*VLENB];
  int wr_max_seq;
  int reads = 0;

  assign s_rd_grant = m_rd_valid && rd_wait == 0;
  assign s_wr_grant = m_wr_valid && wr_wait == 0;
  assign s_rd_data = s_rd_grant ? {rf[m_rd_reg][3], rf[m_rd_reg][2], rf[m_rd_reg][1],
                                   rf[m_rd_reg][0]} : 'x;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_wait <= 0;
      wr_wait <= 0;
    end else begin
      if (m_rd_valid) begin
        if (rd_wait == 0) begin
          reads++;
          if (rd_last_seen[m_rd_reg]) error($sformatf("v%0d read after its last read", m_rd_reg));
          if (m_rd_last) rd_last_seen[m_rd_reg] = 1'b1;
          rd_wait <= rnd_range(0, rd_delay_max);
        end else rd_wait <= rd_wait - 1;
      end
      if (m_wr_valid) begin
        if (wr_wait == 0) begin
          int lo;
          int hi;
          lo = 1 << 30;
          hi = -1;
          if (done_count != 0) error($sformatf("write of v%0d after done", m_wr_reg));
          if (wr_last_seen[m_wr_reg]) error($sformatf("v%0d written after its last write", m_wr_reg));
          if (m_wr_last) wr_last_seen[m_wr_reg] = 1'b1;
          for (int b = 0; b < VLENB; b++) begin
            if (m_wr_be[b]) begin
              int s;
              s = seq_of_byte[m_wr_reg*VLENB+b];
              if (s < 0) error($sformatf("write of v%0d byte %0d, which no element loads", m_wr_reg, b));
              else begin
                if (s < lo) lo = s;
                if (s > hi) hi = s;
              end
              wr_count[m_wr_reg*VLENB+b]++;
              if (wr_count[m_wr_reg*VLENB+b] == 2)
                error($sformatf("v%0d byte %0d written twice", m_wr_reg, b));
              rf[m_wr_reg][b/4][8*(b%4)+:8] <= m_wr_data[8*b+:8];
            end
          end
          if (hi >= 0 && lo <= wr_max_seq)
            error($sformatf("write of v%0d out of element order (access %0d after %0d)", m_wr_reg, lo,
                            wr_max_seq));
          if (hi > wr_max_seq) wr_max_seq = hi;
          wr_wait <= rnd_range(0, wr_delay_max);
        end else wr_wait <= wr_wait - 1;
      end
    end
  end

  // COMPLETION MONITOR
  int done_count = 0;
  int done_valid_count = 0;
  int clean_count = 0;
  int range_count = 0;
  bit clean_after_done = 1'b0;
  bit range_after_done = 1'b0;
  bit got_fault;
  bit got_trim;
  bit got_misaligned;
  bit got_store;
  bit [31:0] got_vstart;
  bit [31:0] got_tval;
  bit got_range_store;
  bit got_range_indexed;
  bit [31:0] got_range_first;
  bit [31:0] got_range_last;
  int pend_at_done = 0;
  int accept_count = 0;

  always @(posedge clk) if (rst_n && s_req_valid && s_req_ready) accept_count++;

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_done) done_count++;
      if (m_clean_valid) begin
        if (done_valid_count != 0) clean_after_done = 1'b1;
        clean_count++;
      end
      if (m_range_valid) begin
        if (done_valid_count != 0) range_after_done = 1'b1;
        range_count++;
        got_range_store = m_range_store;
        got_range_indexed = m_range_indexed;
        got_range_first = m_range_first;
        got_range_last = m_range_last;
      end
      if (m_done_valid) begin
        done_valid_count++;
        pend_at_done = inflight;
        got_fault = m_done_fault;
        got_trim = m_done_trim;
        got_misaligned = m_done_misaligned;
        got_store = m_done_store;
        got_vstart = m_done_vstart;
        got_tval = m_done_tval;
      end
    end
  end

  // PROBE DRIVER
  // Probes run while an indexed access with a reported range is in progress.
  bit probe_enable = 1'b0;
  int probes_answered = 0;
  int probes_hit = 0;
  bit [29:0] probe_words[$];
  desc_t cur;

  function automatic bit probe_expect(bit [29:0] word, bit store);
    int fields;
    if (!store && !cur.store) return 1'b0;
    fields = fields_of(cur);
    for (int e = 0; e < evl_of(cur); e++) begin
      if (!active(cur, e)) continue;
      for (int f = 0; f < fields; f++) begin
        bit [31:0] a;
        a = elem_addr(cur, e, f);
        for (int b = 0; b < cur.eew; b++) if (((a + b) >> 2) == {2'b00, word}) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  bit probe_answer = 1'b0;
  bit probe_answer_hit = 1'b0;

  always @(posedge clk) begin
    if (rst_n && m_probe_done) begin
      if (!s_probe_valid) error("probe answer without a probe");
      probe_answer = 1'b1;
      probe_answer_hit = m_probe_hit;
    end
  end

  initial begin
    s_probe_valid = 1'b0;
    s_probe_word = '0;
    s_probe_store = 1'b0;
    forever begin
      @(negedge clk);
      if (probe_enable && range_count != 0 && done_valid_count == 0 && probe_words.size() != 0 &&
          chance(50)) begin
        bit [29:0] word;
        bit store;
        bit expect_hit;
        int waited;
        word = probe_words[rnd_range(0, probe_words.size() - 1)];
        store = chance(50);
        expect_hit = probe_expect(word, store);
        probe_answer = 1'b0;
        s_probe_valid = 1'b1;
        s_probe_word = word;
        s_probe_store = store;
        waited = 0;
        forever begin
          @(negedge clk);
          if (probe_answer || done_valid_count != 0) break;
          waited++;
          if (waited > PROBE_TIMEOUT) begin
            error($sformatf("probe of word %h not answered in %0d cycles", word, PROBE_TIMEOUT));
            break;
          end
        end
        if (probe_answer) begin
          probes_answered++;
          if (probe_answer_hit) probes_hit++;
          if (probe_answer_hit !== expect_hit)
            error($sformatf("probe of word %h (%s) answered hit %0b, expected %0b", word,
                            store ? "store" : "load", probe_answer_hit, expect_hit));
        end
        s_probe_valid = 1'b0;
      end
    end
  end

  // RUN ONE INSTRUCTION
  desc_t last_desc;

  task automatic reset_monitors();
    done_count = 0;
    done_valid_count = 0;
    clean_count = 0;
    range_count = 0;
    clean_after_done = 1'b0;
    range_after_done = 1'b0;
    log_reqs.delete();
    buserr_seen.delete();
    rd_last_seen = '0;
    wr_last_seen = '0;
    max_inflight = 0;
    wr_max_seq = -1;
    for (int i = 0; i < NREGS * VLENB; i++) wr_count[i] = 0;
  endtask

  function automatic string form_name(desc_t d);
    string s;
    case (d.form)
      F_UNIT: s = d.nf > 1 ? $sformatf("seg%0d", d.nf) : "unit";
      F_STRIDED: s = d.nf > 1 ? $sformatf("sseg%0d", d.nf) : "strided";
      F_INDEXED: s = $sformatf("%s%0d%s", d.ordered ? "ox" : "ux", 8 * d.idx_eew,
                               d.nf > 1 ? $sformatf("seg%0d", d.nf) : "");
      F_MASK: s = "mask";
      F_WHOLE: s = $sformatf("whole%0d", d.whole_n);
      default: s = d.nf > 1 ? $sformatf("ffseg%0d", d.nf) : "ff";
    endcase
    return $sformatf("%s %s e%0d sew%0d lmul%0d/8 vl%0d vstart%0d vm%0b rs1 %h rs2 %h",
                     d.store ? "store" : "load", s, 8 * d.eew, 8 * d.sew, lmul8(d.lmul), d.vl,
                     d.vstart, d.vm, d.rs1, d.rs2);
  endfunction

  // Run d and compare everything with the model. Returns 1 if the case stays clean.
  task automatic run_instr(desc_t d, string name);
    bit [31:0] start_rf[NREGS][4];
    ereq_t cand[$];
    int policies[$];
    int matched_policy;
    int taken;
    int waited;
    string why;
    bit [31:0] exp_buserr[$];
    int words[$];

    case_name = name;
    case_errors = 0;
    cur = d;
    last_desc = d;
    build_reference(d);
    for (int r = 0; r < NREGS; r++) start_rf[r] = rf[r];
    reset_monitors();

    // Probe words: every element word of the access, its neighbours and masked or tail elements
    probe_words.delete();
    if (d.form == F_INDEXED) begin
      for (int e = 0; e < VLENB * 8 / d.idx_eew && e < 128; e++) begin
        if (d.vs2 + (e * d.idx_eew) / VLENB >= NREGS) break;
        for (int f = 0; f < d.nf; f++) begin
          bit [31:0] a;
          a = elem_addr(d, e, f);
          probe_words.push_back(a[31:2]);
          probe_words.push_back(a[31:2] + 30'd1);
        end
      end
    end
    probe_enable = d.form == F_INDEXED;

    // Hand over the instruction
    @(negedge clk);
    s_req_valid = 1'b1;
    s_req_instr = encode(d);
    s_req_rs1 = d.rs1;
    s_req_rs2 = d.rs2;
    s_req_vtype = vtype_of(d);
    s_req_vl = 8'(d.vl);
    s_req_vstart = 8'(d.vstart);
    waited = 0;
    accept_count = 0;
    while (accept_count == 0 && waited <= INSTR_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    s_req_valid = 1'b0;
    s_req_instr = rnd();
    s_req_rs1 = rnd();
    s_req_rs2 = rnd();
    s_req_vtype = rnd();
    s_req_vl = 8'(rnd());
    s_req_vstart = 8'(rnd());
    if (waited > INSTR_TIMEOUT) error("instruction never accepted");

    // Wait for both completion reports
    waited = 0;
    while ((done_count == 0 || done_valid_count == 0) && waited < INSTR_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= INSTR_TIMEOUT) error($sformatf("no completion in %0d cycles (done %0d, done_valid %0d)",
                                                 INSTR_TIMEOUT, done_count, done_valid_count));
    probe_enable = 1'b0;
    repeat (drain_cycles) @(negedge clk);

    // Completion reports
    if (done_count != 1) error($sformatf("%0d done pulses", done_count));
    if (done_valid_count != 1) error($sformatf("%0d done_valid pulses", done_valid_count));
    if (pend_at_done != 0) error($sformatf("done_valid with %0d requests unanswered", pend_at_done));
    if (s_req_ready !== 1'b1) error("not ready for the next instruction after done");
    if (got_fault !== exp_fault || got_trim !== exp_trim)
      error($sformatf("done fault %0b trim %0b, expected fault %0b trim %0b", got_fault, got_trim,
                      exp_fault, exp_trim));
    if (exp_fault || exp_trim) begin
      if (got_vstart !== exp_vstart)
        error($sformatf("done vstart %0d, expected %0d", got_vstart, exp_vstart));
    end
    if (exp_fault) begin
      if (got_tval !== exp_tval) error($sformatf("done tval %h, expected %h", got_tval, exp_tval));
      if (got_misaligned !== exp_misaligned)
        error($sformatf("done misaligned %0b, expected %0b", got_misaligned, exp_misaligned));
      if (got_store !== d.store) error($sformatf("done store %0b", got_store));
    end
    // An instruction without elements may leave both reports to done_valid
    if (exp_fault && clean_count != 0) error("reported clean and then faulted");
    if (!exp_fault && !exp_trim && accs.size() != 0 && clean_count != 1)
      error($sformatf("%0d clean reports for an access without a fault", clean_count));
    if (clean_count > 1) error($sformatf("%0d clean reports", clean_count));
    if (clean_after_done) error("clean reported after done");
    if (range_count > 1 || (range_count == 0 && accs.size() != 0))
      error($sformatf("%0d range reports", range_count));
    if (range_after_done) error("range reported after done");
    if (range_count != 0) begin
      if (got_range_store !== d.store || got_range_indexed !== (d.form == F_INDEXED))
        error($sformatf("range kind store %0b indexed %0b", got_range_store, got_range_indexed));
      for (int i = 0; i < accs.size(); i++) begin
        if (accs[i].addr < got_range_first || accs[i].addr + accs[i].nbytes - 1 > got_range_last) begin
          error($sformatf("range %h..%h misses element %0d field %0d at %h", got_range_first,
                          got_range_last, accs[i].e, accs[i].f, accs[i].addr));
          break;
        end
      end
    end

    if (want_inflight != 0 && max_inflight != want_inflight)
      error($sformatf("%0d requests in flight at most, expected %0d", max_inflight, want_inflight));

    // Requests against the allowed lists
    policies.delete();
    policies.push_back(0);
    if (plain_unit(d)) begin
      policies.delete();
      policies.push_back(1);
      policies.push_back(2);
    end
    matched_policy = -1;
    taken = 0;
    why = "";
    foreach (policies[pi]) begin
      string w;
      pack(policies[pi], n_mandatory, cand);
      w = "";
      if (log_reqs.size() < cand.size() || log_reqs.size() > cand.size() + (accs.size() - n_mandatory))
        w = $sformatf("%0d requests, expected %0d", log_reqs.size(), cand.size());
      for (int i = 0; i < log_reqs.size() && w == ""; i++) begin
        ereq_t r;
        bit [`TRI_REQ_W-1:0] q;
        if (i < cand.size()) r = cand[i];
        else begin
          r.w = accs[n_mandatory+i-cand.size()].w;
          r.be = accs[n_mandatory+i-cand.size()].be;
          r.data = accs[n_mandatory+i-cand.size()].data;
        end
        q = log_reqs[i].req;
        if (int'(q[`TRI_REQ_INDEX_LSB+:`TRI_INDEX_W]) != map_index(r.w))
          w = $sformatf("request %0d index %h, expected %h (offset %h)", i,
                        q[`TRI_REQ_INDEX_LSB+:`TRI_INDEX_W], map_index(r.w), r.w * 4);
        else if (log_reqs[i].dest !== dest_of(map_index(r.w)))
          w = $sformatf("request %0d dest %0d", i, log_reqs[i].dest);
        else if (q[`TRI_REQ_OP_LSB+:`TRI_OP_W] !== (d.store ? `TRI_OP_WRITE : `TRI_OP_READ))
          w = $sformatf("request %0d op %0d", i, q[`TRI_REQ_OP_LSB+:`TRI_OP_W]);
        else if (q[`TRI_REQ_SRC_LSB+:`TRI_SRC_W] !== `TRI_SRC_VLSU_BASE + HART_ID ||
                 q[`TRI_REQ_CLS_LSB] !== `TRI_CLS_BULK)
          w = $sformatf("request %0d src %0d cls %0b", i, q[`TRI_REQ_SRC_LSB+:`TRI_SRC_W],
                        q[`TRI_REQ_CLS_LSB]);
        else if (d.store && q[`TRI_REQ_BE_LSB+:4] !== r.be)
          w = $sformatf("request %0d be %b, expected %b (offset %h)", i, q[`TRI_REQ_BE_LSB+:4], r.be,
                        r.w * 4);
        else if (d.store) begin
          for (int b = 0; b < 4; b++)
          if (r.be[b] && q[`TRI_REQ_DATA_LSB+8*b+:8] !== r.data[8*b+:8])
            w = $sformatf("request %0d data %h, expected %h on be %b", i,
                          q[`TRI_REQ_DATA_LSB+:32], r.data, r.be);
        end
      end
      if (w == "") begin
        matched_policy = policies[pi];
        taken = log_reqs.size() - cand.size();
        break;
      end
      if (why == "") why = w;
    end
    if (matched_policy < 0) begin
      error(why);
      taken = 0;
    end

    // Expected registers and scratchpad
    for (int i = 0; i < n_mandatory + taken; i++) begin
      int w;
      w = accs[i].w;
      if (d.store) begin
        for (int b = 0; b < 4; b++) if (accs[i].be[b]) ref_mem[w][8*b+:8] = accs[i].data[8*b+:8];
      end else begin
        bit err;
        bit [31:0] value;
        err = 1'b0;
        foreach (err_words[j]) if (err_words[j] == w) err = 1'b1;
        value = err ? (ref_mem[w] ^ JUNK) : ref_mem[w];
        for (int b = 0; b < accs[i].nbytes; b++)
        start_rf[accs[i].rreg][(accs[i].rbyte+b)/4][8*((accs[i].rbyte+b)%4)+:8] =
            value[8*((accs[i].addr%4)+b)+:8];
      end
    end
    for (int r = 0; r < NREGS; r++) begin
      for (int j = 0; j < 4; j++) begin
        if (rf[r][j] !== start_rf[r][j]) begin
          error($sformatf("v%0d word %0d is %h, expected %h", r, j, rf[r][j], start_rf[r][j]));
          rf[r][j] = start_rf[r][j];
        end
      end
    end
    if (!d.store) begin
      for (int i = 0; i < n_mandatory + taken; i++) begin
        for (int b = 0; b < accs[i].nbytes; b++)
        if (wr_count[accs[i].rreg*VLENB+accs[i].rbyte+b] == 0) begin
          error($sformatf("v%0d byte %0d of element %0d never written", accs[i].rreg,
                          accs[i].rbyte + b, accs[i].e));
          break;
        end
      end
    end
    words.delete();
    foreach (accs[i]) words.push_back(accs[i].w);
    foreach (accs[i]) begin
      if (phys[map_index(accs[i].w)] !== ref_mem[accs[i].w]) begin
        error($sformatf("scratchpad offset %h is %h, expected %h", accs[i].w * 4,
                        phys[map_index(accs[i].w)], ref_mem[accs[i].w]));
        phys[map_index(accs[i].w)] = ref_mem[accs[i].w];
      end
    end

    // Bus errors
    exp_buserr.delete();
    foreach (log_reqs[i]) begin
      int index;
      index = int'(log_reqs[i].req[`TRI_REQ_INDEX_LSB+:`TRI_INDEX_W]);
      if (err_phys[index]) exp_buserr.push_back(WINDOW_BASE + 32'(inverse_hint(index, words) * 4));
    end
    exp_buserr.sort();
    buserr_seen.sort();
    if (exp_buserr != buserr_seen)
      error($sformatf("%0d bus errors reported, expected %0d", buserr_seen.size(), exp_buserr.size()));

    if (case_errors == 0) passed++;
    else begin
      failed++;
      $display("  (%s)", form_name(d));
      load_phys();
    end
  endtask

  // Logical word of a physical index among the words the access touches
  function automatic int inverse_hint(int index, int words[$]);
    foreach (words[i]) if (map_index(words[i]) == index) return words[i];
    return 0;
  endfunction

`include "vlsu_cases.svh"

  // WATCHDOG
  initial begin
    #(10 * WATCHDOG_CYCLES);
    $display("CASE watchdog: FAIL the run passed %0d cycles", WATCHDOG_CYCLES);
    $display("vlsu: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

endmodule
