// Crossbar and network testbench: four tile crossbars, the network and 32 banks.
`include "tri_defs.vh"

module tb_xbar;

  // SIZES
  localparam int Tiles = 4;
  localparam int Harts = 16;
  localparam int Banks = 32;
  localparam int ReqW = `TRI_REQ_W;
  localparam int RspW = `TRI_RSP_W;
  localparam int AgeLimit = 40;
  localparam int Bound = 40;
  localparam logic [31:0] WindowBase = 32'h1000_0000;
  localparam int PoolWords = 8192;
  localparam int OwnerVector = 16;
  localparam int OwnerSys = 32;
  localparam int OwnerCounter = 33;
  localparam int Owners = 34;
  localparam int RegWords = 16384;
  localparam int RegErrIndex = 'h3000 / 4;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;
  int   reset_hold = 5;  // cycles of reset still to drive

  initial forever #5 clk = ~clk;

  always @(posedge clk) cyc <= cyc + 1;

  // 2D REGIONS
  // Region 0 pitch 64 B over offsets 8 to 16 KiB, region 1 pitch 512 B from
  // 12 KiB overlapping it, region 3 has an illegal pitch and never matches.
  logic [`TRI_NUM_REGIONS*`TRI_REGION_W-1:0] region_cfg;

  function automatic logic [`TRI_REGION_W-1:0] region(bit en, int k, int base, int limit);
    logic [`TRI_REGION_W-1:0] r;
    r = '0;
    r[`TRI_REGION_EN_LSB] = en;
    r[`TRI_REGION_K_LSB+:4] = k[3:0];
    r[`TRI_REGION_BASE_LSB+:12] = base[11:0];
    r[`TRI_REGION_LIMIT_LSB+:12] = limit[11:0];
    return r;
  endfunction

  initial begin
    region_cfg = {
      region(1, 3, 0, 255), region(0, 8, 0, 255), region(1, 9, 96, 200), region(1, 6, 64, 128)
    };
  end

  // reference mapping, written from the address map rules
  function automatic int ref_bank(int word);
    int block;
    int bank;
    block = word >> 5;
    bank  = word & 31;
    for (int r = 0; r < 4; r++) begin
      logic [`TRI_REGION_W-1:0] c;
      int k;
      c = region_cfg[r*`TRI_REGION_W+:`TRI_REGION_W];
      k = c[`TRI_REGION_K_LSB+:4];
      if (c[`TRI_REGION_EN_LSB] && k >= 4 && k <= 14 && block >= c[`TRI_REGION_BASE_LSB+:12] &&
          block < c[`TRI_REGION_LIMIT_LSB+:12]) begin
        return (word & 31) ^ ((word >> (k - 2)) & 31);
      end
    end
    return bank;
  endfunction

  function automatic int ref_row(int word);
    return (word >> 5) & 4095;
  endfunction

  // DUT WIRING
  logic [Harts-1:0] core_req_valid;
  logic [Harts-1:0] core_req_ready;
  logic [Harts*32-1:0] core_req_addr;
  logic [Harts*4-1:0] core_req_op;
  logic [Harts*4-1:0] core_req_be;
  logic [Harts*32-1:0] core_req_wdata;
  logic [Harts-1:0] core_req_tag;
  logic [Harts*2-1:0] core_rsp_valid;
  logic [Harts*64-1:0] core_rsp_data;
  logic [Harts*2-1:0] core_rsp_err;

  logic [Banks-1:0] bank_req_valid;
  logic [Banks-1:0] bank_req_ready;
  logic [Banks*ReqW-1:0] bank_req;
  logic [Banks-1:0] bank_rsp_valid;
  logic [Banks*RspW-1:0] bank_rsp;

  logic [Tiles*8-1:0] tile_net_req_valid;
  logic [Tiles*8-1:0] tile_net_req_ready;
  logic [Tiles*16-1:0] tile_net_req_dst;
  logic [Tiles*8*ReqW-1:0] tile_net_req;
  logic [Tiles*8-1:0] net_s_req_valid;
  logic [Tiles*16-1:0] net_s_req_dst;
  logic [Tiles*8*ReqW-1:0] net_s_req;
  logic [Tiles*16-1:0] net_req_valid;
  logic [Tiles*16*ReqW-1:0] net_req;
  logic [Tiles*4-1:0] net_credit;
  logic [Banks-1:0] tile_rsp_valid;
  logic [Banks*RspW-1:0] tile_rsp;
  logic [Tiles*16-1:0] net_rsp_valid;
  logic [Tiles*16*RspW-1:0] net_rsp;
  logic [Tiles-1:0] reg_req_valid;
  logic [Tiles-1:0] reg_req_ready;
  logic [Tiles*ReqW-1:0] reg_req;
  logic [Tiles-1:0] reg_rsp_valid;
  logic [Tiles*RspW-1:0] reg_rsp;
  logic [Tiles*4-1:0] quad_req_valid;
  logic [Tiles*4*ReqW-1:0] quad_req;
  logic [Banks-1:0] quad_credit;

  logic [15:0] sys_req_valid;
  logic [16*ReqW-1:0] sys_req;
  logic [Banks-1:0] sys_credit;
  logic [Banks-1:0] sys_credit_q;  // the system node's counter takes a credit one cycle late

  always @(posedge clk) sys_credit_q <= rst_n ? sys_credit : '0;
  logic [Banks-1:0] sys_rsp_valid;
  logic [Banks*RspW-1:0] sys_rsp;
  logic [Tiles-1:0] sysreg_req_valid;
  logic [Tiles-1:0] sysreg_req_ready;
  logic [Tiles*ReqW-1:0] sysreg_req;
  logic [Tiles-1:0] sysreg_rsp_valid;
  logic [Tiles*RspW-1:0] sysreg_rsp;

  // local vector load-store port of tile 0, driven by a directed case
  logic [3:0] lv_valid = 4'b0000;
  logic [7:0] lv_dest = 8'd0;
  logic [4*ReqW-1:0] lv_req = '0;
  logic [Tiles*4-1:0] lv_ready;
  logic [Tiles*4*`TRI_VLSU_RSP_LANES-1:0] lv_rsp_valid;

  // vector unit stand-ins, driven straight into the network
  logic [Harts-1:0] vec_valid;
  logic [Harts*2-1:0] vec_dst;
  logic [Harts*ReqW-1:0] vec_req;
  logic [Harts-1:0] vec_ready;

  genvar gt, gb, gc;
  generate
    for (gt = 0; gt < Tiles; gt++) begin : g_tile
      // decode-stage mappers; the testbench presents the address from a register
      logic [7:0] core_dest;
      logic [4*`TRI_INDEX_W-1:0] core_index;

      for (gc = 0; gc < 4; gc++) begin : g_map
        tri_xbar_core_map #(
            .WINDOW_BASE(WindowBase)
        ) u_map (
            .tile_id   (2'(gt)),
            .addr      (core_req_addr[(gt*4+gc)*32+:32]),
            .region_cfg(region_cfg),
            .dest      (core_dest[gc*2+:2]),
            .index     (core_index[gc*`TRI_INDEX_W+:`TRI_INDEX_W])
        );
      end

      tri_tilexbar #(
          .TILE_ID  (gt),
          .AGE_LIMIT(AgeLimit)
      ) u_xbar (
          .clk             (clk),
          .rst_n           (rst_n),
          .s_core_req_valid(core_req_valid[gt*4+:4]),
          .s_core_req_ready(core_req_ready[gt*4+:4]),
          .s_core_req_op   (core_req_op[gt*16+:16]),
          .s_core_req_be   (core_req_be[gt*16+:16]),
          .s_core_req_wdata(core_req_wdata[gt*128+:128]),
          .s_core_req_tag  (core_req_tag[gt*4+:4]),
          .s_core_req_debug(4'b0000),
          .s_core_req_dest (core_dest),
          .s_core_req_index(core_index),
          .s_core_rsp_valid(core_rsp_valid[gt*8+:8]),
          .s_core_rsp_data (core_rsp_data[gt*256+:256]),
          .s_core_rsp_err  (core_rsp_err[gt*8+:8]),
          .m_bank_req_valid(bank_req_valid[gt*8+:8]),
          .m_bank_req_ready(bank_req_ready[gt*8+:8]),
          .m_bank_req      (bank_req[gt*8*ReqW+:8*ReqW]),
          .m_bank_rsp_valid(bank_rsp_valid[gt*8+:8]),
          .m_bank_rsp      (bank_rsp[gt*8*RspW+:8*RspW]),
          .s_vlsu_req_valid(gt == 0 ? lv_valid : 4'b0000),
          .s_vlsu_req_ready(lv_ready[gt*4+:4]),
          .s_vlsu_req_dest (gt == 0 ? lv_dest : 8'd0),
          .s_vlsu_req      (gt == 0 ? lv_req : {4 * ReqW{1'b0}}),
          .s_vlsu_rsp_valid(lv_rsp_valid[gt*4*`TRI_VLSU_RSP_LANES+:4*`TRI_VLSU_RSP_LANES]),
          .s_vlsu_rsp      (),
          .m_net_req_valid (tile_net_req_valid[gt*8+:8]),
          .m_net_req_ready (tile_net_req_ready[gt*8+:8]),
          .m_net_req_dst   (tile_net_req_dst[gt*16+:16]),
          .m_net_req       (tile_net_req[gt*8*ReqW+:8*ReqW]),
          .s_net_req_valid (net_req_valid[gt*16+:16]),
          .s_net_req       (net_req[gt*16*ReqW+:16*ReqW]),
          .m_net_credit    (net_credit[gt*4+:4]),
          .m_net_rsp_valid (tile_rsp_valid[gt*8+:8]),
          .m_net_rsp       (tile_rsp[gt*8*RspW+:8*RspW]),
          .s_net_rsp_valid (net_rsp_valid[gt*16+:16]),
          .s_net_rsp       (net_rsp[gt*16*RspW+:16*RspW]),
          .m_reg_req_valid (reg_req_valid[gt]),
          .m_reg_req_ready (reg_req_ready[gt]),
          .m_reg_req       (reg_req[gt*ReqW+:ReqW]),
          .s_reg_rsp_valid (reg_rsp_valid[gt]),
          .s_reg_rsp       (reg_rsp[gt*RspW+:RspW]),
          .s_quad_req_valid(quad_req_valid[gt*4+:4]),
          .s_quad_req      (quad_req[gt*4*ReqW+:4*ReqW]),
          .m_quad_credit   (quad_credit[gt*8+:8])
      );

      // core ports from the crossbar, vector ports from the testbench
      assign net_s_req_valid[gt*8+:8] = {vec_valid[gt*4+:4], tile_net_req_valid[gt*8+:4]};
      assign net_s_req_dst[gt*16+:16] = {vec_dst[gt*8+:8], tile_net_req_dst[gt*16+:8]};
      assign net_s_req[gt*8*ReqW+:8*ReqW] = {
        vec_req[gt*4*ReqW+:4*ReqW], tile_net_req[gt*8*ReqW+:4*ReqW]
      };
      for (gc = 0; gc < 4; gc++) begin : g_vec_ready
        assign vec_ready[gt*4+gc] = tile_net_req_ready[gt*8+4+gc];
      end
    end
  endgenerate

  tri_net #(
      .AGE_LIMIT(AgeLimit)
  ) u_net (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_net_req_valid   (net_s_req_valid),
      .s_net_req_ready   (tile_net_req_ready),
      .s_net_req_dst     (net_s_req_dst),
      .s_net_req         (net_s_req),
      .m_net_req_valid   (net_req_valid),
      .m_net_req         (net_req),
      .s_net_credit      (net_credit),
      .s_net_rsp_valid   (tile_rsp_valid),
      .s_net_rsp         (tile_rsp),
      .m_net_rsp_valid   (net_rsp_valid),
      .m_net_rsp         (net_rsp),
      .s_reg_req_valid   (reg_req_valid),
      .s_reg_req_ready   (reg_req_ready),
      .s_reg_req         (reg_req),
      .m_reg_rsp_valid   (reg_rsp_valid),
      .m_reg_rsp         (reg_rsp),
      .m_quad_req_valid  (quad_req_valid),
      .m_quad_req        (quad_req),
      .s_quad_credit     (quad_credit),
      .s_sys_req_valid   (sys_req_valid),
      .s_sys_req         (sys_req),
      .m_sys_credit      (sys_credit),
      .m_sys_rsp_valid   (sys_rsp_valid),
      .m_sys_rsp         (sys_rsp),
      .m_sysreg_req_valid(sysreg_req_valid),
      .m_sysreg_req_ready(sysreg_req_ready),
      .m_sysreg_req      (sysreg_req),
      .s_sysreg_rsp_valid(sysreg_rsp_valid),
      .s_sysreg_rsp      (sysreg_rsp)
  );

  generate
    for (gb = 0; gb < Banks; gb++) begin : g_bank
      logic inject_done;
      logic corrected;
      logic uncorrectable;
      logic [`TRI_ROW_W-1:0] error_row;
`ifdef TB_REAL_BANK
      tri_bank #(
          .ENABLE_SECDED(1)
      ) u_bank (
          .clk              (clk),
          .rst_n            (rst_n),
          .s_req_valid      (bank_req_valid[gb]),
          .s_req_ready      (bank_req_ready[gb]),
          .s_req            (bank_req[gb*ReqW+:ReqW]),
          .m_rsp_valid      (bank_rsp_valid[gb]),
          .m_rsp            (bank_rsp[gb*RspW+:RspW]),
          .ecc_inject_arm   (1'b0),
          .ecc_inject_mask  ('0),
          .ecc_inject_done  (inject_done),
          .ecc_corrected    (corrected),
          .ecc_uncorrectable(uncorrectable),
          .ecc_row          (error_row)
      );
`else
      tb_bank_model #(
          .BANK_ID(gb),
          .ENABLE_SECDED(1)
      ) u_bank (
          .clk              (clk),
          .rst_n            (rst_n),
          .s_req_valid      (bank_req_valid[gb]),
          .s_req_ready      (bank_req_ready[gb]),
          .s_req            (bank_req[gb*ReqW+:ReqW]),
          .m_rsp_valid      (bank_rsp_valid[gb]),
          .m_rsp            (bank_rsp[gb*RspW+:RspW]),
          .ecc_inject_arm   (1'b0),
          .ecc_inject_mask  ('0),
          .ecc_inject_done  (inject_done),
          .ecc_corrected    (corrected),
          .ecc_uncorrectable(uncorrectable),
          .ecc_row          (error_row)
      );
`endif
`ifdef TB_REAL_BANK
      // A write still in the write FIFO when reset is asserted, or a read-modify-write
      // result not yet written, may be lost, so those rows are read in every reset cycle.
      // The first one sees them before the reset clears them.
      always @(posedge clk) begin
        if (!rst_n) begin
          for (int i = 0; i < `TRI_WFIFO_DEPTH; i++)
            if (u_bank.u_wfifo.valid_reg[i])
              forget_row(gb, int'(u_bank.u_wfifo.row_reg[i*`TRI_ROW_W+:`TRI_ROW_W]));
          if (u_bank.wb_active_reg) forget_row(gb, int'(u_bank.p2_row_reg));
          if (u_bank.p1_valid_reg && u_bank.p1_rmw_reg) forget_row(gb, int'(u_bank.p1_row_reg));
        end
      end
`endif
    end
  endgenerate

  // CREDIT COUNTERS INSIDE THE NETWORK
  logic [3:0] link_ingress_credit[Tiles*Tiles];
  logic [3:0] link_egress_credit [Tiles*Tiles];

  generate
    for (gt = 0; gt < Tiles; gt++) begin : g_credit_src
      for (gc = 0; gc < Tiles; gc++) begin : g_credit_dst
        if (gt == gc) begin : g_self
          assign link_ingress_credit[gt*Tiles+gc] = 4'd8;
          assign link_egress_credit[gt*Tiles+gc]  = 4'd8;
        end else begin : g_link
          assign link_ingress_credit[gt*Tiles+gc] =
              u_net.g_src[gt].g_dst[gc].g_link.ingress_credit_count;
          assign link_egress_credit[gt*Tiles+gc] =
              u_net.g_src[gt].g_dst[gc].g_link.egress_credit_count;
        end
      end
    end
  endgenerate

  // Loop bounds are variables so that Verilator keeps the testbench loops
  // rolled; unrolled, they dominate the build time.
  int n_harts = Harts;
  int n_slots = 2;
  int n_banks = Banks;
  int n_tiles = Tiles;
  int n_tags = 32;
  int n_vtags = 16;
  int n_lanes = 16;
  int n_rsp_lanes = Tiles * 16;
  int n_links = Tiles * Tiles;
  int n_reg_words = RegWords;

  // SCOREBOARD
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 30) $display("FAIL @%0d: %s", cyc, what);
    end
  endfunction

  // WORD POOL
  int owner[PoolWords];
  logic [31:0] shadow[PoolWords];
  bit known[PoolWords];
  int lost_writes = 0;  // known words whose write was still pending in a bank at reset
  int pool_bank[PoolWords];
  int owned[Owners][Banks][$];
  logic [31:0] reg_shadow[RegWords];
  logic [31:0] reg_shadow_hw[RegWords];  // register contents as the responder holds them
  bit trace = 0;

  function automatic int owner_of(int w);
    int x;
    x = (w * 32'h9e37_79b1) >>> 7;
    return (x & 32'h7fff_ffff) % Owners;
  endfunction

  function automatic logic [31:0] fresh_value(int w);
    return {w[15:0], 16'($urandom)};
  endfunction

  // counters hammered with AMO adds, one per bank where the pool allows
  int counter_word[Banks];
  longint counter_adds[Banks];
  bit counter_seen[Banks][int];

  // CORE AGENTS
  typedef enum int {
    ModeIdle,
    ModeRandom,
    ModeHammer
  } mode_e;

  typedef enum int {
    CheckNone,
    CheckExact,
    CheckFormat,
    CheckCounter,
    CheckZero,
    CheckError
  } check_e;

  typedef struct {
    bit          busy;
    bit          both;
    bit          accepted;
    int          word;
    int          bank;         // -1 for register and error requests
    check_e      check;
    logic [31:0] expect_data;
    int          issue;
    longint      seq;
    bit          spm;
  } slot_t;

  slot_t slot[Harts][2];
  longint core_seq[Harts];
  mode_e mode = ModeIdle;
  int hammer_bank = 13;
  int hammer_mix = 0;
  int issue_percent = 40;
  int lrsc_word[Harts];
  int max_latency = 0;
  int max_latency_hart = 0;
  int hammer_max = 0;
  int lat_local_min = 1000, lat_local_max = 0, lat_remote_min = 1000, lat_remote_max = 0;
  int measure_uncontended = 0;
  int responses = 0;

  // cycles since issue of each busy slot, for the bound assertion
  int slot_age[Harts][2];
  bit slot_timed[Harts][2];

  function automatic logic [31:0] spm_addr(int w);
    return WindowBase + 32'(w * 4);
  endfunction

  task automatic present(int h, int tag, logic [31:0] addr, logic [3:0] op, logic [3:0] be,
                         logic [31:0] wdata);
    core_req_valid[h] <= 1'b1;
    core_req_addr[h*32+:32] <= addr;
    core_req_op[h*4+:4] <= op;
    core_req_be[h*4+:4] <= be;
    core_req_wdata[h*32+:32] <= wdata;
    core_req_tag[h] <= tag[0];
  endtask

  task automatic open_slot(int h, int tag, bit both, int w, int bank, check_e chk, logic [31:0] exp,
                           bit spm);
    slot[h][tag].busy = 1'b1;
    slot[h][tag].both = both;
    slot[h][tag].accepted = 1'b0;
    slot[h][tag].word = w;
    slot[h][tag].bank = bank;
    slot[h][tag].check = chk;
    slot[h][tag].expect_data = exp;
    slot[h][tag].issue = cyc + 1;
    slot[h][tag].seq = core_seq[h]++;
    slot[h][tag].spm = spm;
    if (both) begin
      slot[h][1-tag].busy = 1'b1;
      slot[h][1-tag].both = 1'b1;
      slot[h][1-tag].spm  = 1'b0;
    end
  endtask

  function automatic int pick_owned(int o, int bank);
    if (owned[o][bank].size() == 0) return -1;
    return owned[o][bank][$urandom_range(owned[o][bank].size()-1)];
  endfunction

  // Requests queued by the sequence, issued by the main loop so that every
  // input of the design has one driver.
  typedef struct {
    int tag;
    bit both;
    int word;
    int bank;
    check_e check;
    logic [31:0] expect_data;
    bit spm;
    logic [31:0] addr;
    logic [3:0] op;
    logic [3:0] be;
    logic [31:0] wdata;
  } script_t;

  script_t script_q[Harts][$];

  function automatic script_t item(int tag, bit both, int w, int bank, check_e chk,
                                   logic [31:0] exp, bit spm, logic [31:0] addr, logic [3:0] op,
                                   logic [3:0] be, logic [31:0] wdata);
    script_t x;
    x.tag = tag;
    x.both = both;
    x.word = w;
    x.bank = bank;
    x.check = chk;
    x.expect_data = exp;
    x.spm = spm;
    x.addr = addr;
    x.op = op;
    x.be = be;
    x.wdata = wdata;
    return x;
  endfunction

  task automatic script_issue(int h);
    script_t x;
    x = script_q[h][0];
    if (slot[h][x.tag].busy || (x.both && slot[h][1-x.tag].busy)) return;
    void'(script_q[h].pop_front());
    open_slot(h, x.tag, x.both, x.word, x.bank, x.check, x.expect_data, x.spm);
    present(h, x.tag, x.addr, x.op, x.be, x.wdata);
  endtask

  // one new request from hart h, or none
  task automatic core_issue(int h);
    int free_tag;
    int bank;
    int w;
    int kind;
    logic [31:0] v;
    if (script_q[h].size() != 0) begin
      script_issue(h);
      return;
    end
    free_tag = !slot[h][0].busy ? 0 : (!slot[h][1].busy ? 1 : -1);
    if (free_tag < 0) return;
    if (mode == ModeIdle) return;
    if ($urandom_range(99) >= issue_percent) return;

    // pending LR is followed by its SC
    if (lrsc_word[h] >= 0) begin
      if (slot[h][0].busy || slot[h][1].busy) return;
      w = lrsc_word[h];
      lrsc_word[h] = -1;
      v = fresh_value(w);
      open_slot(h, 0, 1, w, pool_bank[w], CheckZero, 32'd0, 1);
      if (known[w]) shadow[w] = v;
      present(h, 0, spm_addr(w), `TRI_OP_SC, 4'hf, v);
      return;
    end

    if (mode == ModeHammer) bank = hammer_bank;
    else bank = $urandom_range(Banks - 1);

    kind = $urandom_range(99);
    if (mode == ModeHammer) begin
      case (hammer_mix)
        0: kind = 0;  // loads only
        1: kind = (kind < 50) ? 0 : 60;  // loads and AMO adds
        2: kind = (kind < 40) ? 20 : (kind < 70 ? 40 : 60);  // stores, sub-word stores, AMOs
        default: ;
      endcase
    end

    if (kind < 15) begin
      // load of an owned word
      w = pick_owned(h, bank);
      if (w < 0) return;
      open_slot(h, free_tag, 0, w, bank, known[w] ? CheckExact : CheckFormat, shadow[w], 1);
      present(h, free_tag, spm_addr(w), `TRI_OP_READ, 4'hf, 32'd0);
    end else if (kind < 25 && mode != ModeHammer) begin
      // load of any word that keeps the value format
      int o;
      o = $urandom_range(OwnerSys);
      w = pick_owned(o, bank);
      if (w < 0) return;
      open_slot(h, free_tag, 0, w, bank, (o == h && known[w]) ? CheckExact : CheckFormat, shadow[w],
                1);
      present(h, free_tag, spm_addr(w), `TRI_OP_READ, 4'hf, 32'd0);
    end else if (kind < 40) begin
      // full-word store
      w = pick_owned(h, bank);
      if (w < 0) return;
      v = fresh_value(w);
      shadow[w] = v;
      known[w] = 1'b1;
      open_slot(h, free_tag, 0, w, bank, CheckZero, 32'd0, 1);
      present(h, free_tag, spm_addr(w), `TRI_OP_WRITE, 4'hf, v);
    end else if (kind < 50) begin
      // sub-word store on the low half, issued alone
      logic [3:0] be;
      if (slot[h][0].busy || slot[h][1].busy) return;
      w = pick_owned(h, bank);
      if (w < 0) return;
      v  = fresh_value(w);
      be = ($urandom_range(2) == 0) ? 4'b0001 : ($urandom_range(1) ? 4'b0010 : 4'b0011);
      for (int i = 0; i < 2; i++) if (be[i]) shadow[w][i*8+:8] = v[i*8+:8];
      open_slot(h, 0, 1, w, bank, CheckZero, 32'd0, 1);
      present(h, 0, spm_addr(w), `TRI_OP_WRITE, be, v);
    end else if (kind < 70) begin
      // AMO add on the bank's counter
      if (slot[h][0].busy || slot[h][1].busy) return;
      w = counter_word[bank];
      if (w < 0) return;
      counter_adds[bank]++;
      open_slot(h, 0, 1, w, bank, CheckCounter, 32'd0, 1);
      present(h, 0, spm_addr(w), `TRI_OP_AMOADD, 4'hf, 32'd1);
    end else if (kind < 78) begin
      // AMO swap on an owned word
      if (slot[h][0].busy || slot[h][1].busy) return;
      w = pick_owned(h, bank);
      if (w < 0) return;
      v = fresh_value(w);
      open_slot(h, 0, 1, w, bank, known[w] ? CheckExact : CheckFormat, shadow[w], 1);
      shadow[w] = v;
      present(h, 0, spm_addr(w), `TRI_OP_AMOSWAP, 4'hf, v);
    end else if (kind < 84) begin
      // LR now, SC as the next request
      if (slot[h][0].busy || slot[h][1].busy) return;
      w = pick_owned(h, bank);
      if (w < 0 || !known[w]) return;
      open_slot(h, 0, 1, w, bank, CheckExact, shadow[w], 1);
      lrsc_word[h] = w;
      present(h, 0, spm_addr(w), `TRI_OP_LR, 4'hf, 32'd0);
    end else if (kind < 97) begin
      // register word of this hart
      int idx;
      idx = h * 4 + $urandom_range(3);
      if ($urandom_range(1)) begin
        v = $urandom;
        reg_shadow[idx] = v;
        open_slot(h, free_tag, 0, -1, -1, CheckZero, 32'd0, 0);
        present(h, free_tag, WindowBase + 32'h8_0000 + 32'(idx * 4), `TRI_OP_WRITE, 4'hf, v);
      end else begin
        open_slot(h, free_tag, 0, -1, -1, CheckExact, reg_shadow[idx], 0);
        present(h, free_tag, WindowBase + 32'h8_0000 + 32'(idx * 4), `TRI_OP_READ, 4'hf, 0);
      end
    end else begin
      // offsets that must come back with an error
      logic [31:0] a;
      case ($urandom_range(
          2
      ))
        0: a = WindowBase + 32'h9_0000 + 32'($urandom_range(1000) * 4);
        1: a = WindowBase + 32'h8_3000 + 32'($urandom_range(1000) * 4);
        default: a = 32'h2000_0000 + 32'($urandom_range(1000) * 4);
      endcase
      open_slot(h, free_tag, 0, -1, -1, CheckError, 32'd0, 0);
      present(h, free_tag, a, `TRI_OP_READ, 4'hf, 0);
    end
  endtask

  // response on lane l of hart h
  task automatic core_response(int h, int l, logic [31:0] data, logic err);
    slot_t s;
    int lat;
    s = slot[h][l];
    responses++;
    if (!s.busy || !s.accepted) begin
      check(0, $sformatf("hart %0d lane %0d: response without a request", h, l));
      return;
    end
    lat = cyc - s.issue + 1;
    if (s.spm) begin
      int o;
      o = 1 - l;
      if (slot[h][o].busy && !s.both && slot[h][o].bank == s.bank && slot[h][o].seq < s.seq)
        check(0, $sformatf("hart %0d: response overtook an older request to bank %0d", h, s.bank));
      if (lat > max_latency) begin
        max_latency = lat;
        max_latency_hart = h;
      end
      if (mode == ModeHammer && lat > hammer_max) hammer_max = lat;
      if (measure_uncontended != 0) begin
        if (s.bank / 8 == h / 4) begin
          lat_local_min = (lat < lat_local_min) ? lat : lat_local_min;
          lat_local_max = (lat > lat_local_max) ? lat : lat_local_max;
        end else begin
          lat_remote_min = (lat < lat_remote_min) ? lat : lat_remote_min;
          lat_remote_max = (lat > lat_remote_max) ? lat : lat_remote_max;
        end
      end
    end
    case (s.check)
      CheckExact:
      check(!err && data == s.expect_data, $sformatf(
            "hart %0d word %0d: read %08x, expected %08x", h, s.word, data, s.expect_data));
      CheckFormat:
      check(!err && data[31:16] == s.word[15:0], $sformatf(
            "hart %0d word %0d: read %08x, not a value of this word", h, s.word, data));
      CheckZero:
      check(!err && data == 0, $sformatf("hart %0d: store or SC answered %08x err %0d", h, data, err
            ));
      CheckError: check(err, $sformatf("hart %0d: reserved access without error", h));
      CheckCounter: begin
        check(!err && !counter_seen[s.bank].exists(data), $sformatf(
              "hart %0d: counter of bank %0d returned %0d twice", h, s.bank, data));
        counter_seen[s.bank][data] = 1'b1;
      end
      default: ;
    endcase
    slot[h][l].busy = 1'b0;
    if (s.both) slot[h][1-l].busy = 1'b0;
  endtask

  // SYSTEM NODE AGENT
  typedef struct {
    bit busy;
    int word;
    int bank;
    check_e check;
    logic [31:0] expect_data;
    longint seq;
  } bulk_t;

  bulk_t sys_tag[32];
  longint sys_seq = 0;
  int sys_credit_count[Banks];
  bit sys_active = 1'b0;
  int sys_percent = 50;
  int sys_done = 0;
  int sys_lost = 0;
  int sys_only_bank = -1;  // host lanes issue to this bank only
  bit sys_subword_only = 1'b0;
  bit sys_reads_only = 1'b0;

  int fill_next = PoolWords;
  int host_first_word = -1;  // host write presented in the first cycle after reset

  // one host write of the word's shadow value, on its lane
  task automatic sys_fill_one(int w, int tag);
    int b;
    int lane;
    b = pool_bank[w];
    lane = (b / 8) * 4 + (b % 4);
    sys_credit_count[b]--;
    sys_tag[tag].busy = 1'b1;
    sys_tag[tag].word = w;
    sys_tag[tag].bank = b;
    sys_tag[tag].check = CheckZero;
    sys_tag[tag].expect_data = 32'd0;
    sys_tag[tag].seq = sys_seq;
    sys_seq++;
    sys_req_valid[lane] <= 1'b1;
    sys_req[lane*ReqW+:ReqW] <= {
      `TRI_OP_WRITE, 12'(ref_row(w)), 5'(b), 4'hf, shadow[w], `TRI_CLS_BULK, `TRI_SRC_HOST, 5'(tag)
    };
  endtask

  task automatic sys_fill();
    bit [15:0] used;
    used = '0;
    while (fill_next < PoolWords) begin
      int w;
      int b;
      int lane;
      int tag;
      w = fill_next;
      b = pool_bank[w];
      lane = (b / 8) * 4 + (b % 4);
      tag = -1;
      for (int i = 0; i < n_tags; i++) if (!sys_tag[i].busy && tag < 0) tag = i;
      if (tag < 0 || sys_credit_count[b] == 0 || used[lane]) break;
      used[lane] = 1'b1;
      sys_credit_count[b]--;
      sys_tag[tag].busy = 1'b1;
      sys_tag[tag].word = w;
      sys_tag[tag].bank = b;
      sys_tag[tag].check = CheckZero;
      sys_tag[tag].expect_data = 32'd0;
      sys_tag[tag].seq = sys_seq;
      sys_seq++;
      if (trace) $display("%0d sys fill word %0d bank %0d lane %0d tag %0d", cyc, w, b, lane, tag);
      sys_req_valid[lane] <= 1'b1;
      sys_req[lane*ReqW+:ReqW] <= {
        `TRI_OP_WRITE,
        12'(ref_row(w)),
        5'(b),
        4'hf,
        shadow[w],
        `TRI_CLS_BULK,
        `TRI_SRC_HOST,
        5'(tag)
      };
      fill_next++;
    end
  endtask

  task automatic sys_issue();
    sys_req_valid <= '0;
    if (fill_next < PoolWords) begin
      sys_fill();
      return;
    end
    for (int lane = 0; lane < n_lanes; lane++) begin
      int t;
      int bank;
      int w;
      int tag;
      int choice;
      logic [31:0] v;
      logic [3:0] op;
      logic [3:0] be;
      check_e chk;
      t = lane / 4;
      if (!sys_active || $urandom_range(99) >= sys_percent) continue;
      bank = t * 8 + (lane % 4) + ($urandom_range(1) ? 4 : 0);
      if (mode == ModeHammer && hammer_bank / 8 == t && hammer_bank % 4 == lane % 4)
        bank = hammer_bank;
      if (sys_only_bank >= 0) begin
        if (sys_only_bank / 8 != t || sys_only_bank % 4 != lane % 4) continue;
        bank = sys_only_bank;
      end
      if (sys_credit_count[bank] == 0) continue;
      tag = -1;
      for (int i = 0; i < n_tags; i++) if (!sys_tag[i].busy && tag < 0) tag = i;
      if (tag < 0) continue;
      choice = sys_subword_only ? 40 : (sys_reads_only ? 60 : $urandom_range(99));
      be = 4'hf;
      if (choice < 40) begin
        w = pick_owned(OwnerSys, bank);
        if (w < 0) continue;
        v = fresh_value(w);
        shadow[w] = v;
        known[w] = 1'b1;
        op = `TRI_OP_WRITE;
        chk = CheckZero;
      end else if (choice < 55) begin
        w = pick_owned(OwnerSys, bank);
        if (w < 0) continue;
        v = fresh_value(w);
        be = 4'b0011;
        shadow[w][15:0] = v[15:0];
        op = `TRI_OP_WRITE;
        chk = CheckZero;
      end else if (choice < 80) begin
        w = pick_owned(OwnerSys, bank);
        if (w < 0) continue;
        v   = 0;
        op  = `TRI_OP_READ;
        chk = known[w] ? CheckExact : CheckFormat;
      end else begin
        w = pick_owned($urandom_range(OwnerSys - 1), bank);
        if (w < 0) continue;
        v   = 0;
        op  = `TRI_OP_READ;
        chk = CheckFormat;
      end
      sys_credit_count[bank]--;
      sys_tag[tag].busy = 1'b1;
      sys_tag[tag].word = w;
      sys_tag[tag].bank = bank;
      sys_tag[tag].check = chk;
      sys_tag[tag].expect_data = shadow[w];
      sys_tag[tag].seq = sys_seq;
      sys_seq++;
      sys_req_valid[lane] <= 1'b1;
      sys_req[lane*ReqW+:ReqW] <= {
        op, 12'(ref_row(w)), 5'(bank), be, v, `TRI_CLS_BULK, `TRI_SRC_HOST, 5'(tag)
      };
    end
  endtask

  task automatic bulk_check(string who, bulk_t s, logic [31:0] data, logic err);
    case (s.check)
      CheckExact:
      check(!err && data == s.expect_data, $sformatf(
            "%s word %0d: read %08x, expected %08x", who, s.word, data, s.expect_data));
      CheckFormat:
      check(!err && data[31:16] == s.word[15:0], $sformatf(
            "%s word %0d: read %08x, not a value of this word", who, s.word, data));
      CheckZero: check(!err && data == 0, $sformatf("%s: write answered %08x", who, data));
      default: ;
    endcase
  endtask

  task automatic sys_response(int b, logic [RspW-1:0] r);
    int tag;
    tag = r[`TRI_RSP_TAG_LSB+:5];
    if (trace) $display("%0d sys rsp bank %0d tag %0d", cyc, b, tag);
    check(r[`TRI_RSP_SRC_LSB+:6] == `TRI_SRC_HOST, $sformatf(
          "bank %0d: host response with src %0d", b, r[`TRI_RSP_SRC_LSB+:6]));
    if (!sys_tag[tag].busy || sys_tag[tag].bank != b) begin
      check(0, $sformatf("bank %0d: host response for idle tag %0d", b, tag));
      return;
    end
    for (int i = 0; i < n_tags; i++)
      if (sys_tag[i].busy && sys_tag[i].bank == b && sys_tag[i].seq < sys_tag[tag].seq)
        check(0, $sformatf(
              "bank %0d: host response tag %0d seq %0d overtook tag %0d seq %0d",
              b,
              tag,
              sys_tag[tag].seq,
              i,
              sys_tag[i].seq
              ));
    bulk_check("host", sys_tag[tag], r[`TRI_RSP_DATA_LSB+:32], r[`TRI_RSP_ERR_LSB]);
    sys_tag[tag].busy = 1'b0;
    sys_done++;
  endtask

  // VECTOR STAND-INS
  bulk_t vec_tag[Harts][16];
  longint vec_seq[Harts];
  bit vec_active = 1'b0;
  int vec_percent = 30;
  int vec_only_bank = -1;  // remote vector units issue to this bank only
  int vec_done = 0;

  task automatic vec_issue(int h);
    int t;
    int bank;
    int w;
    int tag;
    logic [31:0] v;
    logic [3:0] op;
    check_e chk;
    t = h / 4;
    if (vec_valid[h] && !vec_ready[h]) return;  // held until the link takes it
    vec_valid[h] <= 1'b0;
    if (!vec_active || $urandom_range(99) >= vec_percent) return;
    if (vec_only_bank >= 0) begin
      if (vec_only_bank / 8 == t) return;
      bank = vec_only_bank;
    end else if (mode == ModeHammer && hammer_bank / 8 != t) bank = hammer_bank;
    else begin
      bank = $urandom_range(Banks - 1);
      if (bank / 8 == t) bank = (bank + 8) % Banks;
    end
    tag = -1;
    for (int i = 0; i < n_vtags; i++) if (!vec_tag[h][i].busy && tag < 0) tag = i;
    if (tag < 0) return;
    w = pick_owned(OwnerVector + h, bank);
    if (w < 0) return;
    if ($urandom_range(1)) begin
      v = fresh_value(w);
      shadow[w] = v;
      known[w] = 1'b1;
      op = `TRI_OP_WRITE;
      chk = CheckZero;
    end else begin
      v   = 0;
      op  = `TRI_OP_READ;
      chk = known[w] ? CheckExact : CheckFormat;
    end
    vec_tag[h][tag].busy = 1'b1;
    vec_tag[h][tag].word = w;
    vec_tag[h][tag].bank = bank;
    vec_tag[h][tag].check = chk;
    vec_tag[h][tag].expect_data = shadow[w];
    vec_tag[h][tag].seq = vec_seq[h];
    vec_seq[h]++;
    vec_valid[h] <= 1'b1;
    vec_dst[h*2+:2] <= 2'(bank / 8);
    vec_req[h*ReqW+:ReqW] <= {
      op, 12'(ref_row(w)), 5'(bank), 4'hf, v, `TRI_CLS_BULK, 6'(16 + h), 5'(tag)
    };
  endtask

  task automatic vec_response(logic [RspW-1:0] r);
    int h;
    int tag;
    h   = r[`TRI_RSP_SRC_LSB+:6] - 16;
    tag = r[`TRI_RSP_TAG_LSB+:4];
    if (!vec_tag[h][tag].busy) begin
      check(0, $sformatf("vector %0d: response for idle tag %0d", h, tag));
      return;
    end
    for (int i = 0; i < n_vtags; i++)
      if (vec_tag[h][i].busy && vec_tag[h][i].bank == vec_tag[h][tag].bank &&
          vec_tag[h][i].seq < vec_tag[h][tag].seq)
        check(0, $sformatf("vector %0d: response overtook an older request", h));
    bulk_check($sformatf("vector %0d", h), vec_tag[h][tag], r[`TRI_RSP_DATA_LSB+:32],
               r[`TRI_RSP_ERR_LSB]);
    vec_tag[h][tag].busy = 1'b0;
    vec_done++;
  endtask

  // REGISTER RESPONDER
  int reg_ready_percent = 70;
  int reg_done = 0;

  task automatic reg_serve(int t);
    sysreg_rsp_valid[t] <= 1'b0;
    if (sysreg_req_valid[t] && sysreg_req_ready[t]) begin
      logic [ReqW-1:0] q;
      int idx;
      logic [31:0] d;
      logic err;
      q   = sysreg_req[t*ReqW+:ReqW];
      idx = q[`TRI_REQ_INDEX_LSB+:14];
      err = (idx >= RegErrIndex);
      d   = 0;
      check(q[`TRI_REQ_SRC_LSB+:4] / 4 == t, $sformatf(
            "register request of hart %0d on link %0d", q[`TRI_REQ_SRC_LSB+:6], t));
      if (!err) begin
        if (q[`TRI_REQ_OP_LSB+:4] == `TRI_OP_WRITE) reg_shadow_hw[idx] = q[`TRI_REQ_DATA_LSB+:32];
        else d = reg_shadow_hw[idx];
      end
      sysreg_rsp_valid[t] <= 1'b1;
      sysreg_rsp[t*RspW+:RspW] <= {
        d, err, q[`TRI_REQ_CLS_LSB], q[`TRI_REQ_SRC_LSB+:6], q[`TRI_REQ_TAG_LSB+:5]
      };
      reg_done++;
    end
    sysreg_req_ready[t] <= ($urandom_range(99) < reg_ready_percent);
  endtask


  // MAIN LOOP
  bit release_now;

  always @(posedge clk) begin
    release_now = 1'b0;
    if (reset_hold > 0) begin
      rst_n <= 1'b0;
      reset_hold--;
      if (reset_hold == 0) begin
        rst_n <= 1'b1;
        release_now = 1'b1;
      end
    end
    if (!rst_n) begin
      reset_agents();
      sysreg_rsp_valid <= '0;
      sysreg_req_ready <= '0;
      // requests presented in the first cycle after reset
      if (release_now) begin
        for (int h = 0; h < n_harts; h++) if (script_q[h].size() != 0) script_issue(h);
        if (host_first_word >= 0) begin
          sys_fill_one(host_first_word, 0);
          host_first_word = -1;
        end
      end
    end else begin
      // responses of this cycle
      for (int h = 0; h < n_harts; h++)
      for (int l = 0; l < n_slots; l++)
      if (core_rsp_valid[h*2+l])
        core_response(h, l, core_rsp_data[(h*2+l)*32+:32], core_rsp_err[h*2+l]);
      for (int b = 0; b < n_banks; b++)
      if (sys_rsp_valid[b]) sys_response(b, sys_rsp[b*RspW+:RspW]);
      for (int k = 0; k < n_rsp_lanes; k++)
      if (net_rsp_valid[k] && net_rsp[k*RspW+`TRI_RSP_SRC_LSB+4+:2] == 2'b01)
        vec_response(net_rsp[k*RspW+:RspW]);
      for (int b = 0; b < n_banks; b++) if (sys_credit_q[b]) sys_credit_count[b]++;

      // requests for the next cycle
      for (int h = 0; h < n_harts; h++) begin
        if (core_req_valid[h] && core_req_ready[h]) begin
          int tag;
          tag = core_req_tag[h];
          slot[h][tag].accepted = 1'b1;
          core_req_valid[h] <= 1'b0;
          core_issue(h);
        end else if (!core_req_valid[h]) begin
          core_issue(h);
        end
      end
      sys_issue();
      for (int h = 0; h < n_harts; h++) vec_issue(h);
      for (int t = 0; t < n_tiles; t++) reg_serve(t);
    end
    for (int h = 0; h < n_harts; h++)
    for (int l = 0; l < n_slots; l++) begin
      slot_timed[h][l] <= rst_n && slot[h][l].busy && slot[h][l].spm;
      slot_age[h][l]   <= cyc + 1 - slot[h][l].issue;
    end
  end

  // LATENCY BOUND
  // Every scratchpad request of a hart is answered within the bound, counted
  // as the core does: from the cycle it is presented to the cycle after the
  // response lane is valid.
  generate
    for (gt = 0; gt < Harts; gt++) begin : g_bound
      for (gc = 0; gc < 2; gc++) begin : g_slot
        assert property (@(posedge clk) disable iff (!rst_n) slot_timed[gt][gc] |-> slot_age[gt][gc] < Bound)
        else begin
          failed++;
          if (failed < 30)
            $display(
                "FAIL @%0d: hart %0d slot %0d waits past the bound (bank %0d word %0d issued %0d)",
                cyc,
                gt,
                gc,
                slot[gt][gc].bank,
                slot[gt][gc].word,
                slot[gt][gc].issue
            );
        end
      end
    end
  endgenerate

  // BULK SUB-WORD MIX MONITOR
  // Watches the arbiter of bank 13 (tile 1, local bank 5) for two bulk
  // sub-word writes granted in consecutive cycles with no scalar request
  // pending and a scalar request pending in the next cycle, and for aged bulk
  // sub-word grants made while scalar requests wait.
  localparam int MixBank = 13;
  bit mix_watch = 1'b0;
  int mix_pairs = 0;
  int mix_aged = 0;
  bit mix_idle_grant_1 = 1'b0;  // idle bulk sub-word grant one cycle back
  bit mix_idle_grant_2 = 1'b0;  // and two cycles back

  wire mix_scalar_pending = |g_tile[1].u_xbar.g_bank[5].u_arb.scalar_valid;
  wire mix_bulk_granted = |g_tile[1].u_xbar.g_bank[5].u_arb.bulk_grant;
  wire mix_subword = bank_req[MixBank*ReqW+`TRI_REQ_BE_LSB+:4] != 4'hf &&
      bank_req[MixBank*ReqW+`TRI_REQ_OP_LSB+:4] == `TRI_OP_WRITE;

  always @(posedge clk) begin
    if (!rst_n || !mix_watch) begin
      mix_idle_grant_1 <= 1'b0;
      mix_idle_grant_2 <= 1'b0;
    end else begin
      if (mix_idle_grant_2 && mix_idle_grant_1 && mix_scalar_pending) mix_pairs <= mix_pairs + 1;
      if (mix_bulk_granted && mix_subword && mix_scalar_pending) mix_aged <= mix_aged + 1;
      mix_idle_grant_1 <= mix_bulk_granted && mix_subword && !mix_scalar_pending;
      mix_idle_grant_2 <= mix_idle_grant_1;
    end
  end

  // BULK TIER MONITOR
  // Watches the arbiter of bank 2 of tile 0, whose bulk heads are the three
  // links, the system node lane (position 3) and the four local vector units.
  // A head's wait is counted in the cycles in which the bank is ready, from
  // the cycle it is first offered to the cycle before its grant.
  localparam int TierBank = 2;
  localparam int TierSys = Tiles - 1;
  localparam int TierLowerBound = 7 * (`TRI_BULK_AGE_LIMIT + 1) * (AgeLimit + 1) - 1;
  localparam int TierLowerIdleBound = 7 * (`TRI_BULK_AGE_LIMIT + 1) - 1;
  localparam int TierSysBound = 2 * (AgeLimit + 1) - 1;
  bit tier_watch = 1'b0;
  int tier_wait[8];
  int tier_wall[8];
  int tier_lower_max = 0;
  int tier_lower_wall_max = 0;
  int tier_sys_max = 0;
  int tier_sys_grants = 0;
  int tier_lower_grants = 0;
  int tier_promoted = 0;  // lower grants made while the system node lane waited
  int tier_cycles = 0;

  wire [7:0] tier_valid = g_tile[0].u_xbar.g_bank[TierBank].u_arb.bulk_valid;
  wire [7:0] tier_grant = g_tile[0].u_xbar.g_bank[TierBank].u_arb.bulk_grant;
  wire tier_ready = bank_req_ready[TierBank];

  always @(posedge clk) begin
    if (!rst_n || !tier_watch) begin
      for (int k = 0; k < 8; k++) begin
        tier_wait[k] <= 0;
        tier_wall[k] <= 0;
      end
    end else begin
      tier_cycles <= tier_cycles + 1;
      if (tier_grant[TierSys]) tier_sys_grants <= tier_sys_grants + 1;
      if ((tier_grant & ~(8'd1 << TierSys)) != 0) begin
        tier_lower_grants <= tier_lower_grants + 1;
        if (tier_valid[TierSys]) tier_promoted <= tier_promoted + 1;
      end
      for (int k = 0; k < 8; k++) begin
        if (tier_valid[k] && !tier_grant[k]) begin
          tier_wait[k] <= tier_wait[k] + int'(tier_ready);
          tier_wall[k] <= tier_wall[k] + 1;
        end else begin
          tier_wait[k] <= 0;
          tier_wall[k] <= 0;
        end
        if (tier_valid[k] && tier_grant[k]) begin
          if (k == TierSys) begin
            if (tier_wait[k] > tier_sys_max) tier_sys_max <= tier_wait[k];
          end else begin
            if (tier_wait[k] > tier_lower_max) tier_lower_max <= tier_wait[k];
            if (tier_wall[k] > tier_lower_wall_max) tier_lower_wall_max <= tier_wall[k];
          end
        end
      end
    end
  end

  // LOCAL VECTOR STREAMS
  // The four vector units of tile 0 keep one read of their own word of bank 2
  // offered in every cycle during the tier cases.
  int lv_word[4];
  int lv_accepted = 0;
  int lv_answered = 0;

  always @(posedge clk) begin
    int taken;
    int answered;
    taken = 0;
    answered = 0;
    if (rst_n) begin
      for (int u = 0; u < 4; u++) begin
        if (lv_valid[u] && lv_ready[u] && lv_dest[u*2+:2] == `TRI_DEST_BANK &&
            lv_req[u*ReqW+`TRI_REQ_TAG_LSB+:5] == 5'd7)
          taken++;
        if (lv_rsp_valid[u*`TRI_VLSU_RSP_LANES+TierBank] &&
            bank_rsp[TierBank*RspW+`TRI_RSP_TAG_LSB+:5] == 5'd7) begin
          answered++;
          check(!bank_rsp[TierBank*RspW+`TRI_RSP_ERR_LSB] &&
                bank_rsp[TierBank*RspW+`TRI_RSP_DATA_LSB+:32] == shadow[lv_word[u]],
                $sformatf("vector %0d of tile 0: read of word %0d returned %08x, expected %08x", u,
                          lv_word[u], bank_rsp[TierBank*RspW+`TRI_RSP_DATA_LSB+:32],
                          shadow[lv_word[u]]));
        end
      end
    end
    lv_accepted <= lv_accepted + taken;
    lv_answered <= lv_answered + answered;
  end

  // PHASES
  // The sequence runs on the falling edge and only sets variables that the
  // main loop reads on the next rising edge.
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic int outstanding();
    int n;
    n = 0;
    for (int h = 0; h < n_harts; h++) begin
      n += slot[h][0].busy + slot[h][1].busy + core_req_valid[h];
      for (int i = 0; i < n_vtags; i++) n += vec_tag[h][i].busy;
      n += vec_valid[h];
    end
    for (int i = 0; i < n_tags; i++) n += sys_tag[i].busy;
    n += (sys_req_valid != 0);
    return n;
  endfunction

  task automatic drain(string phase);
    int n;
    mode = ModeIdle;
    sys_active = 0;
    vec_active = 0;
    n = 0;
    while (outstanding() != 0 && n < 5000) begin
      @(negedge clk);
      n++;
    end
    check(outstanding() == 0, $sformatf(
          "%s: %0d requests still open after drain", phase, outstanding()));
    wait_cycles(4);
  endtask

  task automatic check_credits(string phase);
    bit ok;
    ok = 1;
    for (int b = 0; b < n_banks; b++) if (sys_credit_count[b] != `TRI_QUAD_LANE_DEPTH) ok = 0;
    check(ok, $sformatf("%s: system node credits not all returned", phase));
    ok = 1;
    for (int k = 0; k < n_links; k++)
      if (link_ingress_credit[k] != 4'd8 || link_egress_credit[k] != 4'd8) ok = 0;
    check(ok, $sformatf("%s: link credits not all returned", phase));
  endtask

  // WRITES LOST AT RESET
  task automatic forget_row(int bank, int row);
    for (int w = 0; w < PoolWords; w++) begin
      if (pool_bank[w] == bank && ref_row(w) == row) begin
        if (known[w]) lost_writes++;
        known[w] = 1'b0;
        // a lost add takes the counter back to a value it has returned
        if (w == counter_word[bank]) counter_seen[bank].delete();
      end
    end
  endtask

  task automatic reset_agents();
    for (int h = 0; h < n_harts; h++) begin
      for (int l = 0; l < n_slots; l++) begin
        if (slot[h][l].busy && slot[h][l].word >= 0) known[slot[h][l].word] = 1'b0;
        slot[h][l].busy = 1'b0;
      end
      lrsc_word[h] = -1;
      for (int i = 0; i < n_vtags; i++) begin
        if (vec_tag[h][i].busy) known[vec_tag[h][i].word] = 1'b0;
        vec_tag[h][i].busy = 1'b0;
      end
    end
    for (int i = 0; i < n_tags; i++) begin
      if (sys_tag[i].busy) known[sys_tag[i].word] = 1'b0;
      sys_tag[i].busy = 1'b0;
    end
    for (int b = 0; b < n_banks; b++) sys_credit_count[b] = `TRI_QUAD_LANE_DEPTH;
    // register writes dropped by the reset never reached the responder
    for (int i = 0; i < n_reg_words; i++) reg_shadow[i] = reg_shadow_hw[i];
    core_req_valid <= '0;
    sys_req_valid <= '0;
    vec_valid <= '0;
  endtask

  task automatic check_counters(string phase);
    // read every counter back through hart 0 and compare with the adds issued
    for (int b = 0; b < Banks; b++) begin
      int w;
      w = counter_word[b];
      if (w < 0) continue;
      script_q[0].push_back(item(
                            0,
                            0,
                            w,
                            b,
                            CheckExact,
                            shadow[w] + 32'(counter_adds[b]),
                            1,
                            spm_addr(
                                w
                            ),
                            `TRI_OP_READ,
                            4'hf,
                            0
                            ));
      @(negedge clk);
      while (script_q[0].size() != 0 || slot[0][0].busy) @(negedge clk);
      shadow[w] = shadow[w] + 32'(counter_adds[b]);
      counter_adds[b] = 0;
      counter_seen[b].delete();
    end
  endtask

  // INITIAL FILL
  // The host lanes write every pool word once so that every later read has a
  // known format, whatever the RAM held.
  task automatic fill_pool();
    fill_next = 0;
    while (fill_next < PoolWords) @(negedge clk);
  endtask

  // DIRECTED LATENCY
  // A read from vector unit 1 of tile 0 to bank 2 of its own tile must come
  // back on that unit's lane of bank 2 and never leave the tile.
  task automatic local_vector_read();
    int unit = 1;
    int bank = 2;
    int lane_hits = 0;
    int leaked = 0;
    int other_hits = 0;
    int waited = 0;
    lv_dest[unit*2+:2] = `TRI_DEST_BANK;
    lv_req[unit*ReqW+:ReqW] = {
      `TRI_OP_READ, 12'd100, 5'(bank), 4'hf, 32'd0, `TRI_CLS_BULK, 6'(16 + unit), 5'd0
    };
    lv_valid[unit] = 1'b1;
    while (!lv_ready[unit] && waited < 20) begin
      @(negedge clk);
      waited++;
    end
    @(negedge clk);
    lv_valid[unit] = 1'b0;
    check(waited < 20, "local vector read: request never accepted");
    repeat (12) begin
      for (int l = 0; l < `TRI_VLSU_RSP_LANES; l++) begin
        if (lv_rsp_valid[unit*`TRI_VLSU_RSP_LANES+l]) begin
          if (l == bank) lane_hits++;
          else other_hits++;
        end
      end
      for (int b = 0; b < Banks; b++)
        if (tile_rsp_valid[b] && tile_rsp[b*RspW+`TRI_RSP_SRC_LSB+:6] == 6'(16 + unit)) leaked++;
      @(negedge clk);
    end
    check(lane_hits == 1, $sformatf(
          "local vector read: %0d responses on the lane of bank %0d", lane_hits, bank));
    check(other_hits == 0, "local vector read: response on another lane");
    check(leaked == 0, "local vector read: response left the tile");
  endtask

  task automatic measure_latency();
    measure_uncontended = 1;
    for (int h = 0; h < Harts; h++) begin
      for (int b = 0; b < Banks; b++) begin
        int w;
        w = pick_owned(h, b);
        if (w < 0) continue;
        script_q[h].push_back(
            item(0, 0, w, b, CheckExact, shadow[w], 1, spm_addr(w), `TRI_OP_READ, 4'hf, 0));
        @(negedge clk);
        while (script_q[h].size() != 0 || slot[h][0].busy) @(negedge clk);
      end
    end
    measure_uncontended = 0;
    $display("xbar: uncontended load-to-use local %0d..%0d (expect 2), remote %0d..%0d (expect 5)",
             lat_local_min, lat_local_max, lat_remote_min, lat_remote_max);
    check(lat_local_min == 2 && lat_local_max == 2, "uncontended local load-to-use is not 2");
    check(lat_remote_min == 5 && lat_remote_max == 5, "uncontended remote load-to-use is not 5");
  endtask

  // BULK SUB-WORD MIX
  // The host lane of bank 13 streams sub-word writes, so bulk is granted back
  // to back while the bank has no scalar work. All 16 harts then start a load
  // hammer on the bank, a few cycles later in each round, so that the first
  // scalar requests arrive right behind two bulk sub-word grants, and the
  // bulk that keeps waiting is granted by age while the scalar requests wait.
  task automatic bulk_subword_mix();
    int worst = 0;
    hammer_bank = MixBank;
    hammer_mix = 0;
    issue_percent = 100;
    sys_percent = 100;
    sys_only_bank = MixBank;
    sys_subword_only = 1'b1;
    mix_pairs = 0;
    mix_aged = 0;
    mix_watch = 1'b1;
    for (int lead = 0; lead < 8; lead++) begin
      sys_active = 1;
      wait_cycles(2 + lead);
      mode = ModeHammer;
      hammer_max = 0;
      wait_cycles(300);
      drain("bulk sub-word mix");
      check_credits("bulk sub-word mix");
      if (hammer_max > worst) worst = hammer_max;
    end
    mix_watch = 1'b0;
    sys_only_bank = -1;
    sys_subword_only = 1'b0;
    $display(
        "xbar: bulk sub-word mix bank %0d: %0d idle pairs before scalar, %0d aged grants, worst scalar load-to-use %0d (bound %0d)",
        MixBank, mix_pairs, mix_aged, worst, Bound);
    check(mix_pairs > 0,
          "bulk sub-word mix: no two idle bulk sub-word grants in a row ahead of a scalar request");
    check(mix_aged > 0, "bulk sub-word mix: no aged bulk sub-word grant under scalar requests");
    check(worst <= Bound, "bulk sub-word mix: scalar latency above the bound");
  endtask

  // SYSTEM NODE LANE RATE
  // The host lane of bank 2 streams reads alone. With lane buffers that cover
  // the credit loop it is granted in every cycle.
  task automatic sys_lane_rate();
    int grants;
    int window = 600;
    sys_only_bank = TierBank;
    sys_reads_only = 1'b1;
    sys_percent = 100;
    sys_active = 1;
    wait_cycles(50);
    grants = tier_sys_grants;
    tier_watch = 1'b1;
    wait_cycles(window);
    tier_watch = 1'b0;
    grants = tier_sys_grants - grants;
    drain("system node lane rate");
    check_credits("system node lane rate");
    sys_only_bank = -1;
    sys_reads_only = 1'b0;
    $display("xbar: system node lane alone on bank %0d: %0d grants in %0d cycles, lane buffer %0d",
             TierBank, grants, window, `TRI_QUAD_LANE_DEPTH);
    if (grants == window) passed++;
    else begin
      failed++;
      $display("FAIL sys_lane_rate (%0d grants in %0d cycles, not a word per cycle)", grants,
               window);
    end
  endtask

  // BULK TIERS
  // The system node lane saturates bank 2 of tile 0 while the vector units of
  // the other tiles (link heads) and the four local vector units wait there,
  // first without scalar traffic and then under a load hammer of all 16 harts.
  task automatic bulk_tiers(bit scalar);
    string name;
    name = scalar ? "bulk tiers under the hammer" : "bulk tiers";
    tier_lower_max = 0;
    tier_lower_wall_max = 0;
    tier_sys_max = 0;
    tier_sys_grants = 0;
    tier_lower_grants = 0;
    tier_promoted = 0;
    tier_cycles = 0;
    lv_accepted = 0;
    lv_answered = 0;
    for (int u = 0; u < 4; u++) begin
      lv_word[u] = pick_owned(OwnerVector + u, TierBank);
      lv_dest[u*2+:2] = `TRI_DEST_BANK;
      lv_req[u*ReqW+:ReqW] = {
        `TRI_OP_READ,
        12'(ref_row(lv_word[u])),
        5'(TierBank),
        4'hf,
        32'd0,
        `TRI_CLS_BULK,
        6'(16 + u),
        5'd7
      };
    end
    sys_only_bank = TierBank;
    sys_percent = 100;
    sys_active = 1;
    vec_only_bank = TierBank;
    vec_percent = 100;
    vec_active = 1;
    if (scalar) begin
      hammer_bank = TierBank;
      hammer_mix = 0;
      issue_percent = 100;
      hammer_max = 0;
      mode = ModeHammer;
    end
    lv_valid = 4'b1111;
    tier_watch = 1'b1;
    wait_cycles(scalar ? 6000 : 3000);
    lv_valid = 4'b0000;
    wait_cycles(1);
    tier_watch = 1'b0;
    drain(name);
    wait_cycles(20);
    check_credits(name);
    sys_only_bank = -1;
    vec_only_bank = -1;
    check(lv_answered == lv_accepted, $sformatf(
          "%s: %0d local vector reads accepted, %0d answered", name, lv_accepted, lv_answered));
    $display(
        "xbar: %s bank %0d: %0d cycles, %0d system node and %0d lower grants (%0d with the lane waiting), worst lower wait %0d ready cycles (%0d cycles, bound %0d), worst system node wait %0d (bound %0d)",
        name, TierBank, tier_cycles, tier_sys_grants, tier_lower_grants, tier_promoted,
        tier_lower_max, tier_lower_wall_max, scalar ? TierLowerBound : TierLowerIdleBound,
        tier_sys_max, TierSysBound);
    check(tier_lower_grants > 0 && tier_sys_grants > 0, $sformatf("%s: a tier was never granted", name));
    check(tier_promoted > 0, $sformatf("%s: the lower tier never passed the system node lane", name));
    check(tier_lower_max <= (scalar ? TierLowerBound : TierLowerIdleBound), $sformatf(
          "%s: lower-tier wait %0d above the bound", name, tier_lower_max));
    check(tier_sys_max <= TierSysBound, $sformatf(
          "%s: system node lane wait %0d above the bound", name, tier_sys_max));
    if (scalar) begin
      $display("xbar: %s: worst scalar load-to-use %0d (bound %0d)", name, hammer_max, Bound);
      check(hammer_max <= Bound, $sformatf("%s: scalar latency above the bound", name));
    end
  endtask

  // RESET IN TRAFFIC
  task automatic reset_in_traffic();
    int host_word;
    int w0;
    int w1;
    int b0;
    int b1;
    mode = ModeRandom;
    sys_active = 1;
    vec_active = 1;
    wait_cycles(300 + $urandom_range(200));
    mode = ModeIdle;
    sys_active = 0;
    vec_active = 0;
    reset_hold = 4;
    wait_cycles(2);

    // first cycle after reset: a local store and a remote load
    b0 = 2;
    b1 = 27;
    w0 = pick_owned(1, b0);
    w1 = pick_owned(2, b1);
    script_q[1].push_back(
        item(
        0, 0, w0, b0, CheckZero, 32'd0, 1, spm_addr(w0), `TRI_OP_WRITE, 4'hf, {w0[15:0], 16'h5a5a}
        ));
    script_q[2].push_back(
        item(0, 0, w1, b1, CheckFormat, 32'd0, 1, spm_addr(w1), `TRI_OP_READ, 4'hf, 0));
    script_q[1].push_back(
        item(1, 0, w0, b0, CheckExact, {w0[15:0], 16'h5a5a}, 1, spm_addr(w0), `TRI_OP_READ, 4'hf, 0
        ));
    // a register read and a host write in the same first cycle
    script_q[3].push_back(item(
                          0,
                          0,
                          -1,
                          -1,
                          CheckExact,
                          reg_shadow[12],
                          0,
                          WindowBase + 32'h8_0000 + 32'(12 * 4),
                          `TRI_OP_READ,
                          4'hf,
                          0
                          ));
    host_word = pick_owned(OwnerSys, 9);
    shadow[host_word] = fresh_value(host_word);
    known[host_word] = 1'b1;
    host_first_word = host_word;
    while (rst_n !== 1'b1) @(negedge clk);
    check(core_req_valid[1] && core_req_ready[1] && core_req_valid[2] && core_req_ready[2],
          "core requests not taken in the first cycle after reset");
    check(tile_net_req_ready[0], "network scalar port not ready in the first cycle after reset");
    check(core_req_valid[3] && core_req_ready[3] && sys_req_valid != 0,
          "register and host requests not presented in the first cycle after reset");
    wait_cycles(20);
    check(
        !slot[1][0].busy && !slot[1][1].busy && !slot[2][0].busy && !slot[3][0].busy &&
          !sys_tag[0].busy,
        "accesses after reset not answered");
    // the host write is read back by the owner's load of the host word
    script_q[4].push_back(item(
                          0,
                          0,
                          host_word,
                          9,
                          CheckExact,
                          shadow[host_word],
                          1,
                          spm_addr(
                              host_word
                          ),
                          `TRI_OP_READ,
                          4'hf,
                          0
                          ));
    wait_cycles(20);
    check(!slot[4][0].busy, "read of the host word after reset not answered");
    $display("xbar: reset in traffic at cycle %0d, first-cycle accesses answered", cyc);
`ifdef TB_REAL_BANK
    $display("xbar: %0d written words left unknown, their writes still pending in a bank at reset",
             lost_writes);
`endif
    shadow[w0] = {w0[15:0], 16'h5a5a};
    known[w0]  = 1'b1;
  endtask

  // SEQUENCE
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));

    for (int w = 0; w < PoolWords; w++) begin
      owner[w] = owner_of(w);
      pool_bank[w] = ref_bank(w);
      shadow[w] = {w[15:0], 16'h0};
      known[w] = 1'b1;
      owned[owner[w]][pool_bank[w]].push_back(w);
    end
    for (int b = 0; b < n_banks; b++) begin
      counter_word[b] = pick_owned(OwnerCounter, b);
      counter_adds[b] = 0;
    end
    for (int i = 0; i < RegWords; i++) begin
      reg_shadow[i] = 0;
      reg_shadow_hw[i] = 0;
    end
    for (int h = 0; h < n_harts; h++) begin
      lrsc_word[h] = -1;
      core_seq[h]  = 0;
      vec_seq[h]   = 0;
    end
    while (rst_n !== 1'b1) @(negedge clk);
    wait_cycles(1);

    fill_pool();
    drain("fill");
    check_credits("fill");

    measure_latency();
    drain("latency");

    local_vector_read();
    drain("local vector");

    // random traffic from every agent
    mode = ModeRandom;
    sys_active = 1;
    vec_active = 1;
    wait_cycles(20000);
    drain("random");
    check_credits("random");
    check_counters("random");
    $display("xbar: random: %0d responses, %0d host, %0d vector, %0d register, worst scalar %0d",
             responses, sys_done, vec_done, reg_done, max_latency);

    // one-bank hammer, three mixes
    for (int mix = 0; mix < 3; mix++) begin
      hammer_bank = (mix == 1) ? 13 : (mix == 0 ? 5 : 30);
      hammer_mix = mix;
      mode = ModeHammer;
      issue_percent = 100;
      sys_active = 1;
      sys_percent = 100;
      vec_active = 1;
      vec_percent = 100;
      hammer_max = 0;
      wait_cycles(4000);
      drain("hammer");
      check_credits("hammer");
      check_counters("hammer");
      $display("xbar: hammer bank %0d mix %0d: worst scalar load-to-use %0d (bound %0d)",
               hammer_bank, mix, hammer_max, Bound);
      check(hammer_max <= Bound, "hammer latency above the bound");
    end
    bulk_subword_mix();
    sys_lane_rate();
    bulk_tiers(0);
    bulk_tiers(1);
    issue_percent = 40;
    sys_percent   = 50;
    vec_percent   = 30;

    // reset in mid traffic, then accesses in the first cycle after it
    reset_in_traffic();
    mode = ModeRandom;
    sys_active = 1;
    vec_active = 1;
    wait_cycles(3000);
    drain("after reset");
    check_credits("after reset");

    $display("xbar: worst scalar load-to-use over the run %0d (hart %0d)", max_latency,
             max_latency_hart);
    $display("xbar: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "xbar: failures");
    $finish;
  end

  initial begin
    #50_000_000;
    $fatal(1, "xbar: timeout");
  end

endmodule
