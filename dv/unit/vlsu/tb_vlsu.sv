// Unit testbench of tri_vlsu against a reference model of the V memory rules.
`include "tri_defs.vh"
`include "tri_vec_defs.vh"

module tb_vlsu;

  parameter int ENABLE_PMP = 1;
  parameter int HART_ID = 5;
  localparam int TILE_ID = HART_ID / `TRI_CORES_PER_TILE;
  localparam bit [31:0] WINDOW_BASE = `TRI_WINDOW_BASE_DEFAULT;
  localparam int SPM_BYTES = 1 << `TRI_SPM_OFS_W;
  localparam int SPM_WORDS = SPM_BYTES / 4;
  localparam int NREGS = 32;
  localparam int VLENB = `TRI_VLENB;
  localparam int LANES = `TRI_VLSU_RSP_LANES;
  localparam int TAGS = 16;
  localparam int INSTR_TIMEOUT = 20000;
  // Probe answer after the probe is first seen, with no indexed instruction waiting: the cycle
  // of the request compare, then one per index register of the access in the sequencer and one
  // more
  localparam int PROBE_CYCLES = 10;
  localparam int RATE_SLACK = 3;
  // range of a unit-stride or strided access and check report of a checked one, after acceptance
  localparam int REPORT_CYCLE = 2;
  // check report of an unchecked access after acceptance, over its step count
  localparam int CHECK_CYCLES = 6;
  localparam int SLOTS = 4;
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
    int        form;
    bit        store;
    bit        ordered;
    int        nf;
    int        eew;        // data element bytes
    int        index_eew;  // index element bytes
    int        sew;        // bytes
    bit [2:0]  lmul;
    bit        vm;
    int        vd;
    int        vs2;
    int        whole_n;
    bit [31:0] rs1;
    bit [31:0] rs2;
    int        vl;
    int        vstart;
  } instruction_t;

  // One element field as the model accesses it
  typedef struct {
    int e;
    int f;
    bit [31:0] addr;
    int w;
    int nbytes;
    int data_reg;
    int data_byte;
    bit optional;
    bit [3:0] be;
    bit [31:0] data;
  } access_t;

  // One word request as the model expects it
  typedef struct {
    int w;
    bit [3:0] be;
    bit [31:0] data;
    int first;
    int count;
  } expected_request_t;

  // One word request as the unit sent it
  typedef struct {
    bit [`TRI_DEST_W-1:0] dest;
    bit [`TRI_REQ_W-1:0] req;
    longint cycle;
  } sent_request_t;

  typedef struct {
    longint due;
    int lane;
    bit [`TRI_RSP_W-1:0] rsp;
    int tag;
    int index;
    bit write;
  } pending_response_t;

  // RANDOM NUMBERS
  // A private xorshift generator keeps every run reproducible from +seed alone.
  bit [31:0] rng_state = 32'h1234_5678;

  // xorshift32 step of a generator's state
  function automatic bit [31:0] xorshift(ref bit [31:0] state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic bit [31:0] random_word();
    return xorshift(rng_state);
  endfunction

  function automatic int random_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(random_word() % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(random_word() % 100) < percent;
  endfunction

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #5 clk = ~clk;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic                                      rst_n;
  logic                                      s_req_valid;
  logic                                      s_req_ready;
  logic [                              31:0] s_req_instr;
  logic [                              31:0] s_req_rs1;
  logic [                              31:0] s_req_rs2;
  logic [                              31:0] s_req_vtype;
  logic [                               7:0] s_req_vl;
  logic [                               7:0] s_req_vstart;
  logic                                      s_req_checked;
  logic                                      s_issue;
  logic [                               1:0] m_rd_slot;
  logic [                               1:0] m_wr_slot;
  logic [                               1:0] m_done_slot;
  logic                                      m_rd_valid;
  logic                                      s_rd_grant;
  logic [                               4:0] m_rd_reg;
  logic                                      m_rd_last;
  logic [                             127:0] s_rd_data;
  logic                                      m_wr_valid;
  logic                                      s_wr_grant;
  logic [                               4:0] m_wr_reg;
  logic [                             127:0] m_wr_data;
  logic [                              15:0] m_wr_be;
  logic                                      m_wr_last;
  logic                                      m_done;
  logic                                      m_check_valid;
  logic                                      m_check_fault;
  logic                                      m_check_trim;
  logic                                      m_check_misaligned;
  logic [                              31:0] m_check_vstart;
  logic [                              31:0] m_check_tval;
  logic                                      m_done_valid;
  logic                                      m_range_valid;
  logic                                      m_range_store;
  logic                                      m_range_indexed;
  logic [                              31:0] m_range_first;
  logic [                              31:0] m_range_last;
  logic                                      s_probe_valid;
  logic [                              29:0] s_probe_word;
  logic                                      s_probe_store;
  logic                                      m_probe_done;
  logic                                      m_probe_hit;
  logic [                              63:0] pmp_cfg;
  logic [                             255:0] pmp_addr;
  logic                                      pmp_machine;
  logic [`TRI_NUM_REGIONS*`TRI_REGION_W-1:0] region_cfg;
  logic                                      m_mem_req_valid;
  logic                                      m_mem_req_ready;
  logic [                   `TRI_DEST_W-1:0] m_mem_req_dest;
  logic [                    `TRI_REQ_W-1:0] m_mem_req;
  logic [                         LANES-1:0] s_mem_rsp_valid;
  logic [              LANES*`TRI_RSP_W-1:0] s_mem_rsp;
  logic                                      buserr_valid;
  logic [                              31:0] buserr_addr;

  tri_vlsu #(
      .WINDOW_BASE(WINDOW_BASE),
      .ENABLE_PMP (ENABLE_PMP)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .hart_id            (4'(HART_ID)),
      .s_req_valid        (s_req_valid),
      .s_req_ready        (s_req_ready),
      .s_req_instr        (s_req_instr),
      .s_req_rs1          (s_req_rs1),
      .s_req_rs2          (s_req_rs2),
      .s_req_vtype        (s_req_vtype),
      .s_req_vl           (s_req_vl),
      .s_req_vstart       (s_req_vstart),
      .s_req_checked      (s_req_checked),
      .s_issue            (s_issue),
      .m_rd_slot          (m_rd_slot),
      .m_rd_valid         (m_rd_valid),
      .s_rd_grant         (s_rd_grant),
      .m_rd_reg           (m_rd_reg),
      .m_rd_last          (m_rd_last),
      .s_rd_data          (s_rd_data),
      .m_wr_valid         (m_wr_valid),
      .s_wr_grant         (s_wr_grant),
      .m_wr_reg           (m_wr_reg),
      .m_wr_data          (m_wr_data),
      .m_wr_be            (m_wr_be),
      .m_wr_last          (m_wr_last),
      .m_wr_slot          (m_wr_slot),
      .m_done             (m_done),
      .m_done_slot        (m_done_slot),
      .m_check_valid      (m_check_valid),
      .m_check_fault      (m_check_fault),
      .m_check_trim       (m_check_trim),
      .m_check_misaligned (m_check_misaligned),
      .m_check_vstart     (m_check_vstart),
      .m_check_tval       (m_check_tval),
      .m_done_valid       (m_done_valid),
      .m_range_valid      (m_range_valid),
      .m_range_store      (m_range_store),
      .m_range_indexed    (m_range_indexed),
      .m_range_first      (m_range_first),
      .m_range_last       (m_range_last),
      .s_probe_valid      (s_probe_valid),
      .s_probe_word       (s_probe_word),
      .s_probe_store      (s_probe_store),
      .m_probe_done       (m_probe_done),
      .m_probe_hit        (m_probe_hit),
      .pmp_cfg            (pmp_cfg),
      .pmp_addr           (pmp_addr),
      .pmp_machine        (pmp_machine),
      .region_cfg         (region_cfg),
      .debug_mode         (1'b0),
      .m_mem_req_valid    (m_mem_req_valid),
      .m_mem_req_ready    (m_mem_req_ready),
      .m_mem_req_dest     (m_mem_req_dest),
      .m_mem_req          (m_mem_req),
      .s_mem_rsp_valid    (s_mem_rsp_valid),
      .s_mem_rsp          (s_mem_rsp),
      .buserr_valid       (buserr_valid),
      .buserr_addr        (buserr_addr)
  );

  // TEST STATE
  bit verbose = $test$plusargs("verbose");

  // Instructions run, by form and kind, and by their ending
  int form_count[F_FOF+1][2];
  int segment_count[9];
  int ending_count[4];
  int passed = 0;
  int failed = 0;
  string case_name = "reset";
  // Prefix of the case names in the late_issue pass
  string pass_prefix = "";
  int case_errors = 0;
  int total_errors = 0;

  task automatic error(string msg);
    if (case_errors < 6) $display("CASE %s%s: FAIL %s", pass_prefix, case_name, msg);
    case_errors++;
    total_errors++;
  endtask

  // Knobs of the bus and register file models, set per case
  int ready_percent = 70;
  int lat_local_max = 6;
  int lat_remote_max = 10;
  int rd_delay_max = 3;
  int rd_delay_min = 0;
  int wr_delay_max = 3;
  int drain_cycles = 12;
  int lat_min = 0;

  // Scratchpad: the model keeps logical words, the bank model physical {row, bank} words
  bit [31:0] ref_mem[SPM_WORDS];
  bit [31:0] phys[SPM_WORDS];
  bit error_phys[SPM_WORDS];
  bit [31:0] rf[NREGS][4];
  int unsigned error_words[$];

  // REGION MAP
  function automatic int map_index(int w);
    int bank;
    int row;
    bank = w & 31;
    row  = w >> 5;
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
      error_phys[w] = 1'b0;
    end
    foreach (error_words[i]) error_phys[map_index(int'(error_words[i]))] = 1'b1;
  endtask

  // PMP MODEL
  // Priority, TOR, NA4 and NAPOT with a 4-byte grain, and M mode passing without a locked match.
  function automatic bit pmp_allows(bit [31:0] addr, int nbytes, bit store);
    if (ENABLE_PMP == 0) return 1'b1;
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
        a   = {2'b00, addr + b};
        hit = 1'b0;
        case (cfg[4:3])
          2'd1: begin
            lo  = (i == 0) ? 34'd0 : {pmp_addr[32*(i-1)+:32], 2'b00};
            hi  = {pmp_addr[32*i+:32], 2'b00};
            hit = a >= lo && a < hi;
          end
          2'd2: begin
            lo  = {pmp_addr[32*i+:32], 2'b00};
            hit = a >= lo && a < lo + 4;
          end
          2'd3: begin
            bit [33:0] size;
            int t;
            t = 0;
            while (t < 32 && pmp_addr[32*i+t]) t++;
            size = 34'd8 << t;
            lo   = {pmp_addr[32*i+:32], 2'b00} & ~(size - 1);
            hit  = a >= lo && a < lo + size;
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

  function automatic int lmul_eighths(bit [2:0] code);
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

  function automatic bit [31:0] encode(instruction_t d);
    bit [4:0] field_rs2;
    bit [1:0] mop;
    bit [2:0] nf;
    bit [2:0] width;
    bit [6:0] opcode;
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
        width = width_code(d.index_eew);
      end
      F_MASK: begin
        field_rs2 = 5'b01011;
        nf = 3'd0;
      end
      F_WHOLE: begin
        field_rs2 = 5'b01000;
        nf = 3'(d.whole_n - 1);
      end
      F_FOF:   field_rs2 = 5'b10000;
      default: field_rs2 = 5'b00000;
    endcase
    opcode = `TRI_OPC_LOAD_FP;
    if (d.store) opcode = `TRI_OPC_STORE_FP;
    return {nf, 1'b0, mop, d.vm, field_rs2, 5'd10, width, 5'(d.vd), opcode};
  endfunction

  function automatic bit [31:0] vtype_of(instruction_t d);
    bit [31:0] v;
    v = 32'd0;
    v[`TRI_VTYPE_VLMUL_LSB+:3] = d.lmul;
    v[`TRI_VTYPE_VSEW_LSB+:3] = (d.sew == 1) ? 3'd0 : (d.sew == 2) ? 3'd1 : 3'd2;
    v[`TRI_VTYPE_VTA_BIT] = d.vl[0];
    v[`TRI_VTYPE_VMA_BIT] = d.vl[1];
    return v;
  endfunction

  // Registers of one field group of the data, at least one
  function automatic int field_regs(instruction_t d);
    int emul_eighths;
    emul_eighths = d.eew * lmul_eighths(d.lmul) / d.sew;
    return emul_eighths < 8 ? 1 : emul_eighths / 8;
  endfunction

  function automatic int index_regs(instruction_t d);
    int emul_eighths;
    emul_eighths = d.index_eew * lmul_eighths(d.lmul) / d.sew;
    return emul_eighths < 8 ? 1 : emul_eighths / 8;
  endfunction

  function automatic int evl_of(instruction_t d);
    case (d.form)
      F_MASK:  return (d.vl + 7) / 8;
      F_WHOLE: return d.whole_n * VLENB / d.eew;
      default: return d.vl;
    endcase
  endfunction

  function automatic bit [7:0] rf_byte(int r, int b);
    return rf[r][b/4][8*(b%4)+:8];
  endfunction

  function automatic bit [31:0] index_value(instruction_t d, int e);
    bit [31:0] v;
    int pos;
    v   = 32'd0;
    pos = e * d.index_eew;
    for (int b = 0; b < d.index_eew; b++) begin
      v[8*b+:8] = rf_byte(d.vs2 + (pos + b) / VLENB, (pos + b) % VLENB);
    end
    return v;
  endfunction

  function automatic bit active(instruction_t d, int e);
    if (e < d.vstart || e >= evl_of(d)) return 1'b0;
    if (d.vm) return 1'b1;
    return rf[0][(e/8)/4][8*((e/8)%4)+(e%8)];
  endfunction

  function automatic bit [31:0] elem_addr(instruction_t d, int e, int f);
    case (d.form)
      F_STRIDED: return d.rs1 + d.rs2 * e + f * d.eew;
      F_INDEXED: return d.rs1 + index_value(d, e) + f * d.eew;
      F_UNIT, F_FOF: return d.rs1 + e * d.nf * d.eew + f * d.eew;
      default: return d.rs1 + e * d.eew;
    endcase
  endfunction

  function automatic int fields_of(instruction_t d);
    return (d.form == F_MASK || d.form == F_WHOLE) ? 1 : d.nf;
  endfunction

  // Steps of the check walker from vstart, at most one per element field or masked-off element
  function automatic int step_count(instruction_t d);
    int n;
    n = 0;
    for (int e = d.vstart; e < evl_of(d); e++) n += active(d, e) ? fields_of(d) : 1;
    return n;
  endfunction

  // An access handed over as checked is performed under the core's earlier verdict, so PMP
  // changed after that check no longer stops it.
  bit model_checked = 1'b0;
  // 0: never checked, 1: checked at random when the access cannot fault, 2: always then
  int checked_mode = 1;
  bit checked_now = 1'b0;

  // Misaligned (2) or access fault (1) of one element field, or 0
  function automatic int check_field(instruction_t d, bit [31:0] addr);
    if (model_checked) return 0;
    if (addr % d.eew != 0) return 2;
    if (addr < WINDOW_BASE || addr + d.eew - 1 > WINDOW_BASE + SPM_BYTES - 1) return 1;
    if (!pmp_allows(addr, d.eew, d.store)) return 1;
    return 0;
  endfunction

  // REFERENCE OF ONE INSTRUCTION
  // The element accesses in order, and the fault the instruction ends with.
  access_t accesses[$];
  int mandatory;
  bit expected_fault;
  bit expected_trim;
  bit expected_misaligned;
  int expected_vstart;
  bit [31:0] expected_tval;
  int access_of_byte[NREGS*VLENB];

  task automatic build_reference(instruction_t d);
    int evl;
    int fields;
    int regs;
    accesses.delete();
    expected_fault = 1'b0;
    expected_trim = 1'b0;
    expected_misaligned = 1'b0;
    expected_vstart = 0;
    expected_tval = 32'd0;
    mandatory = 0;
    evl = evl_of(d);
    fields = fields_of(d);
    regs = field_regs(d);
    for (int e = 0; e < evl; e++) begin
      int kind;
      if (!active(d, e)) continue;
      kind = 0;
      for (int f = 0; f < fields; f++) begin
        access_t a;
        int pos;
        a.e = e;
        a.f = f;
        a.addr = elem_addr(d, e, f);
        a.nbytes = d.eew;
        kind = check_field(d, a.addr);
        if (kind != 0) begin
          expected_misaligned = (kind == 2);
          expected_vstart = e;
          expected_tval = a.addr;
          if (d.form == F_FOF && e > 0) expected_trim = 1'b1;
          else expected_fault = 1'b1;
          break;
        end
        a.w = int'((a.addr - WINDOW_BASE) >> 2);
        pos = e * d.eew;
        if (d.form == F_WHOLE || d.form == F_MASK) a.data_reg = d.vd + pos / VLENB;
        else a.data_reg = d.vd + f * regs + pos / VLENB;
        a.data_byte = pos % VLENB;
        a.optional = 1'b0;
        a.be = 4'd0;
        a.data = 32'd0;
        for (int b = 0; b < d.eew; b++) begin
          a.be[(a.addr%4)+b] = 1'b1;
          a.data[8*((a.addr%4)+b)+:8] = rf_byte(a.data_reg, a.data_byte + b);
        end
        accesses.push_back(a);
      end
      if (kind != 0) begin
        // Fields ahead of the faulting one may or may not be performed
        mandatory = accesses.size();
        for (int i = 0; i < accesses.size(); i++)
        if (accesses[i].e == e) begin
          accesses[i].optional = 1'b1;
          mandatory--;
        end
        break;
      end
    end
    if (!expected_fault && !expected_trim) mandatory = accesses.size();
    for (int i = 0; i < NREGS * VLENB; i++) access_of_byte[i] = -1;
    if (!d.store) begin
      foreach (accesses[i]) begin
        for (int b = 0; b < accesses[i].nbytes; b++)
        access_of_byte[accesses[i].data_reg*VLENB+accesses[i].data_byte+b] = i;
      end
    end
  endtask

  // Request lists allowed for the accesses 0..n-1: one per element field, or, for plain
  // unit-stride forms, one per word and register (with byte enables) or one per contiguous run.
  function automatic bit plain_unit(instruction_t d);
    return ((d.form == F_UNIT || d.form == F_FOF) && d.nf == 1) || d.form == F_MASK ||
        d.form == F_WHOLE;
  endfunction

  task automatic pack(int policy, int n, ref expected_request_t out[$]);
    out.delete();
    for (int i = 0; i < n; i++) begin
      bit merge;
      merge = 1'b0;
      if (policy != 0 && out.size() != 0) begin
        access_t p;
        p = accesses[i-1];
        merge = out[$].w == accesses[i].w && p.data_reg == accesses[i].data_reg &&
            (policy == 1 || accesses[i].e == p.e + 1);
      end
      if (merge) begin
        out[$].be |= accesses[i].be;
        for (int b = 0; b < 4; b++)
        if (accesses[i].be[b]) out[$].data[8*b+:8] = accesses[i].data[8*b+:8];
        out[$].count++;
      end else begin
        expected_request_t r;
        r.w = accesses[i].w;
        r.be = accesses[i].be;
        r.data = accesses[i].data;
        r.first = i;
        r.count = 1;
        out.push_back(r);
      end
    end
  endtask

  // BANK AND CROSSBAR MODEL
  sent_request_t sent_requests[$];
  pending_response_t pending[$];
  longint bank_last[`TRI_NUM_BANKS];
  bit [TAGS-1:0] tag_busy = '0;
  int inflight = 0;
  int max_inflight = 0;
  int want_inflight = 0;
  bit want_rate = 1'b0;
  int multi_rsp_cycles = 0;
  int out_of_order = 0;
  int tag_order[$];
  bit [31:0] buserr_seen[$];
  bit crossbar_ready = 1'b0;
  int req_hold_cycles = 0;
  bit [`TRI_REQ_W-1:0] held_request;
  bit [`TRI_DEST_W-1:0] held_destination;
  bit request_waiting = 1'b0;
  // Responses held until every tag is in use (or requests stop), then sent in reverse order
  bit reverse_hold = 1'b0;
  longint last_request_cycle = 0;
  int reversed_rounds = 0;
  // Responses held from acceptance until the check report, or for hold_limit cycles
  bit hold_responses = 1'b0;
  int hold_limit = 0;
  bit hold_started = 1'b0;
  longint hold_start_cycle = 0;
  longint hold_release_cycle = 0;
  // Responses held while set, and sent in request order by release_responses
  bit hold_all = 1'b0;

  assign m_mem_req_ready = crossbar_ready;

  function automatic bit lane_taken(longint due, int lane);
    foreach (pending[i]) if (pending[i].due == due && pending[i].lane == lane) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      crossbar_ready <= 1'b0;
      s_mem_rsp_valid <= '0;
      s_mem_rsp <= '0;
    end else begin
      bit [LANES-1:0] valid_next;
      bit [LANES*`TRI_RSP_W-1:0] rsp_next;

      // Responses delivered in this cycle
      if ($countones(s_mem_rsp_valid) > 1) multi_rsp_cycles++;
      for (int i = 0; i < LANES; i++) begin
        if (s_mem_rsp_valid[i]) begin
          int tag;
          tag = int'(s_mem_rsp[i*`TRI_RSP_W+`TRI_RSP_TAG_LSB+:4]);
          if (tag_order.size() != 0 && tag_order[0] != tag) out_of_order++;
          foreach (tag_order[j])
          if (tag_order[j] == tag) begin
            tag_order.delete(j);
            break;
          end
          tag_busy[tag] = 1'b0;
          inflight--;
        end
      end

      // Stability of a request that was not taken
      if (request_waiting) begin
        if (!m_mem_req_valid) error("request withdrawn before it was accepted");
        else if (m_mem_req !== held_request || m_mem_req_dest !== held_destination)
          error("request changed before it was accepted");
      end
      request_waiting = m_mem_req_valid && !crossbar_ready;
      held_request = m_mem_req;
      held_destination = m_mem_req_dest;

      // Accepted request
      if (m_mem_req_valid && crossbar_ready) begin
        sent_request_t a;
        pending_response_t p;
        int index;
        int bank;
        int tag;
        int lat;
        bit [31:0] word;
        bit [3:0] be;
        bit [`TRI_OP_W-1:0] op;
        if (done_valid_count != 0 && !multi_mode) error("request after done_valid");
        a.dest  = m_mem_req_dest;
        a.req   = m_mem_req;
        a.cycle = cycle;
        sent_requests.push_back(a);
        index = int'(m_mem_req[`TRI_REQ_INDEX_LSB+:`TRI_INDEX_W]);
        bank = index & 31;
        tag = int'(m_mem_req[`TRI_REQ_TAG_LSB+:4]);
        op = m_mem_req[`TRI_REQ_OP_LSB+:`TRI_OP_W];
        be = m_mem_req[`TRI_REQ_BE_LSB+:4];
        if (tag_busy[tag]) error($sformatf("tag %0d issued while in flight", tag));
        tag_busy[tag] = 1'b1;
        tag_order.push_back(tag);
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
        p.rsp[`TRI_RSP_ERR_LSB] = error_phys[index];
        p.rsp[`TRI_RSP_DATA_LSB+:32] = error_phys[index] ? (word ^ JUNK) :
            (op == `TRI_OP_WRITE ? 32'd0 : word);
        p.tag = tag;
        p.index = index;
        p.write = (op == `TRI_OP_WRITE);
        if (bank / `TRI_BANKS_PER_TILE == TILE_ID) begin
          lat = random_range(1 + lat_min, 1 + lat_min + lat_local_max);
          p.lane = bank % `TRI_BANKS_PER_TILE;
        end else begin
          lat = random_range(4 + lat_min, 4 + lat_min + lat_remote_max);
          p.lane = `TRI_BANKS_PER_TILE + (bank / `TRI_BANKS_PER_TILE) * `TRI_LINK_LANES +
              random_range(0, `TRI_LINK_LANES - 1);
        end
        p.due = cycle + lat;
        if (p.due <= bank_last[bank]) p.due = bank_last[bank] + 1;
        while (lane_taken(p.due, p.lane)) p.due++;
        bank_last[bank] = p.due;
        if (reverse_hold || hold_responses || hold_all) p.due = cycle + 1000000;
        last_request_cycle = cycle;
        pending.push_back(p);
      end
      if (reverse_hold && pending.size() != 0 && pending[0].due > cycle + 100000 &&
          (inflight == TAGS || cycle - last_request_cycle > 30)) begin
        for (int i = 0; i < pending.size(); i++) pending[i].due = cycle + 1 + (pending.size() - i);
        reversed_rounds++;
      end

      if (hold_responses && s_req_valid && s_req_ready) begin
        hold_started = 1'b1;
        hold_start_cycle = cycle;
      end
      if (hold_responses && hold_started &&
          (m_check_valid || cycle - hold_start_cycle >= hold_limit)) begin
        for (int i = 0; i < pending.size(); i++) pending[i].due = cycle + 1 + i;
        hold_responses = 1'b0;
        hold_started = 1'b0;
        hold_release_cycle = cycle;
      end

      // Responses for the next cycle
      valid_next = '0;
      rsp_next   = '0;
      for (int i = pending.size() - 1; i >= 0; i--) begin
        if (pending[i].due == cycle + 1) begin
          valid_next[pending[i].lane] = 1'b1;
          rsp_next[pending[i].lane*`TRI_RSP_W+:`TRI_RSP_W] = pending[i].rsp;
          pending.delete(i);
        end
      end
      s_mem_rsp_valid <= valid_next;
      s_mem_rsp <= rsp_next;
      crossbar_ready <= chance(ready_percent);
    end
  end

  task automatic release_responses();
    hold_all = 1'b0;
    for (int i = 0; i < pending.size(); i++) pending[i].due = cycle + 2 + i;
  endtask

  // Bus errors reported by the unit
  // Bus errors come in request order, no later than the done report
  bit done_before_buserr = 1'b0;

  always @(posedge clk) begin
    if (rst_n && buserr_valid) begin
      if (done_before_buserr) error($sformatf("bus error for %h reported after done", buserr_addr));
      buserr_seen.push_back(buserr_addr);
    end
    if (rst_n && m_done_valid) done_before_buserr = 1'b1;
  end

  // Registers tri_vec reserves for the instruction: the data group, the index group and v0
  function automatic bit in_footprint(instruction_t d, int r);
    int span;
    span = (d.form == F_WHOLE) ? d.whole_n : (d.form == F_MASK ? 1 : field_regs(d) * d.nf);
    if (r >= d.vd && r < d.vd + span) return 1'b1;
    if (d.form == F_INDEXED && r >= d.vs2 && r < d.vs2 + index_regs(d)) return 1'b1;
    return !d.vm && r == 0;
  endfunction

  // REGISTER FILE MODEL
  int rd_wait = 0;
  int wr_wait = 0;
  bit [NREGS-1:0] rd_last_seen;
  bit [NREGS-1:0] wr_last_seen;
  int wr_count[NREGS*VLENB];
  int write_max_access;
  int reads = 0;

  // SEVERAL INSTRUCTIONS IN FLIGHT
  // Instruction n of a case has slot (slot_base + n) mod 4. Reads and writes are granted as
  // tri_vec does: a read waits for older writers of the register, a write for older readers.
  bit multi_mode = 1'b0;
  instruction_t multi_list[$];
  bit [NREGS-1:0] multi_reads[$];
  bit [NREGS-1:0] multi_writes[$];
  bit [NREGS-1:0] multi_selects[$];
  bit [NREGS-1:0] multi_rd_last[$];
  bit [NREGS-1:0] multi_wr_last[$];
  bit multi_data_read[$];
  int multi_accepted = 0;
  int multi_done = 0;
  // The last instruction of the list handed over unchecked, or -1
  int multi_unchecked = -1;
  int slot_base = 0;
  int starts_total = 0;
  int multi_last_writer = -1;
  bit [NREGS-1:0] rd_ok_slot[4];
  bit [NREGS-1:0] wr_ok_slot[4];

  function automatic int seq_of_slot(int slot);
    for (int n = multi_done; n < multi_accepted; n++) if ((slot_base + n) % 4 == slot) return n;
    return -1;
  endfunction

  always @(negedge clk) begin
    for (int slot = 0; slot < 4; slot++) begin
      int n;
      n = seq_of_slot(slot);
      rd_ok_slot[slot] = '1;
      wr_ok_slot[slot] = '1;
      if (n >= 0) begin
        for (int m = multi_done; m < n; m++) begin
          rd_ok_slot[slot] &= ~(multi_writes[m] & ~multi_wr_last[m]);
          wr_ok_slot[slot] &= ~(multi_reads[m] & ~multi_rd_last[m]);
          wr_ok_slot[slot] &= ~(multi_writes[m] & ~multi_wr_last[m]);
        end
      end
    end
  end

  assign s_rd_grant = m_rd_valid && rd_wait == 0 && (!multi_mode || rd_ok_slot[m_rd_slot][m_rd_reg]);
  assign s_wr_grant = m_wr_valid && wr_wait == 0 && (!multi_mode || wr_ok_slot[m_wr_slot][m_wr_reg]);
  assign s_rd_data = s_rd_grant ? {rf[m_rd_reg][3], rf[m_rd_reg][2], rf[m_rd_reg][1],
                                   rf[m_rd_reg][0]} : 'x;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_wait <= 0;
      wr_wait <= 0;
    end else begin
      if (m_rd_valid && multi_mode) begin
        if (s_rd_grant) begin
          int n;
          n = seq_of_slot(int'(m_rd_slot));
          if (n < 0) error($sformatf("read of v%0d for slot %0d, not in flight", m_rd_reg, m_rd_slot));
          else begin
            if (!multi_reads[n][m_rd_reg])
              error($sformatf("instruction %0d reads v%0d outside its footprint", n, m_rd_reg));
            if (multi_rd_last[n][m_rd_reg])
              error($sformatf("instruction %0d reads v%0d after its last read", n, m_rd_reg));
            if (m_rd_last) multi_rd_last[n][m_rd_reg] = 1'b1;
            // Store data comes after the mask and index reads of the same instruction
            if (n < multi_data_read.size()) begin
              if (multi_selects[n][m_rd_reg] && !data_reg_of(multi_list[n], m_rd_reg) &&
                  multi_data_read[n])
                error($sformatf("instruction %0d reads v%0d for its mask or index after its data",
                                n, m_rd_reg));
              if (data_reg_of(multi_list[n], m_rd_reg) && !multi_selects[n][m_rd_reg])
                multi_data_read[n] = 1'b1;
            end
          end
          rd_wait <= random_range(rd_delay_min, rd_delay_max);
        end else if (rd_wait != 0) rd_wait <= rd_wait - 1;
      end else if (m_rd_valid) begin
        if (rd_wait == 0) begin
          reads++;
          if (done_cycles.size() != 0 && cycle > done_cycles[0])
            error($sformatf("read of v%0d after done", m_rd_reg));
          if (!in_footprint(cur, m_rd_reg))
            error($sformatf("read of v%0d outside the footprint", m_rd_reg));
          if (rd_last_seen[m_rd_reg]) error($sformatf("v%0d read after its last read", m_rd_reg));
          if (m_rd_last) rd_last_seen[m_rd_reg] = 1'b1;
          rd_wait <= random_range(rd_delay_min, rd_delay_max);
        end else rd_wait <= rd_wait - 1;
      end
      if (m_wr_valid && multi_mode) begin
        if (s_wr_grant) begin
          int n;
          n = seq_of_slot(int'(m_wr_slot));
          if (n < 0) error($sformatf("write of v%0d for slot %0d, not in flight", m_wr_reg, m_wr_slot));
          else begin
            if (n < multi_last_writer)
              error($sformatf("instruction %0d writes v%0d after instruction %0d wrote", n,
                              m_wr_reg, multi_last_writer));
            multi_last_writer = n;
            if (!multi_writes[n][m_wr_reg])
              error($sformatf("instruction %0d writes v%0d outside its group", n, m_wr_reg));
            if (multi_wr_last[n][m_wr_reg])
              error($sformatf("instruction %0d writes v%0d after its last write", n, m_wr_reg));
            if (m_wr_last) multi_wr_last[n][m_wr_reg] = 1'b1;
          end
          for (int b = 0; b < VLENB; b++)
          if (m_wr_be[b]) rf[m_wr_reg][b/4][8*(b%4)+:8] <= m_wr_data[8*b+:8];
          wr_wait <= random_range(0, wr_delay_max);
        end else if (wr_wait != 0) wr_wait <= wr_wait - 1;
      end else if (m_wr_valid) begin
        if (wr_wait == 0) begin
          int lo;
          int hi;
          lo = 1 << 30;
          hi = -1;
          if (done_count != 0) error($sformatf("write of v%0d after done", m_wr_reg));
          if (wr_last_seen[m_wr_reg])
            error($sformatf("v%0d written after its last write", m_wr_reg));
          if (m_wr_last) wr_last_seen[m_wr_reg] = 1'b1;
          for (int b = 0; b < VLENB; b++) begin
            if (m_wr_be[b]) begin
              int s;
              s = access_of_byte[m_wr_reg*VLENB+b];
              if (s < 0)
                error($sformatf("write of v%0d byte %0d, which no element loads", m_wr_reg, b));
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
          if (hi >= 0 && lo <= write_max_access)
            error($sformatf(
                  "write of v%0d out of element order (access %0d after %0d)",
                  m_wr_reg,
                  lo,
                  write_max_access
                  ));
          if (hi > write_max_access) write_max_access = hi;
          wr_wait <= random_range(0, wr_delay_max);
        end else wr_wait <= wr_wait - 1;
      end
    end
  end

  // COMPLETION MONITOR
  typedef struct {
    bit fault;
    bit trim;
    bit misaligned;
    bit [31:0] vstart;
    bit [31:0] tval;
    longint cycle;
  } check_report_t;

  typedef struct {
    bit store;
    bit indexed;
    bit [31:0] first;
    bit [31:0] last;
    longint cycle;
  } range_report_t;

  // An accepted instruction of the case, with the cycles in which a read could hold up its checks
  typedef struct {
    instruction_t d;
    bit checked;
    int slot;
    longint cycle;
    int steps;
    int read_waits;
    bit read_seen;
    bit [NREGS-1:0] regs_read;
    bit [NREGS-1:0] regs_read_twice;
    longint copies_cycle;  // last grant of the sequencer's index reads
    int number;  // acceptances since reset before this one, which is also its issue number
  } accepted_t;

  // What the model expects of one check report
  typedef struct {
    bit fault;
    bit trim;
    bit misaligned;
    int vstart;
    bit [31:0] tval;
  } expected_check_t;

  int done_count = 0;
  int done_valid_count = 0;
  int range_count = 0;
  check_report_t checks_seen[$];
  range_report_t ranges_seen[$];
  longint done_cycles[$];
  int inflight_at_done[$];
  // Instruction numbers whose check report or range came after their own done
  int check_after_done[$];
  int range_after_done[$];
  int pending_at_done = 0;
  int accept_count = 0;
  longint accept_cycle = 0;
  accepted_t accepted[$];
  // What the driver presents, for the log of accepted instructions
  instruction_t offered;
  // Instructions accepted and not yet done since reset
  int instr_flight = 0;
  int accepts_since_reset = 0;
  int multi_max_flight;

  // ISSUE DRIVER
  // tri_vec issues the accepted instructions in order, at most one per cycle, each once a delay
  // drawn at its acceptance has passed. The delay counts from the cycle after the acceptance,
  // the earliest issue. A long one stands for an older instruction that holds the head of
  // tri_vec's queue. The delays come from a generator of their own, so the cases draw the same
  // instructions whatever the delays.
  bit [31:0] issue_rng_state = 32'h2545_f491;
  int issue_short_max = 3;
  int issue_long_percent = 5;
  int issue_long_min = 50;
  int issue_long_max = 400;
  // Set for the late_issue pass, in which most delays are long
  bit issue_late = 1'b0;
  localparam int LATE_PERCENT = 75;
  // Only the first instruction of a case draws a delay, and the others are issued right behind it
  bit issue_burst = 1'b0;
  // Delays of the next accepted instructions, taken before any drawn one
  int issue_fixed[$];
  longint issue_due[$];
  // Issue cycle by issue number since reset
  longint issued_at[int];
  int issues_since_reset = 0;
  int long_issues = 0;

  function automatic bit [31:0] issue_random();
    return xorshift(issue_rng_state);
  endfunction

  function automatic int issue_delay(bit first_of_case);
    int percent;
    if (issue_fixed.size() != 0) return issue_fixed.pop_front();
    if (issue_burst && !first_of_case) return 0;
    percent = issue_late ? LATE_PERCENT : issue_long_percent;
    if (int'(issue_random() % 100) < percent) begin
      long_issues++;
      return issue_long_min + int'(issue_random() % 32'(issue_long_max - issue_long_min + 1));
    end
    return int'(issue_random() % 32'(issue_short_max + 1));
  endfunction

  task automatic issue_knobs(int short_max, int long_percent, bit burst);
    issue_short_max = short_max;
    issue_long_percent = long_percent;
    issue_burst = burst;
  endtask

  task automatic issue_knobs_default();
    issue_knobs(3, 5, 1'b0);
  endtask

  initial begin
    s_issue = 1'b0;
    forever begin
      @(negedge clk);
      s_issue = rst_n && issue_due.size() != 0 && cycle >= issue_due[0];
      if (s_issue) void'(issue_due.pop_front());
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_due.delete();
      issued_at.delete();
      issues_since_reset = 0;
    end else if (s_issue) begin
      issued_at[issues_since_reset] = cycle;
      issues_since_reset++;
    end
  end

  // The cycle in which instruction n of the case was issued, or -1. It acts from the next cycle.
  function automatic longint issue_cycle(int n);
    if (n < 0 || n >= accepted.size() || !issued_at.exists(accepted[n].number)) return -1;
    return issued_at[accepted[n].number];
  endfunction

  function automatic bit entry_issued(int n);
    longint c;
    c = issue_cycle(n);
    return c >= 0 && c < cycle;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_req_ready !== (instr_flight < SLOTS))
        error($sformatf("ready %b with %0d instructions in flight", s_req_ready, instr_flight));
      instr_flight += int'(s_req_valid && s_req_ready) - int'(m_done_valid);
      if (multi_mode && instr_flight > multi_max_flight) multi_max_flight = instr_flight;
    end else instr_flight = 0;
    if (rst_n && s_req_valid && s_req_ready) begin
      accept_count++;
      accept_cycle = cycle;
      starts_total++;
      if (multi_mode) multi_accepted++;
    end
    if (rst_n && m_done_valid && multi_mode) begin
      if (multi_done >= multi_accepted) error("done with no instruction in flight");
      else if (int'(m_done_slot) != (slot_base + multi_done) % 4)
        error($sformatf("done of slot %0d, expected %0d", m_done_slot,
                        (slot_base + multi_done) % 4));
      multi_done++;
    end
    if (!rst_n) starts_total = 0;
  end

  // Index registers that hold elements first to evl - 1
  function automatic bit [NREGS-1:0] index_regs_from(instruction_t d, int first);
    bit [NREGS-1:0] r;
    r = '0;
    if (d.form != F_INDEXED) return r;
    for (int e = first; e < evl_of(d); e++) r[d.vs2+(e*d.index_eew)/VLENB] = 1'b1;
    return r;
  endfunction

  // Index registers that hold body elements
  function automatic bit [NREGS-1:0] body_index_regs(instruction_t d);
    return index_regs_from(d, d.vstart);
  endfunction

  // Index registers that the unit reads: those of elements 0 to evl - 1, the ones that hold
  // only elements below vstart included
  function automatic bit [NREGS-1:0] read_index_regs(instruction_t d);
    return index_regs_from(d, 0);
  endfunction

  // Index registers read although they hold no body element, each one read more ahead of the
  // checks
  function automatic int extra_index_reads(instruction_t d);
    return $countones(read_index_regs(d) & ~body_index_regs(d));
  endfunction

  // The sequencer's copies of a started indexed access are read once every index register it
  // reads was read a second time, after the read for the checks. They hold the values from the
  // cycle after the last grant.
  function automatic bit copies_read(int n);
    if (n >= accepted.size()) return 1'b0;
    if ((read_index_regs(accepted[n].d) & ~accepted[n].regs_read_twice) != '0) return 1'b0;
    return cycle > accepted[n].copies_cycle + 1;
  endfunction

  function automatic int entry_of_slot(int slot);
    for (int n = done_valid_count; n < accepted.size(); n++) if (accepted[n].slot == slot) return n;
    return -1;
  endfunction

  // The check report and the range of instruction n come no later than the n-th done. The core
  // takes a check report and a done of the same instruction in one cycle.
  always @(posedge clk) begin
    if (rst_n) begin
      // Before its issue an instruction reads only its mask and index registers, for its checks
      // and the probe, and never marks a read last. It writes no register, sends no request
      // and is not done.
      if (m_rd_valid) begin
        int n;
        n = entry_of_slot(int'(m_rd_slot));
        if (n >= 0 && !entry_issued(n)) begin
          if (accepted[n].checked)
            error($sformatf("read of v%0d by checked instruction %0d before its issue", m_rd_reg,
                            n));
          else if (m_rd_last || !selects_of(accepted[n].d)[m_rd_reg])
            error($sformatf("read of v%0d last %b by instruction %0d before its issue", m_rd_reg,
                            m_rd_last, n));
        end
      end
      if (m_wr_valid) begin
        int n;
        n = entry_of_slot(int'(m_wr_slot));
        if (n >= 0 && !entry_issued(n))
          error($sformatf("write of v%0d by instruction %0d before its issue", m_wr_reg, n));
      end
      if (m_mem_req_valid && !entry_issued(done_valid_count))
        error($sformatf("request while instruction %0d, the oldest not done, is not issued",
                        done_valid_count));
      if (m_done_valid && !entry_issued(done_valid_count))
        error($sformatf("done of instruction %0d before its issue", done_valid_count));

      // A read of another slot, or one not granted, may hold up an unchecked access's checks
      foreach (accepted[i])
      if (!accepted[i].checked && i >= checks_seen.size() && cycle > accepted[i].cycle &&
          m_rd_valid && (int'(m_rd_slot) != accepted[i].slot || !s_rd_grant))
        accepted[i].read_waits++;

      // An indexed access reports its range once its index registers are in the check copies
      if (m_range_valid && ranges_seen.size() < accepted.size()) begin
        accepted_t a;
        a = accepted[ranges_seen.size()];
        if ((body_index_regs(a.d) & ~a.regs_read) != '0)
          error($sformatf("range of instruction %0d before its index registers were read",
                          ranges_seen.size()));
      end

      // The first read of an unchecked access with a body is a check read of v0 or an index
      if (m_rd_valid && s_rd_grant) begin
        int n;
        n = entry_of_slot(int'(m_rd_slot));
        if (n >= 0) begin
          accepted_t a;
          a = accepted[n];
          if (!a.read_seen && !a.checked && a.d.vstart < evl_of(a.d) && selects_of(a.d) != '0 &&
              (!selects_of(a.d)[m_rd_reg] || m_rd_last))
            error($sformatf("first read of instruction %0d is v%0d last %b, not a check read", n,
                            m_rd_reg, m_rd_last));
          accepted[n].read_seen = 1'b1;
          if (a.regs_read[m_rd_reg] && entry_issued(n))
            accepted[n].regs_read_twice[m_rd_reg] = 1'b1;
          accepted[n].regs_read[m_rd_reg] = 1'b1;
          if (read_index_regs(a.d) != '0 && a.copies_cycle < 0 && copies_read(n))
            accepted[n].copies_cycle = cycle;
        end
      end

      if (s_req_valid && s_req_ready) begin
        accepted_t a;
        a.d = offered;
        a.checked = s_req_checked;
        a.slot = accepts_since_reset % SLOTS;
        accepts_since_reset++;
        a.cycle = cycle;
        a.steps = step_count(offered) + extra_index_reads(offered);
        a.read_waits = 0;
        a.read_seen = 1'b0;
        a.regs_read = '0;
        a.regs_read_twice = '0;
        a.copies_cycle = -1;
        a.number = accepts_since_reset - 1;
        issue_due.push_back(cycle + 1 + longint'(issue_delay(accepted.size() == 0)));
        accepted.push_back(a);
      end

      if (m_done) done_count++;
      if (m_check_valid) begin
        check_report_t c;
        c.fault = m_check_fault;
        c.trim = m_check_trim;
        c.misaligned = m_check_misaligned;
        c.vstart = m_check_vstart;
        c.tval = m_check_tval;
        c.cycle = cycle;
        if (done_valid_count > checks_seen.size()) check_after_done.push_back(checks_seen.size());
        checks_seen.push_back(c);
      end
      if (m_range_valid) begin
        range_report_t r;
        if (done_valid_count > ranges_seen.size()) range_after_done.push_back(ranges_seen.size());
        range_count++;
        r.cycle = cycle;
        r.store = m_range_store;
        r.indexed = m_range_indexed;
        r.first = m_range_first;
        r.last = m_range_last;
        ranges_seen.push_back(r);
      end
      if (m_done_valid) begin
        done_valid_count++;
        pending_at_done = inflight;
        done_cycles.push_back(cycle);
        inflight_at_done.push_back(inflight);
      end
    end else accepts_since_reset = 0;
  end

  function automatic string check_text(bit fault, bit trim, bit misaligned, int vstart,
                                       bit [31:0] tval);
    if (trim) return $sformatf("trim%s at %0d", fault ? " and fault" : "", vstart);
    if (fault) return $sformatf("%s fault at %0d tval %h", misaligned ? "misaligned" : "access",
                                vstart, tval);
    return "clean";
  endfunction

  // Compare the n-th check report with the model. vstart counts for a fault or trim, tval and
  // misaligned for a fault only.
  task automatic compare_check(int n, expected_check_t want);
    check_report_t c;
    bit same;
    if (n >= checks_seen.size()) begin
      error($sformatf("no check report for instruction %0d, expected %s", n,
                      check_text(want.fault, want.trim, want.misaligned, want.vstart, want.tval)));
      return;
    end
    c = checks_seen[n];
    same = c.fault == want.fault && c.trim == want.trim;
    if (same && (want.fault || want.trim)) same = c.vstart == 32'(want.vstart);
    if (same && want.fault) same = c.tval == want.tval && c.misaligned == want.misaligned;
    if (!same)
      error($sformatf("check report of instruction %0d: %s, expected %s", n,
                      check_text(c.fault, c.trim, c.misaligned, int'(c.vstart), c.tval),
                      check_text(want.fault, want.trim, want.misaligned, want.vstart,
                                 want.tval)));
  endtask

  // The n-th range report: the whole address space with the kind of the instruction
  task automatic compare_range(int n, instruction_t d);
    range_report_t r;
    if (n >= ranges_seen.size()) begin
      error($sformatf("no range report for instruction %0d", n));
      return;
    end
    r = ranges_seen[n];
    if (r.store !== d.store || r.indexed !== (d.form == F_INDEXED))
      error($sformatf("range of instruction %0d: store %0b indexed %0b", n, r.store, r.indexed));
    if (r.first !== 32'd0 || r.last !== 32'hffff_ffff)
      error($sformatf("range of instruction %0d is %h..%h", n, r.first, r.last));
  endtask

  // Cycles of the check report and the range of every instruction of the case, from its
  // acceptance. An unchecked access is allowed one cycle more for each cycle in which a read
  // could hold up its checks, and for each index register it reads that holds no body element.
  task automatic compare_report_cycles();
    foreach (accepted[i]) begin
      accepted_t a;
      longint check;
      longint range;
      a = accepted[i];
      check = i < checks_seen.size() ? checks_seen[i].cycle - a.cycle : -1;
      range = i < ranges_seen.size() ? ranges_seen[i].cycle - a.cycle : -1;
      if (check < 0 || range < 0) continue;
      if (a.checked && check != REPORT_CYCLE)
        error($sformatf("check report of checked instruction %0d in cycle %0d, expected %0d", i,
                        check, REPORT_CYCLE));
      if (!a.checked && check > CHECK_CYCLES + a.steps + a.read_waits)
        error($sformatf("check report of instruction %0d in cycle %0d, bound %0d for %0d %s", i,
                        check, CHECK_CYCLES + a.steps + a.read_waits, a.steps,
                        $sformatf("steps and %0d read waits", a.read_waits)));
      if (a.d.form != F_INDEXED && range != REPORT_CYCLE)
        error($sformatf("range of instruction %0d in cycle %0d, expected %0d", i, range,
                        REPORT_CYCLE));
      if (range > check)
        error($sformatf("range of instruction %0d in cycle %0d, after its check report in %0d", i,
                        range, check));
    end
  endtask

  // The model's report of the instruction that build_reference last ran on
  function automatic expected_check_t expected_check();
    expected_check_t want;
    want.fault = expected_fault;
    want.trim = expected_trim;
    want.misaligned = expected_misaligned;
    want.vstart = expected_vstart;
    want.tval = expected_tval;
    return want;
  endfunction

  // PROBE DRIVER
  // Probes run while an indexed access with a reported range is in progress.
  bit probe_enable = 1'b0;
  int probes_answered = 0;
  int probes_before_issue = 0;
  int probes_hit = 0;
  bit [29:0] probe_words[$];
  instruction_t cur;

  // 1: a performed element field touches the word, 2: only fields that fault or follow a
  // fault do, so either answer is safe, 0: nothing of the access touches it
  function automatic int probe_expect(bit [29:0] word, bit store);
    int result;
    if (!store && !cur.store) return 0;
    result = 0;
    for (int e = 0; e < evl_of(cur); e++) begin
      if (!active(cur, e)) continue;
      for (int f = 0; f < fields_of(cur); f++) begin
        bit [31:0] a;
        a = elem_addr(cur, e, f);
        for (int b = 0; b < cur.eew; b++) if (((a + b) >> 2) == {2'b00, word}) result = 2;
      end
    end
    foreach (accesses[i]) begin
      if (accesses[i].optional) continue;
      if ((accesses[i].addr >> 2) == {2'b00, word}) return 1;
    end
    return result;
  endfunction

  // An element field still to be performed (not requested yet, or requested and not answered)
  // that touches the word forces a hit. One already answered is performed at its bank.
  function automatic bit probe_unresolved(bit [29:0] word, bit store);
    int index;
    int sent;
    int wanted;
    if (!store && !cur.store) return 1'b0;
    index = map_index(int'(word) - int'(WINDOW_BASE >> 2));
    foreach (pending[i]) if (pending[i].index == index && (store || pending[i].write)) return 1'b1;
    sent = 0;
    foreach (sent_requests[i])
    if (int'(sent_requests[i].req[`TRI_REQ_INDEX_LSB+:`TRI_INDEX_W]) == index) sent++;
    wanted = 0;
    for (int i = 0; i < mandatory; i++)
    if (accesses[i].w == int'(word) - int'(WINDOW_BASE >> 2)) wanted++;
    return sent < wanted;
  endfunction

  bit probe_answer = 1'b0;
  bit probe_must_hit = 1'b0;
  bit probe_answer_hit = 1'b0;
  bit probe_answer_late = 1'b0;
  bit probe_busy = 1'b0;
  bit done_before_probe = 1'b0;
  // Cycles in which a read waits for its grant while a probe is raised
  int probe_read_waits = 0;

  // An answer after done_valid concerns an access the core no longer waits for
  always @(posedge clk) begin
    if (rst_n && m_probe_done) begin
      if (!s_probe_valid) error("probe answer without a probe");
      probe_answer = 1'b1;
      probe_answer_hit = m_probe_hit;
      probe_must_hit = probe_unresolved(s_probe_word, s_probe_store);
      probe_answer_late = done_before_probe;
    end
    if (rst_n && m_done_valid) done_before_probe = 1'b1;
  end

  // The first active element field touching the word, for the failure line
  function automatic string probe_witness(bit [29:0] word);
    for (int e = 0; e < evl_of(cur); e++) begin
      if (!active(cur, e)) continue;
      for (int f = 0; f < fields_of(cur); f++) begin
        bit [31:0] a;
        a = elem_addr(cur, e, f);
        if ((a >> 2) == {2'b00, word} || ((a + cur.eew - 1) >> 2) == {2'b00, word})
          return $sformatf("element %0d field %0d at %h", e, f, a);
      end
    end
    return "no active element touches it";
  endfunction

  initial begin
    s_probe_valid = 1'b0;
    s_probe_word  = '0;
    s_probe_store = 1'b0;
    forever begin
      @(negedge clk);
      if (probe_enable && range_count != 0 && done_valid_count == 0 && probe_words.size() != 0 &&
          chance(
              50
          )) begin
        bit [29:0] word;
        bit store;
        int expect_hit;
        int waited;
        int dones;
        int bound;
        bit waiting;
        probe_busy = 1'b1;
        word = probe_words[random_range(0, probe_words.size()-1)];
        store = chance(50);
        expect_hit = probe_expect(word, store);
        probe_answer = 1'b0;
        s_probe_valid = 1'b1;
        s_probe_word = word;
        s_probe_store = store;
        // An access not issued yet cannot start while the probe is raised, so the probe scans
        // it in its check copies as a waiting access.
        waiting = !entry_issued(0);
        probe_read_waits = 0;
        waited = 0;
        dones = done_valid_count;
        forever begin
          @(negedge clk);
          if (probe_answer) break;
          waited++;
          // A done ends the scan, and the probe is taken again. The access is scanned once its
          // own index copies are read.
          if (!waiting && (done_valid_count != dones || !copies_read(0))) begin
            dones = done_valid_count;
            waited = 0;
          end
          if (waited > INSTR_TIMEOUT) break;
        end
        bound = PROBE_CYCLES + (waiting ? waiting_scan_cycles(cur, 1'b0) + probe_read_waits : 0);
        if (!probe_answer) error($sformatf("probe of word %h not answered", word));
        else if (waited > bound)
          error($sformatf("probe of word %h (%s%s) answered in cycle %0d, expected %0d at most",
                          word, store ? "store" : "load", waiting ? ", not issued" : "", waited,
                          bound));
        if (probe_answer && !probe_answer_late) begin
          probes_answered++;
          if (waiting) probes_before_issue++;
          if (probe_answer_hit) probes_hit++;
          if (expect_hit == 1 && !probe_must_hit) expect_hit = 2;
          if (expect_hit != 2 && probe_answer_hit !== expect_hit[0])
            error($sformatf(
                  "probe of word %h (%s) answered hit %0b, expected %0b (%s)",
                  word,
                  store ? "store" : "load",
                  probe_answer_hit,
                  expect_hit,
                  probe_witness(
                      word
                  )
                  ));
        end
        s_probe_valid = 1'b0;
        probe_busy = 1'b0;
      end
    end
  end

  // RUN ONE INSTRUCTION
  instruction_t last_desc;
  bit first_cycle_after_reset = 1'b0;

  task automatic reset_monitors();
    done_count = 0;
    done_valid_count = 0;
    range_count = 0;
    accepted.delete();
    checks_seen.delete();
    ranges_seen.delete();
    done_cycles.delete();
    inflight_at_done.delete();
    check_after_done.delete();
    range_after_done.delete();
    sent_requests.delete();
    buserr_seen.delete();
    done_before_buserr = 1'b0;
    rd_last_seen = '0;
    wr_last_seen = '0;
    max_inflight = 0;
    done_before_probe = 1'b0;
    write_max_access = -1;
    for (int i = 0; i < NREGS * VLENB; i++) wr_count[i] = 0;
  endtask

  function automatic string form_name(instruction_t d);
    string s;
    case (d.form)
      F_UNIT: s = d.nf > 1 ? $sformatf("seg%0d", d.nf) : "unit";
      F_STRIDED: s = d.nf > 1 ? $sformatf("sseg%0d", d.nf) : "strided";
      F_INDEXED:
      s = $sformatf(
          "%s%0d%s",
          d.ordered ? "ox" : "ux",
          8 * d.index_eew,
          d.nf > 1 ? $sformatf(
              "seg%0d", d.nf
          ) : ""
      );
      F_MASK: s = "mask";
      F_WHOLE: s = $sformatf("whole%0d", d.whole_n);
      default: s = d.nf > 1 ? $sformatf("ffseg%0d", d.nf) : "ff";
    endcase
    return $sformatf(
        "%s %s e%0d sew%0d lmul%0d/8 vl%0d vstart%0d vm%0b rs1 %h rs2 %h",
        d.store ? "store" : "load",
        s,
        8 * d.eew,
        8 * d.sew,
        lmul_eighths(
            d.lmul
        ),
        d.vl,
        d.vstart,
        d.vm,
        d.rs1,
        d.rs2
    );
  endfunction

  // Run d and compare everything with the model. Returns 1 if the case stays clean.
  task automatic run_instr(instruction_t d, string name);
    bit [31:0] start_rf[NREGS][4];
    expected_request_t candidates[$];
    int policies[$];
    int matched_policy;
    int taken;
    int waited;
    string why;
    bit [31:0] expected_buserr[$];
    int words[$];

    case_name   = name;
    case_errors = 0;
    if (verbose) $display("[%0t] %s: %s", $time, name, form_name(d));
    cur = d;
    last_desc = d;
    build_reference(d);
    form_count[d.form][d.store]++;
    segment_count[d.nf]++;
    ending_count[expected_trim ? 3 : expected_fault ? (expected_misaligned ? 2 : 1) : 0]++;
    for (int r = 0; r < NREGS; r++) start_rf[r] = rf[r];
    reset_monitors();
    checked_now = model_checked;
    if (d.form != F_INDEXED && d.form != F_FOF && !expected_fault && !expected_trim)
      checked_now = checked_now || checked_mode == 2 || (checked_mode == 1 && chance(50));

    // Probe words: every element word of the access, its neighbours and masked or tail elements
    probe_words.delete();
    if (d.form == F_INDEXED) begin
      for (int e = 0; e < VLENB * 8 / d.index_eew && e < 128; e++) begin
        if (d.vs2 + (e * d.index_eew) / VLENB >= NREGS) break;
        for (int f = 0; f < d.nf; f++) begin
          bit [31:0] a;
          a = elem_addr(d, e, f);
          probe_words.push_back(a[31:2]);
          probe_words.push_back(a[31:2] + 30'd1);
        end
      end
    end
    probe_enable = d.form == F_INDEXED;

    // Hand over the instruction, as tri_vec does only while the unit has room
    if (!first_cycle_after_reset) @(negedge clk);
    waited = 0;
    while (!s_req_ready && waited <= INSTR_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    offered = d;
    s_req_valid = 1'b1;
    s_req_instr = encode(d);
    s_req_rs1 = d.rs1;
    s_req_rs2 = d.rs2;
    s_req_vtype = vtype_of(d);
    s_req_vl = 8'(d.vl);
    s_req_vstart = 8'(d.vstart);
    s_req_checked = checked_now;
    waited = 0;
    accept_count = 0;
    while (accept_count == 0 && waited <= INSTR_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    s_req_valid = 1'b0;
    s_req_instr = random_word();
    s_req_rs1 = random_word();
    s_req_rs2 = random_word();
    s_req_vtype = random_word();
    s_req_vl = 8'(random_word());
    s_req_vstart = 8'(random_word());
    s_req_checked = chance(50);
    if (waited > INSTR_TIMEOUT) error("instruction never accepted");

    // Wait for both completion reports
    waited = 0;
    while ((done_count == 0 || done_valid_count == 0) && waited < INSTR_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= INSTR_TIMEOUT)
      error($sformatf(
            "no completion in %0d cycles (done %0d, done_valid %0d)",
            INSTR_TIMEOUT,
            done_count,
            done_valid_count
            ));
    probe_enable = 1'b0;
    while (probe_busy) @(negedge clk);
    repeat (drain_cycles) @(negedge clk);

    // Completion reports
    if (done_count != 1) error($sformatf("%0d done pulses", done_count));
    if (done_valid_count != 1) error($sformatf("%0d done_valid pulses", done_valid_count));
    if (pending_at_done != 0)
      error($sformatf("done_valid with %0d requests unanswered", pending_at_done));
    if (drain_cycles >= 12 && s_req_ready !== 1'b1)
      error("not ready for a new instruction while idle");
    if (checks_seen.size() != 1) error($sformatf("%0d check reports", checks_seen.size()));
    compare_check(0, expected_check());
    if (check_after_done.size() != 0)
      error($sformatf("check report in cycle %0d, after done in cycle %0d",
                      checks_seen[0].cycle - accept_cycle,
                      done_cycles.size() != 0 ? done_cycles[0] - accept_cycle : -1));
    if (range_count != 1) error($sformatf("%0d range reports", range_count));
    if (range_after_done.size() != 0) error("range reported after done");
    compare_range(0, d);
    compare_report_cycles();

    if (want_rate && sent_requests.size() > 1 &&
        sent_requests[$].cycle - sent_requests[0].cycle > sent_requests.size() - 1 + RATE_SLACK)
      error($sformatf(
            "%0d requests took %0d cycles from the first to the last",
            sent_requests.size(),
            sent_requests[$].cycle - sent_requests[0].cycle + 1
            ));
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
    foreach (policies[policy_index]) begin
      string w;
      pack(policies[policy_index], mandatory, candidates);
      w = "";
      if (sent_requests.size() < candidates.size() ||
          sent_requests.size() > candidates.size() + (accesses.size() - mandatory))
        w = $sformatf("%0d requests, expected %0d", sent_requests.size(), candidates.size());
      for (int i = 0; i < sent_requests.size() && w == ""; i++) begin
        expected_request_t r;
        bit [`TRI_REQ_W-1:0] q;
        if (i < candidates.size()) r = candidates[i];
        else begin
          r.w = accesses[mandatory+i-candidates.size()].w;
          r.be = accesses[mandatory+i-candidates.size()].be;
          r.data = accesses[mandatory+i-candidates.size()].data;
        end
        q = sent_requests[i].req;
        if (int'(q[`TRI_REQ_INDEX_LSB+:`TRI_INDEX_W]) != map_index(r.w))
          w = $sformatf(
              "request %0d index %h, expected %h (offset %h)",
              i,
              q[`TRI_REQ_INDEX_LSB+:`TRI_INDEX_W],
              map_index(
                  r.w
              ),
              r.w * 4
          );
        else if (sent_requests[i].dest !== dest_of(map_index(r.w)))
          w = $sformatf("request %0d dest %0d", i, sent_requests[i].dest);
        else if (q[`TRI_REQ_OP_LSB+:`TRI_OP_W] !== (d.store ? `TRI_OP_WRITE : `TRI_OP_READ))
          w = $sformatf("request %0d op %0d", i, q[`TRI_REQ_OP_LSB+:`TRI_OP_W]);
        else if (q[`TRI_REQ_SRC_LSB+:`TRI_SRC_W] !== `TRI_SRC_VLSU_BASE + HART_ID ||
                 q[`TRI_REQ_CLS_LSB] !== `TRI_CLS_BULK)
          w = $sformatf(
              "request %0d src %0d cls %0b", i, q[`TRI_REQ_SRC_LSB+:`TRI_SRC_W], q[`TRI_REQ_CLS_LSB]
          );
        else if (d.store && q[`TRI_REQ_BE_LSB+:4] !== r.be)
          w = $sformatf(
              "request %0d be %b, expected %b (offset %h)", i, q[`TRI_REQ_BE_LSB+:4], r.be, r.w * 4
          );
        else if (d.store) begin
          for (int b = 0; b < 4; b++)
          if (r.be[b] && q[`TRI_REQ_DATA_LSB+8*b+:8] !== r.data[8*b+:8])
            w = $sformatf(
                "request %0d data %h, expected %h on be %b",
                i,
                q[`TRI_REQ_DATA_LSB+:32],
                r.data,
                r.be
            );
        end
      end
      if (w == "") begin
        matched_policy = policies[policy_index];
        taken = sent_requests.size() - candidates.size();
        break;
      end
      if (why == "") why = w;
    end
    if (matched_policy < 0) begin
      error(why);
      taken = 0;
    end

    // Expected registers and scratchpad
    for (int i = 0; i < mandatory + taken; i++) begin
      int w;
      w = accesses[i].w;
      if (d.store) begin
        for (int b = 0; b < 4; b++)
        if (accesses[i].be[b]) ref_mem[w][8*b+:8] = accesses[i].data[8*b+:8];
      end else begin
        bit err;
        bit [31:0] value;
        err = 1'b0;
        foreach (error_words[j]) if (error_words[j] == w) err = 1'b1;
        value = err ? (ref_mem[w] ^ JUNK) : ref_mem[w];
        for (int b = 0; b < accesses[i].nbytes; b++)
        start_rf[accesses[i].data_reg][(accesses[i].data_byte+b)/4]
            [8*((accesses[i].data_byte+b)%4)+:8] =
            value[8*((accesses[i].addr%4)+b)+:8];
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
      for (int i = 0; i < mandatory + taken; i++) begin
        for (int b = 0; b < accesses[i].nbytes; b++)
        if (wr_count[accesses[i].data_reg*VLENB+accesses[i].data_byte+b] == 0) begin
          error($sformatf(
                "v%0d byte %0d of element %0d never written",
                accesses[i].data_reg,
                accesses[i].data_byte + b,
                accesses[i].e
                ));
          break;
        end
      end
    end
    words.delete();
    foreach (accesses[i]) words.push_back(accesses[i].w);
    foreach (accesses[i]) begin
      if (phys[map_index(accesses[i].w)] !== ref_mem[accesses[i].w]) begin
        error($sformatf(
              "scratchpad offset %h is %h, expected %h",
              accesses[i].w * 4,
              phys[map_index(
                  accesses[i].w
              )],
              ref_mem[accesses[i].w]
              ));
        phys[map_index(accesses[i].w)] = ref_mem[accesses[i].w];
      end
    end

    // Bus errors
    expected_buserr.delete();
    foreach (sent_requests[i]) begin
      int index;
      index = int'(sent_requests[i].req[`TRI_REQ_INDEX_LSB+:`TRI_INDEX_W]);
      if (error_phys[index])
        expected_buserr.push_back(WINDOW_BASE + 32'(inverse_hint(index, words) * 4));
    end
    if (expected_buserr != buserr_seen)
      error($sformatf("%0d bus errors reported, expected %0d in request order",
                      buserr_seen.size(), expected_buserr.size()));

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

  // RUN SEVERAL INSTRUCTIONS BACK TO BACK
  // The reference applies the instructions one after the other. The unit gets them as fast as
  // it takes them, and the registers and scratchpad must end as the reference says.
  int multi_max_tags;

  always @(posedge clk) begin
    if (rst_n && multi_mode && inflight > multi_max_tags) multi_max_tags = inflight;
  end

  function automatic bit [NREGS-1:0] reads_of(instruction_t d);
    bit [NREGS-1:0] r;
    r = '0;
    for (int k = 0; k < NREGS; k++) begin
      if (d.store && in_footprint(d, k)) r[k] = 1'b1;
      if (d.form == F_INDEXED && k >= d.vs2 && k < d.vs2 + index_regs(d)) r[k] = 1'b1;
    end
    if (!d.vm) r[0] = 1'b1;
    return r;
  endfunction

  function automatic bit data_reg_of(instruction_t d, int r);
    int span;
    span = (d.form == F_WHOLE) ? d.whole_n : (d.form == F_MASK ? 1 : field_regs(d) * d.nf);
    return d.store && r >= d.vd && r < d.vd + span;
  endfunction

  function automatic bit [NREGS-1:0] writes_of(instruction_t d);
    bit [NREGS-1:0] w;
    int span;
    w = '0;
    if (d.store) return w;
    span = (d.form == F_WHOLE) ? d.whole_n : (d.form == F_MASK ? 1 : field_regs(d) * d.nf);
    for (int k = d.vd; k < d.vd + span && k < NREGS; k++) w[k] = 1'b1;
    return w;
  endfunction

  // The mask and index registers of an instruction, which it reads ahead of its store data
  function automatic bit [NREGS-1:0] selects_of(instruction_t d);
    bit [NREGS-1:0] r;
    r = '0;
    for (int k = 0; k < NREGS; k++)
    if (d.form == F_INDEXED && k >= d.vs2 && k < d.vs2 + index_regs(d)) r[k] = 1'b1;
    if (!d.vm) r[0] = 1'b1;
    return r;
  endfunction

  expected_check_t multi_expect[$];
  bit multi_stops[$];
  bit [31:0] multi_expect_rf[NREGS][4];
  int multi_touched[$];
  string multi_name;

  // Sequential reference of a list and the monitors for it. usable is 0 when an instruction
  // would fault or trim, unless allow_stop is set and it is the last one, whose elements ahead
  // of the fault are then applied (it must have no optional fields).
  task automatic multi_begin(instruction_t list[$], string name, bit allow_stop,
                             output bit usable);
    bit [31:0] start_rf[NREGS][4];
    bit [31:0] start_mem[int];

    usable = 1'b0;
    case_name = name;
    case_errors = 0;
    multi_name = name;
    for (int r = 0; r < NREGS; r++) start_rf[r] = rf[r];
    multi_expect.delete();
    multi_stops.delete();
    multi_touched.delete();

    // sequential reference
    foreach (list[i]) begin
      build_reference(list[i]);
      multi_expect.push_back(expected_check());
      multi_stops.push_back(expected_fault || expected_trim);
      if ((expected_fault || expected_trim) &&
          (!allow_stop || i != list.size() - 1 || mandatory != accesses.size())) begin
        for (int r = 0; r < NREGS; r++) rf[r] = start_rf[r];
        foreach (start_mem[w]) ref_mem[w] = start_mem[w];
        return;
      end
      foreach (accesses[a]) begin
        int w;
        w = accesses[a].w;
        if (!start_mem.exists(w)) start_mem[w] = ref_mem[w];
        multi_touched.push_back(w);
        if (list[i].store) begin
          for (int b = 0; b < 4; b++)
          if (accesses[a].be[b]) ref_mem[w][8*b+:8] = accesses[a].data[8*b+:8];
        end else begin
          for (int b = 0; b < accesses[a].nbytes; b++)
          rf[accesses[a].data_reg][(accesses[a].data_byte+b)/4]
              [8*((accesses[a].data_byte+b)%4)+:8] =
              ref_mem[w][8*((accesses[a].addr%4)+b)+:8];
        end
      end
    end
    for (int r = 0; r < NREGS; r++) begin
      multi_expect_rf[r] = rf[r];
      rf[r] = start_rf[r];
    end
    usable = 1'b1;
    if (verbose) $display("[%0t] %s: %0d instructions", $time, name, list.size());

    // monitors
    reset_monitors();
    multi_list = list;
    multi_reads.delete();
    multi_writes.delete();
    multi_selects.delete();
    multi_rd_last.delete();
    multi_wr_last.delete();
    multi_data_read.delete();
    foreach (list[i]) begin
      multi_reads.push_back(reads_of(list[i]));
      multi_writes.push_back(writes_of(list[i]));
      multi_selects.push_back(selects_of(list[i]));
      multi_rd_last.push_back('0);
      multi_wr_last.push_back('0);
      multi_data_read.push_back(1'b0);
    end
    multi_accepted = 0;
    multi_done = 0;
    multi_unchecked = -1;
    multi_last_writer = -1;
    multi_max_flight = 0;
    multi_max_tags = 0;
    slot_base = starts_total;
    multi_mode = 1'b1;
  endtask

  // Present instruction i of the list from the next falling edge on which the unit has room,
  // and return before the rising edge that takes it. As the core does, nothing is presented
  // behind an unchecked instruction until its check report. An access that stops is never
  // handed over as checked. ready is decoded from a register, so the unit takes an
  // instruction presented while ready is high at a falling edge.
  task automatic multi_hand_over(int i);
    instruction_t d;
    int waited;
    d = multi_list[i];
    @(negedge clk);
    waited = 0;
    while ((multi_unchecked >= checks_seen.size() || !s_req_ready) && waited < INSTR_TIMEOUT) begin
      s_req_valid = 1'b0;
      s_req_instr = random_word();
      s_req_checked = chance(50);
      @(negedge clk);
      waited++;
    end
    if (waited >= INSTR_TIMEOUT && multi_unchecked >= checks_seen.size())
      error($sformatf("no check report of instruction %0d, so %0d is never handed over",
                      multi_unchecked, i));
    else if (waited >= INSTR_TIMEOUT)
      error($sformatf("no room for instruction %0d", i));
    offered = d;
    s_req_valid = 1'b1;
    s_req_instr = encode(d);
    s_req_rs1 = d.rs1;
    s_req_rs2 = d.rs2;
    s_req_vtype = vtype_of(d);
    s_req_vl = 8'(d.vl);
    s_req_vstart = 8'(d.vstart);
    s_req_checked = d.form != F_INDEXED && d.form != F_FOF && !multi_stops[i] &&
        (checked_mode == 2 || (checked_mode == 1 && chance(50)));
    if (!s_req_checked) multi_unchecked = i;
  endtask

  task automatic multi_idle_inputs();
    @(negedge clk);
    s_req_valid = 1'b0;
    s_req_instr = random_word();
    s_req_checked = chance(50);
  endtask

  // Wait for every done and compare the reports, registers and scratchpad with the reference
  task automatic multi_finish(int want_flight, int want_tags);
    int waited;
    int count;
    count = multi_list.size();
    waited = 0;
    while (multi_done < count && waited < INSTR_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= INSTR_TIMEOUT)
      error($sformatf("%0d of %0d instructions done", multi_done, count));
    repeat (drain_cycles) @(negedge clk);
    multi_mode = 1'b0;

    if (done_count != count || done_valid_count != count)
      error($sformatf("%0d and %0d done reports for %0d instructions", done_count,
                      done_valid_count, count));
    if (checks_seen.size() != count)
      error($sformatf("%0d check reports for %0d instructions", checks_seen.size(), count));
    for (int i = 0; i < count; i++) compare_check(i, multi_expect[i]);
    if (check_after_done.size() != 0)
      error($sformatf("check report of instruction %0d after its done", check_after_done[0]));
    if (range_count != count)
      error($sformatf("%0d range reports for %0d instructions", range_count, count));
    for (int i = 0; i < count; i++) compare_range(i, multi_list[i]);
    compare_report_cycles();
    if (range_after_done.size() != 0)
      error($sformatf("range of instruction %0d after its done", range_after_done[0]));
    if (inflight_at_done.size() == count && inflight_at_done[count-1] != 0)
      error($sformatf("last done with %0d requests unanswered", inflight_at_done[count-1]));
    if (inflight != 0) error($sformatf("%0d requests unanswered", inflight));
    if (want_flight != 0 && multi_max_flight != want_flight)
      error($sformatf("%0d instructions in flight at most, expected %0d", multi_max_flight,
                      want_flight));
    if (want_rate && sent_requests.size() > 1 &&
        sent_requests[$].cycle - sent_requests[0].cycle != sent_requests.size() - 1 +
        (multi_list[0].store ? count - 1 : 0))
      error($sformatf("%0d requests took %0d cycles from the first to the last",
                      sent_requests.size(), sent_requests[$].cycle - sent_requests[0].cycle + 1));
    if (want_tags != 0 && multi_max_tags != want_tags)
      error($sformatf("%0d requests in flight at most, expected %0d", multi_max_tags, want_tags));
    for (int r = 0; r < NREGS; r++) begin
      for (int j = 0; j < 4; j++) begin
        if (rf[r][j] !== multi_expect_rf[r][j]) begin
          error($sformatf("v%0d word %0d is %h, expected %h", r, j, rf[r][j],
                          multi_expect_rf[r][j]));
          rf[r][j] = multi_expect_rf[r][j];
        end
      end
    end
    foreach (multi_touched[i]) begin
      if (phys[map_index(multi_touched[i])] !== ref_mem[multi_touched[i]]) begin
        error($sformatf("scratchpad offset %h is %h, expected %h", multi_touched[i] * 4,
                        phys[map_index(multi_touched[i])], ref_mem[multi_touched[i]]));
        phys[map_index(multi_touched[i])] = ref_mem[multi_touched[i]];
      end
    end
    $display("%s: %0d instructions, at most %0d in flight and %0d requests", multi_name, count,
             multi_max_flight, multi_max_tags);
    if (case_errors == 0) passed++;
    else begin
      failed++;
      foreach (multi_list[i]) $display("  %0d: %s", i, form_name(multi_list[i]));
    end
  endtask

  // Returns 0 when an instruction of the list would fault, so the caller picks another list
  task automatic run_multi(instruction_t list[$], string name, int want_flight, int want_tags,
                           output bit usable);
    multi_begin(list, name, 1'b0, usable);
    if (!usable) return;
    foreach (list[i]) multi_hand_over(i);
    multi_idle_inputs();
    multi_finish(want_flight, want_tags);
  endtask

  `include "vlsu_cases.svh"


  // WATCHDOG
  initial begin
    #(10 * WATCHDOG_CYCLES);
    $display("CASE watchdog: FAIL the run passed %0d cycles", WATCHDOG_CYCLES);
    $display("vlsu: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

endmodule
