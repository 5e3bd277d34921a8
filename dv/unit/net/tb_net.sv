// Network testbench: tri_net between four behavioral tiles and a behavioral system node.
`include "tri_defs.vh"

module tb_net;

  // SIZES
  localparam int Tiles = `TRI_NUM_TILES;
  localparam int Cores = `TRI_CORES_PER_TILE;
  localparam int Lanes = `TRI_LINK_LANES;
  localparam int TileBanks = `TRI_BANKS_PER_TILE;
  localparam int Banks = `TRI_NUM_BANKS;
  localparam int Ports = Tiles * 2 * Cores;
  localparam int NetLanes = Tiles * Tiles * Lanes;
  localparam int QuadLanes = Tiles * Lanes;
  localparam int ReqW = `TRI_REQ_W;
  localparam int RspW = `TRI_RSP_W;
  localparam int AgeLimit = 40;
  localparam int BulkDepth = `TRI_LINK_BULK_DEPTH;
  localparam int QuadDepth = `TRI_QUAD_LANE_DEPTH;
  localparam int Sources = 35;
  localparam int HartLimit = 2;
  localparam int VectorTags = 16;
  localparam int LinkDelay = 2;  // acceptance to the destination lane
  localparam int QuadDelay = 2;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;
  int   reset_hold = 5;  // cycles of reset still to drive

  initial forever #5 clk = ~clk;

  always @(posedge clk) cyc <= cyc + 1;

  // DUT WIRING
  logic [Ports-1:0] req_valid;
  wire [Ports-1:0] req_ready;
  logic [Ports*2-1:0] req_dst;
  logic [Ports*ReqW-1:0] req;
  wire [NetLanes-1:0] lane_valid;
  wire [NetLanes*ReqW-1:0] lane_req;
  logic [Tiles*Tiles-1:0] net_credit;
  logic [Banks-1:0] bank_rsp_valid;
  logic [Banks*RspW-1:0] bank_rsp;
  wire [NetLanes-1:0] rsp_lane_valid;
  wire [NetLanes*RspW-1:0] rsp_lane;
  logic [Tiles-1:0] reg_req_valid;
  wire [Tiles-1:0] reg_req_ready;
  logic [Tiles*ReqW-1:0] reg_req;
  wire [Tiles-1:0] reg_rsp_valid;
  wire [Tiles*RspW-1:0] reg_rsp;
  wire [QuadLanes-1:0] quad_valid;
  wire [QuadLanes*ReqW-1:0] quad_req;
  logic [Banks-1:0] quad_credit;
  logic [QuadLanes-1:0] sys_req_valid;
  logic [QuadLanes*ReqW-1:0] sys_req;
  wire [Banks-1:0] sys_credit;
  wire [Banks-1:0] sys_rsp_valid;
  wire [Banks*RspW-1:0] sys_rsp;
  wire [Tiles-1:0] sysreg_req_valid;
  logic [Tiles-1:0] sysreg_req_ready;
  wire [Tiles*ReqW-1:0] sysreg_req;
  logic [Tiles-1:0] sysreg_rsp_valid;
  logic [Tiles*RspW-1:0] sysreg_rsp;

  tri_net #(
      .TILES    (Tiles),
      .AGE_LIMIT(AgeLimit)
  ) u_net (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_net_req_valid   (req_valid),
      .s_net_req_ready   (req_ready),
      .s_net_req_dst     (req_dst),
      .s_net_req         (req),
      .m_net_req_valid   (lane_valid),
      .m_net_req         (lane_req),
      .s_net_credit      (net_credit),
      .s_net_rsp_valid   (bank_rsp_valid),
      .s_net_rsp         (bank_rsp),
      .m_net_rsp_valid   (rsp_lane_valid),
      .m_net_rsp         (rsp_lane),
      .s_reg_req_valid   (reg_req_valid),
      .s_reg_req_ready   (reg_req_ready),
      .s_reg_req         (reg_req),
      .m_reg_rsp_valid   (reg_rsp_valid),
      .m_reg_rsp         (reg_rsp),
      .m_quad_req_valid  (quad_valid),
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

  // LINK STATE INSIDE THE NETWORK
  // Read for the credit balance after each phase and for the lane-filling check.
  logic [3:0] link_ingress_credit[Tiles*Tiles];
  logic [3:0] link_egress_credit[Tiles*Tiles];
  logic [6:0] link_age[Tiles*Tiles];

  genvar gs, gd;
  generate
    for (gs = 0; gs < Tiles; gs++) begin : g_credit_src
      for (gd = 0; gd < Tiles; gd++) begin : g_credit_dst
        if (gs == gd) begin : g_self
          assign link_ingress_credit[gs*Tiles+gd] = 4'd0;
          assign link_egress_credit[gs*Tiles+gd]  = 4'd0;
          assign link_age[gs*Tiles+gd]            = 7'd0;
        end else begin : g_link
          assign link_ingress_credit[gs*Tiles+gd] =
              u_net.g_src[gs].g_dst[gd].g_link.ingress_credit_count;
          assign link_egress_credit[gs*Tiles+gd] =
              u_net.g_src[gs].g_dst[gd].g_link.egress_credit_count;
          assign link_age[gs*Tiles+gd] = u_net.g_src[gs].g_dst[gd].g_link.age;
        end
      end
    end
  endgenerate

  // Loop bounds are variables so that Verilator keeps the loops rolled
  int n_ports = Ports;
  int n_lanes = NetLanes;
  int n_quad = QuadLanes;
  int n_banks = Banks;
  int n_tiles = Tiles;
  int n_sources = Sources;

  // CASES AND CHECKS
  string case_name = "setup";
  int case_checks = 0;
  int case_failed = 0;
  int cases_passed = 0;
  int cases_failed = 0;
  int errors_shown = 0;

  function automatic void check(bit ok, string what);
    case_checks++;
    if (!ok) begin
      case_failed++;
      if (errors_shown < 40) $display("error @%0d in %s: %s", cyc, case_name, what);
      errors_shown++;
    end
  endfunction

  task automatic begin_case(string name);
    case_name   = name;
    case_checks = 0;
    case_failed = 0;
  endtask

  task automatic end_case();
    if (case_failed == 0) begin
      cases_passed++;
      $display("CASE %s: PASS (%0d checks)", case_name, case_checks);
    end else begin
      cases_failed++;
      $display("CASE %s: FAIL (%0d of %0d checks)", case_name, case_failed, case_checks);
    end
    case_name = "between cases";
  endtask

  // REQUEST FIELDS
  function automatic int field_id(logic [ReqW-1:0] r);
    return int'(r[`TRI_REQ_DATA_LSB+:32]);
  endfunction

  function automatic int field_src(logic [ReqW-1:0] r);
    return int'(r[`TRI_REQ_SRC_LSB+:6]);
  endfunction

  function automatic int field_bank(logic [ReqW-1:0] r);
    return int'(r[`TRI_REQ_BANK_LSB+:5]);
  endfunction

  // the write data carries a unique number, which the bank models return as read data
  function automatic logic [ReqW-1:0] make_req(int src, bit bulk, int bank, int id);
    logic [3:0] op;
    op = $urandom_range(1) ? `TRI_OP_READ : `TRI_OP_WRITE;
    return {op, 12'($urandom_range(4095)), 5'(bank), 4'hf, 32'(id), bulk, 6'(src), 5'(id)};
  endfunction

  function automatic logic [RspW-1:0] make_rsp(logic [ReqW-1:0] r);
    int id;
    id = field_id(r);
    return {32'(id), ^id[7:0], r[`TRI_REQ_CLS_LSB], r[`TRI_REQ_SRC_LSB+:6], r[`TRI_REQ_TAG_LSB+:5]};
  endfunction

  // SCOREBOARD
  // Every accepted request is booked under its number until its response returns.
  typedef enum int {
    KindScalar,
    KindBulk,
    KindHost,
    KindReg
  } kind_e;

  typedef struct {
    logic [ReqW-1:0] req;
    kind_e kind;
    int src_tile;  // -1 for the system node
    int dst_tile;
    int accepted;
    bit arrived;
  } entry_t;

  entry_t book[int];
  int arrive_q[Sources][Banks][$];  // per source and bank, in acceptance order
  int answer_q[Sources][Banks][$];
  int reg_arrive_q[Tiles][$];
  int reg_answer_q[Tiles][$];
  int src_open[Sources];
  int next_id = 1;
  int delivered = 0;
  int answered = 0;
  int link_scalar_seen[Tiles*Tiles];
  int link_bulk_seen[Tiles*Tiles];
  int host_seen = 0;
  int reg_seen = 0;
  int worst_bulk_wait = 0;

  task automatic book_request(int id, logic [ReqW-1:0] r, kind_e kind, int src_tile, int dst_tile);
    entry_t e;
    int src;
    int bank;
    e.req = r;
    e.kind = kind;
    e.src_tile = src_tile;
    e.dst_tile = dst_tile;
    e.accepted = cyc;
    e.arrived = 1'b0;
    check(!book.exists(id), $sformatf("request %0d booked twice", id));
    book[id] = e;
    src = field_src(r);
    bank = field_bank(r);
    if (kind == KindReg) begin
      reg_arrive_q[src_tile].push_back(id);
      reg_answer_q[src_tile].push_back(id);
    end else begin
      arrive_q[src][bank].push_back(id);
      answer_q[src][bank].push_back(id);
    end
    src_open[src]++;
  endtask

  // A request seen at its destination: booked, first arrival, unchanged, on time and in order
  function automatic bit arrival(logic [ReqW-1:0] r, int dst_tile, int src_tile, int delay,
                                 string where);
    int id;
    int src;
    int bank;
    id = field_id(r);
    if (!book.exists(id) || book[id].arrived || book[id].kind == KindReg) begin
      check(0, $sformatf(
            "%s: request %0d not expected there (unknown, repeated or lost by reset)", where, id));
      return 0;
    end
    src  = field_src(r);
    bank = field_bank(r);
    check(r == book[id].req, $sformatf("%s: request %0d changed on the way", where, id));
    check(book[id].dst_tile == dst_tile && bank / TileBanks == dst_tile, $sformatf(
          "%s: request %0d for bank %0d reached tile %0d", where, id, bank, dst_tile));
    check(book[id].src_tile == src_tile, $sformatf(
          "%s: request %0d of tile %0d came from tile %0d", where, id, book[id].src_tile, src_tile
          ));
    check(cyc - book[id].accepted == delay, $sformatf(
          "%s: request %0d took %0d cycles, expected %0d", where, id, cyc - book[id].accepted, delay
          ));
    if (arrive_q[src][bank].size() != 0 && arrive_q[src][bank][0] == id)
      void'(arrive_q[src][bank].pop_front());
    else begin
      check(0, $sformatf(
            "%s: request %0d of source %0d to bank %0d overtook an older one", where, id, src, bank
            ));
      foreach (arrive_q[src][bank][i])
      if (arrive_q[src][bank][i] == id) begin
        arrive_q[src][bank].delete(i);
        break;
      end
    end
    book[id].arrived = 1'b1;
    delivered++;
    return 1;
  endfunction

  // A response seen at its requester: booked, arrived, routed to the right place and in order
  function automatic void answer(logic [RspW-1:0] r, int tile, int from_tile, string where);
    int id;
    int src;
    int bank;
    entry_t e;
    id = int'(r[`TRI_RSP_DATA_LSB+:32]);
    if (!book.exists(id) || !book[id].arrived) begin
      check(0, $sformatf("%s: response %0d not expected (unknown, repeated or early)", where, id));
      return;
    end
    e = book[id];
    src = field_src(e.req);
    bank = field_bank(e.req);
    check(
        r[`TRI_RSP_SRC_LSB+:6] == 6'(src) && r[`TRI_RSP_TAG_LSB+:5] == e.req[`TRI_REQ_TAG_LSB+:5] &&
              r[`TRI_RSP_CLS_LSB] == e.req[`TRI_REQ_CLS_LSB] && r[`TRI_RSP_ERR_LSB] == ^id[7:0],
        $sformatf("%s: response %0d fields changed", where, id));
    if (e.kind == KindHost) begin
      check(tile < 0 && from_tile == bank, $sformatf(
            "%s: host response %0d of bank %0d on the lane of bank %0d", where, id, bank, from_tile
            ));
    end else if (e.kind == KindReg) begin
      check(tile == e.src_tile, $sformatf(
            "%s: register response %0d of tile %0d reached tile %0d", where, id, e.src_tile, tile));
    end else begin
      check(tile == e.src_tile && from_tile == bank / TileBanks, $sformatf(
            "%s: response %0d of tile %0d from bank %0d reached tile %0d from tile %0d",
            where,
            id,
            e.src_tile,
            bank,
            tile,
            from_tile
            ));
    end
    if (e.kind == KindReg) begin
      if (reg_answer_q[e.src_tile].size() != 0 && reg_answer_q[e.src_tile][0] == id)
        void'(reg_answer_q[e.src_tile].pop_front());
      else begin
        check(0, $sformatf("%s: register response %0d out of order", where, id));
        foreach (reg_answer_q[e.src_tile][i])
        if (reg_answer_q[e.src_tile][i] == id) begin
          reg_answer_q[e.src_tile].delete(i);
          break;
        end
      end
    end else if (answer_q[src][bank].size() != 0 && answer_q[src][bank][0] == id) begin
      void'(answer_q[src][bank].pop_front());
    end else begin
      check(
          0, $sformatf(
          "%s: response %0d of source %0d from bank %0d overtook an older one", where, id, src, bank
          ));
      foreach (answer_q[src][bank][i])
      if (answer_q[src][bank][i] == id) begin
        answer_q[src][bank].delete(i);
        break;
      end
    end
    src_open[src]--;
    book.delete(id);
    answered++;
  endfunction

  // TRAFFIC CONTROLS
  bit random_on = 1'b0;
  int scalar_percent = 50;
  int bulk_percent = 40;
  int host_percent = 30;
  int reg_percent = 20;
  int serve_percent = 70;  // ingress and quad lane entries leaving toward a bank
  int answer_percent = 80;  // bank response in a cycle
  int sysreg_ready_percent = 70;
  int sysreg_answer_percent = 70;

  // saturation of one link by its four scalar ports
  bit sat_on = 1'b0;
  int sat_src = 0;
  int sat_dst = 1;
  int gap_request = 0;  // cycles with scalar port 3 idle, asked by the sequence
  int gap_cycles[$];  // cycles in which port 3 was left idle

  // directed bulk requests, one each
  bit bulk_want[Ports];
  int want_dst[Ports];
  int bulk_wait[Ports];  // cycles refused so far
  int grant_cycle[Ports];

  // accesses for the first cycle after reset
  bit first_script = 1'b0;
  int first_cycle = -1;
  bit first_checked = 1'b0;

  // TILE MODELS
  int port_id[Ports];
  int reg_id[Tiles];
  int ingress_q[Tiles*Tiles][$];  // bulk ingress buffer of each link, by source*Tiles+dest
  int quad_q[Banks][$];  // system node lane buffer of each bank
  int bank_q[Banks][$];  // responses waiting at each bank
  int held_scalar[Tiles*Tiles];  // responses in each response link, by responder*Tiles+requester
  int held_bulk[Tiles*Tiles];
  int sent_scalar[Tiles*Tiles];
  int sent_bulk[Tiles*Tiles];
  int worst_held = 0;
  logic [Tiles*Tiles-1:0] net_credit_next;
  logic [Banks-1:0] quad_credit_next;

  // SYSTEM NODE MODEL
  int sys_id[QuadLanes];
  int sys_credits[Banks];
  int sysreg_q[Tiles][$];

  task automatic present(int p, int dst, int bank);
    int t;
    int c;
    int id;
    bit bulk;
    t = p / 8;
    c = p % 8;
    bulk = c >= Cores;
    id = next_id++;
    port_id[p] = id;
    req_valid[p] <= 1'b1;
    req_dst[p*2+:2] <= 2'(dst);
    req[p*ReqW+:ReqW] <= make_req(
        bulk ? 16 + t * Cores + c - Cores : t * Cores + c, bulk, bank, id
    );
  endtask

  function automatic int other_tile(int t);
    int d;
    d = $urandom_range(Tiles - 2);
    return (d >= t) ? d + 1 : d;
  endfunction

  task automatic drive_port(int p);
    int t;
    int c;
    int h;
    int d;
    t = p / 8;
    c = p % 8;
    if (req_valid[p] && !req_ready[p]) return;  // a refused request is held
    req_valid[p] <= 1'b0;
    if (c < Cores) begin
      h = t * Cores + c;
      if (sat_on && t == sat_src) begin
        if (c == Cores - 1 && gap_request > 0) begin
          gap_request--;
          gap_cycles.push_back(cyc + 1);
        end else begin
          // two banks per port in turn, so no bank falls behind
          present(p, sat_dst, sat_dst * TileBanks + ((cyc + 1) % 2) * Cores + c);
        end
      end else if (random_on && src_open[h] < HartLimit && $urandom_range(
              99
          ) < scalar_percent) begin
        d = other_tile(t);
        present(p, d, d * TileBanks + $urandom_range(TileBanks - 1));
      end
    end else begin
      h = 16 + t * Cores + c - Cores;
      if (bulk_want[p]) begin
        bulk_want[p] = 1'b0;
        present(p, want_dst[p], want_dst[p] * TileBanks + $urandom_range(TileBanks - 1));
      end else if (random_on && src_open[h] < VectorTags && $urandom_range(99) < bulk_percent) begin
        d = other_tile(t);
        present(p, d, d * TileBanks + $urandom_range(TileBanks - 1));
      end
    end
  endtask

  task automatic drive_reg(int t);
    int id;
    if (reg_req_valid[t] && !reg_req_ready[t]) return;
    reg_req_valid[t] <= 1'b0;
    if (!random_on || $urandom_range(99) >= reg_percent) return;
    id = next_id++;
    reg_id[t] = id;
    reg_req_valid[t] <= 1'b1;
    reg_req[t*ReqW+:ReqW] <= make_req(
        t * Cores + $urandom_range(Cores - 1), 1'b0, $urandom_range(31), id
    );
  endtask

  task automatic drive_host(int lane);
    int t;
    int bank;
    int id;
    sys_req_valid[lane] <= 1'b0;
    if (!random_on || $urandom_range(99) >= host_percent) return;
    t = lane / Lanes;
    bank = t * TileBanks + lane % Lanes + ($urandom_range(1) ? Lanes : 0);
    if (sys_credits[bank] == 0) return;
    sys_credits[bank]--;
    id = next_id++;
    sys_id[lane] = id;
    sys_req_valid[lane] <= 1'b1;
    sys_req[lane*ReqW+:ReqW] <= make_req(`TRI_SRC_HOST + $urandom_range(2), 1'b1, bank, id);
  endtask

  // scalar requests of tile s for tile d in the sampled cycle
  function automatic int link_scalar(int s, int d);
    int n;
    n = 0;
    for (int c = 0; c < Cores; c++) if (req_valid[s*8+c] && int'(req_dst[(s*8+c)*2+:2]) == d) n++;
    return n;
  endfunction

  task automatic reset_models();
    book.delete();
    for (int s = 0; s < n_sources; s++) begin
      src_open[s] = 0;
      for (int b = 0; b < n_banks; b++) begin
        arrive_q[s][b].delete();
        answer_q[s][b].delete();
      end
    end
    for (int t = 0; t < n_tiles; t++) begin
      reg_arrive_q[t].delete();
      reg_answer_q[t].delete();
      sysreg_q[t].delete();
    end
    for (int k = 0; k < n_tiles * n_tiles; k++) begin
      ingress_q[k].delete();
      held_scalar[k] = 0;
      held_bulk[k]   = 0;
    end
    for (int b = 0; b < n_banks; b++) begin
      quad_q[b].delete();
      bank_q[b].delete();
      sys_credits[b] = QuadDepth;
    end
    for (int p = 0; p < n_ports; p++) begin
      bulk_wait[p] = 0;
    end
    req_valid <= '0;
    reg_req_valid <= '0;
    sys_req_valid <= '0;
    net_credit <= '0;
    quad_credit <= '0;
    bank_rsp_valid <= '0;
    sysreg_req_ready <= '0;
    sysreg_rsp_valid <= '0;
  endtask

  // MAIN LOOP
  // Each rising edge samples the cycle that ends there (numbered cyc) and drives the next.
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

    for (int p = 0; p < n_ports; p++)
    if (p % 8 < Cores)
      check(req_ready[p] == rst_n, $sformatf(
            "scalar port %0d ready %0d with rst_n %0d", p, req_ready[p], rst_n));

    if (!rst_n) begin
      reset_models();
      if (release_now && first_script) begin
        // a scalar, a bulk, a host and a register access in the first cycle after reset
        first_script = 1'b0;
        first_cycle  = cyc + 1;
        present(1 * 8 + 2, 3, 3 * TileBanks + 5);
        present(2 * 8 + Cores + 1, 0, 0 * TileBanks + 6);
        sys_credits[9]--;
        sys_id[4+1] = next_id;
        sys_req_valid[4+1] <= 1'b1;
        sys_req[(4+1)*ReqW+:ReqW] <= make_req(`TRI_SRC_HOST, 1'b1, 9, next_id++);
        reg_id[3] = next_id;
        reg_req_valid[3] <= 1'b1;
        reg_req[3*ReqW+:ReqW] <= make_req(3 * Cores + 1, 1'b0, 12, next_id++);
      end
    end else begin
      // ACCEPTANCE
      for (int p = 0; p < n_ports; p++) begin
        if (req_valid[p] && req_ready[p]) begin
          book_request(port_id[p], req[p*ReqW+:ReqW], (p % 8 < Cores) ? KindScalar : KindBulk,
                       p / 8, int'(req_dst[p*2+:2]));
          if (p % 8 >= Cores) grant_cycle[p] = cyc;
          bulk_wait[p] = 0;
        end else if (req_valid[p]) begin
          bulk_wait[p]++;
          if (bulk_wait[p] > worst_bulk_wait) worst_bulk_wait = bulk_wait[p];
        end
      end
      for (int t = 0; t < n_tiles; t++)
      if (reg_req_valid[t] && reg_req_ready[t])
        book_request(reg_id[t], reg_req[t*ReqW+:ReqW], KindReg, t, -1);
      for (int l = 0; l < n_quad; l++)
      if (sys_req_valid[l]) book_request(sys_id[l], sys_req[l*ReqW+:ReqW], KindHost, -1, l / Lanes);

      if (sat_on && int'(link_age[sat_src*Tiles+sat_dst]) > age_max)
        age_max = int'(link_age[sat_src*Tiles+sat_dst]);

      // LANE FILLING
      // Scalar requests of a link always take lanes, and bulk ones fill the rest as far as
      // both credit counters allow.
      for (int s = 0; s < n_tiles; s++)
      for (int d = 0; d < n_tiles; d++) begin
        int scalar;
        int waiting;
        int granted;
        int credits;
        int room;
        if (s == d) continue;
        scalar  = link_scalar(s, d);
        waiting = 0;
        granted = 0;
        for (int c = Cores; c < 2 * Cores; c++) begin
          if (req_valid[s*8+c] && int'(req_dst[(s*8+c)*2+:2]) == d) begin
            waiting++;
            if (req_ready[s*8+c]) granted++;
          end
        end
        credits = int'(link_ingress_credit[s*Tiles+d]);
        if (int'(link_egress_credit[s*Tiles+d]) < credits)
          credits = int'(link_egress_credit[s*Tiles+d]);
        room = Lanes - scalar;
        if (waiting < room) room = waiting;
        if (credits < room) room = credits;
        check(granted == room, $sformatf(
              "link %0d to %0d: %0d scalar, %0d bulk waiting, credits %0d/%0d, %0d bulk granted",
              s,
              d,
              scalar,
              waiting,
              link_ingress_credit[s*Tiles+d],
              link_egress_credit[s*Tiles+d],
              granted
              ));
      end

      // DESTINATION TILES
      for (int k = 0; k < n_lanes; k++) begin
        if (lane_valid[k]) begin
          logic [ReqW-1:0] r;
          int d;
          int s;
          d = k / (Tiles * Lanes);
          s = (k % (Tiles * Lanes)) / Lanes;
          r = lane_req[k*ReqW+:ReqW];
          if (arrival(
                  r,
                  d,
                  s,
                  LinkDelay,
                  $sformatf(
                      "lane %0d of tile %0d from tile %0d", k % Lanes, d, s)
              )) begin
            if (r[`TRI_REQ_CLS_LSB] == `TRI_CLS_BULK) begin
              link_bulk_seen[s*Tiles+d]++;
              ingress_q[s*Tiles+d].push_back(field_id(r));
              check(ingress_q[s*Tiles+d].size() <= BulkDepth, $sformatf(
                    "link %0d to %0d: bulk ingress buffer overrun", s, d));
            end else begin
              link_scalar_seen[s*Tiles+d]++;
              bank_q[field_bank(r)].push_back(field_id(r));
            end
          end
        end
      end
      for (int l = 0; l < n_quad; l++) begin
        if (quad_valid[l]) begin
          logic [ReqW-1:0] r;
          int b;
          r = quad_req[l*ReqW+:ReqW];
          b = field_bank(r);
          check(b % Lanes == l % Lanes, $sformatf("quad lane %0d carried bank %0d", l, b));
          if (arrival(r, l / Lanes, -1, QuadDelay, $sformatf("quad lane %0d", l))) begin
            host_seen++;
            quad_q[b].push_back(field_id(r));
            check(quad_q[b].size() <= QuadDepth, $sformatf("bank %0d: quad lane buffer overrun", b
                  ));
          end
        end
      end

      // RESPONSE LINKS
      // A response leaves in the cycle after it is written at the earliest. Every cycle the
      // link sends as many as it holds, up to four, scalar ones first.
      for (int k = 0; k < n_tiles * n_tiles; k++) begin
        sent_scalar[k] = 0;
        sent_bulk[k]   = 0;
      end
      for (int k = 0; k < n_lanes; k++) begin
        if (rsp_lane_valid[k]) begin
          int pair;
          pair = ((k % (Tiles * Lanes)) / Lanes) * Tiles + k / (Tiles * Lanes);
          if (rsp_lane[k*RspW+`TRI_RSP_CLS_LSB] == `TRI_CLS_BULK) sent_bulk[pair]++;
          else sent_scalar[pair]++;
        end
      end
      for (int k = 0; k < n_tiles * n_tiles; k++) begin
        int scalar;
        int bulk;
        scalar = (held_scalar[k] < Lanes) ? held_scalar[k] : Lanes;
        bulk   = (held_bulk[k] < Lanes - scalar) ? held_bulk[k] : Lanes - scalar;
        check(sent_scalar[k] == scalar && sent_bulk[k] == bulk, $sformatf(
              "response link %0d to %0d: %0d scalar and %0d bulk held, %0d and %0d sent",
              k / Tiles,
              k % Tiles,
              held_scalar[k],
              held_bulk[k],
              sent_scalar[k],
              sent_bulk[k]
              ));
        if (held_scalar[k] + held_bulk[k] > worst_held) worst_held = held_scalar[k] + held_bulk[k];
        held_scalar[k] -= sent_scalar[k];
        held_bulk[k] -= sent_bulk[k];
      end
      for (int b = 0; b < n_banks; b++) begin
        if (bank_rsp_valid[b] && bank_rsp[b*RspW+`TRI_RSP_SRC_LSB+:6] < `TRI_SRC_HOST) begin
          int src;
          int pair;
          src  = int'(bank_rsp[b*RspW+`TRI_RSP_SRC_LSB+:6]);
          pair = (b / TileBanks) * Tiles + (src % 16) / Cores;
          if (bank_rsp[b*RspW+`TRI_RSP_CLS_LSB] == `TRI_CLS_BULK) held_bulk[pair]++;
          else held_scalar[pair]++;
        end
      end

      // REQUESTERS
      for (int k = 0; k < n_lanes; k++)
      if (rsp_lane_valid[k])
        answer(rsp_lane[k*RspW+:RspW], k / (Tiles * Lanes), (k % (Tiles * Lanes)) / Lanes,
               $sformatf("response lane %0d", k));
      for (int b = 0; b < n_banks; b++) begin
        if (sys_rsp_valid[b]) answer(sys_rsp[b*RspW+:RspW], -1, b, $sformatf("host bank %0d", b));
        if (sys_credit[b]) begin
          sys_credits[b]++;
          check(sys_credits[b] <= QuadDepth, $sformatf("bank %0d: system node credit overrun", b));
        end
      end
      for (int t = 0; t < n_tiles; t++)
      if (reg_rsp_valid[t]) answer(reg_rsp[t*RspW+:RspW], t, -1, $sformatf("register tile %0d", t));

      // SYSTEM NODE REGISTER SIDE
      for (int t = 0; t < n_tiles; t++) begin
        if (sysreg_req_valid[t] && sysreg_req_ready[t]) begin
          logic [ReqW-1:0] r;
          int id;
          r  = sysreg_req[t*ReqW+:ReqW];
          id = field_id(r);
          if (reg_arrive_q[t].size() != 0 && reg_arrive_q[t][0] == id && book.exists(id)) begin
            void'(reg_arrive_q[t].pop_front());
            check(r == book[id].req, $sformatf("register link %0d: request %0d changed", t, id));
            book[id].arrived = 1'b1;
            delivered++;
            reg_seen++;
            sysreg_q[t].push_back(id);
          end else begin
            check(0, $sformatf("register link %0d: request %0d not the oldest expected", t, id));
          end
        end
        sysreg_req_ready[t] <= $urandom_range(99) < sysreg_ready_percent;
        sysreg_rsp_valid[t] <= 1'b0;
        if (sysreg_q[t].size() != 0 && $urandom_range(99) < sysreg_answer_percent) begin
          sysreg_rsp_valid[t] <= 1'b1;
          sysreg_rsp[t*RspW+:RspW] <= make_rsp(book[sysreg_q[t].pop_front()].req);
        end
      end

      // BANK SIDE OF THE TILES
      net_credit_next = '0;
      for (int s = 0; s < n_tiles; s++)
      for (int d = 0; d < n_tiles; d++) begin
        int id;
        if (ingress_q[s*Tiles+d].size() == 0 || $urandom_range(99) >= serve_percent) continue;
        id = ingress_q[s*Tiles+d].pop_front();
        bank_q[field_bank(book[id].req)].push_back(id);
        net_credit_next[d*Tiles+s] = 1'b1;
      end
      quad_credit_next = '0;
      for (int b = 0; b < n_banks; b++) begin
        if (quad_q[b].size() != 0 && $urandom_range(99) < serve_percent) begin
          bank_q[b].push_back(quad_q[b].pop_front());
          quad_credit_next[b] = 1'b1;
        end
        bank_rsp_valid[b] <= 1'b0;
        if (bank_q[b].size() != 0 && $urandom_range(99) < answer_percent) begin
          bank_rsp_valid[b] <= 1'b1;
          bank_rsp[b*RspW+:RspW] <= make_rsp(book[bank_q[b].pop_front()].req);
        end
      end
      net_credit  <= net_credit_next;
      quad_credit <= quad_credit_next;

      // FIRST CYCLE AFTER RESET
      if (cyc == first_cycle) begin
        first_checked = 1'b1;
        check(req_valid[1*8+2] && req_ready[1*8+2], "scalar request not taken in the first cycle");
        check(req_valid[2*8+Cores+1] && req_ready[2*8+Cores+1],
              "bulk request not taken in the first cycle");
        check(reg_req_valid[3] && reg_req_ready[3],
              "register request not taken in the first cycle");
      end

      // NEXT REQUESTS
      for (int p = 0; p < n_ports; p++) drive_port(p);
      for (int t = 0; t < n_tiles; t++) drive_reg(t);
      for (int l = 0; l < n_quad; l++) drive_host(l);
    end
  end

  // SEQUENCE HELPERS
  // The sequence runs on the falling edge and only sets variables that the main loop reads
  // on the next rising edge.
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic int open_work();
    int n;
    n = book.size() + (req_valid != 0) + (reg_req_valid != 0) + (sys_req_valid != 0);
    for (int b = 0; b < n_banks; b++) n += quad_q[b].size() + bank_q[b].size();
    return n;
  endfunction

  task automatic drain(string phase);
    int n;
    random_on = 1'b0;
    sat_on = 1'b0;
    n = 0;
    while (open_work() != 0 && n < 3000) begin
      @(negedge clk);
      n++;
    end
    check(open_work() == 0, $sformatf(
          "%s: %0d requests still open after draining", phase, open_work()));
    wait_cycles(6);
    check_credits(phase);
  endtask

  task automatic check_credits(string phase);
    bit ok;
    ok = 1'b1;
    for (int b = 0; b < n_banks; b++) if (sys_credits[b] != QuadDepth) ok = 1'b0;
    check(ok, $sformatf("%s: system node credits not all returned", phase));
    ok = 1'b1;
    for (int s = 0; s < n_tiles; s++)
      for (int d = 0; d < n_tiles; d++)
        if (s != d && (link_ingress_credit[s*Tiles+d] != 4'(BulkDepth) ||
                   link_egress_credit[s*Tiles+d] != 4'd8))
          ok = 1'b0;
    check(ok, $sformatf("%s: link credits not all returned", phase));
  endtask

  task automatic want(int p, int dst);
    want_dst[p] = dst;
    bulk_want[p] = 1'b1;
    grant_cycle[p] = -1;
  endtask

  task automatic wait_granted(int p, int limit);
    int n;
    n = 0;
    while ((bulk_want[p] || req_valid[p]) && n < limit) begin
      @(negedge clk);
      n++;
    end
  endtask

  task automatic wait_refused(int p, int cycles);
    int n;
    n = 0;
    while (bulk_wait[p] < cycles && n < 4 * AgeLimit) begin
      @(negedge clk);
      n++;
    end
  endtask

  // One bulk request from vector port c of the source tile alone, so that the round-robin
  // order of the link starts after c.
  task automatic prime_link(int s, int d, int c);
    want(s * 8 + Cores + c, d);
    wait_granted(s * 8 + Cores + c, 20);
    drain("priming bulk request");
  endtask

  // Keeps the scalar lanes of link s to d full while the bulk ports of first_mask wait, and
  // those of later_mask from later_delay cycles on. Once the first of them has waited past
  // the age limit, one lane is freed per cycle for as many cycles as ports wait. The ports
  // granted in those cycles go to run_grants, in order.
  int run_grants[$];
  int run_gaps[$];
  int age_max = 0;

  task automatic aged_run(int s, int d, logic [3:0] first_mask, logic [3:0] later_mask,
                          int later_delay);
    int p0;
    int n;
    p0 = -1;
    for (int c = Cores - 1; c >= 0; c--) if (first_mask[c]) p0 = s * 8 + Cores + c;
    sat_src = s;
    sat_dst = d;
    answer_percent = 100;
    serve_percent = 100;
    age_max = 0;
    sat_on = 1'b1;
    wait_cycles(3);
    for (int c = 0; c < Cores; c++) if (first_mask[c]) want(s * 8 + Cores + c, d);
    if (later_mask != 0) begin
      wait_cycles(later_delay);
      for (int c = 0; c < Cores; c++) if (later_mask[c]) want(s * 8 + Cores + c, d);
    end
    wait_refused(p0, AgeLimit + 2);
    for (int c = 0; c < Cores; c++)
      if (first_mask[c] || later_mask[c])
        check(grant_cycle[s*8+Cores+c] < 0, $sformatf(
              "bulk port %0d took a lane while four scalar requests held the link", c));
    gap_cycles.delete();
    gap_request = $countones(first_mask) + $countones(later_mask);
    n = 0;
    while (gap_request != 0 || n < 4) begin
      @(negedge clk);
      if (gap_request == 0) n++;
    end
    run_gaps = gap_cycles;
    run_grants.delete();
    foreach (run_gaps[i])
      for (int c = 0; c < Cores; c++)
        if (grant_cycle[s*8+Cores+c] == run_gaps[i]) run_grants.push_back(c);
    sat_on = 1'b0;
    n = 0;
    while (int'(link_age[s*Tiles+d]) >= AgeLimit && n < 20) begin
      @(negedge clk);
      n++;
    end
    check(int'(link_age[s*Tiles+d]) < AgeLimit, $sformatf(
          "link %0d to %0d: age counter still %0d after every bulk request took a lane",
          s,
          d,
          link_age[s*Tiles+d]
          ));
    drain("aged bulk");
    answer_percent = 80;
    serve_percent  = 70;
  endtask

  function automatic string list_text(int q[$]);
    string text;
    text = "";
    foreach (q[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%0d", q[i])};
    return (text == "") ? "none" : text;
  endfunction

  // CASES
  // A bulk request alone on an idle link takes a lane in the cycle it is presented.
  task automatic case_idle_bulk();
    begin_case("idle_bulk");
    for (int s = 0; s < Tiles; s++)
      for (int c = 0; c < Cores; c++) begin
        int d;
        int p;
        d = (s + 1 + c % 3) % Tiles;
        p = s * 8 + Cores + c;
        want(p, d);
        wait_granted(p, 20);
        check(grant_cycle[p] >= 0, $sformatf("bulk port %0d of tile %0d never took a lane", c, s));
        drain("idle bulk");
      end
    end_case();
  endtask

  // One bulk request waits behind four scalar requests per cycle until the link has aged,
  // on every link, and takes the lane that scalar traffic leaves free in that same cycle.
  task automatic case_aged_single();
    int worst_age;
    begin_case("aged_single");
    worst_age = 0;
    for (int s = 0; s < Tiles; s++)
      for (int d = 0; d < Tiles; d++) begin
        if (s == d) continue;
        prime_link(s, d, 0);
        aged_run(s, d, 4'b0100, 4'b0000, 0);
        check(age_max >= AgeLimit, $sformatf(
              "link %0d to %0d: age counter reached only %0d in %0d refused cycles",
              s,
              d,
              age_max,
              AgeLimit + 2
              ));
        if (age_max > worst_age) worst_age = age_max;
        check(run_grants.size() == 1 && run_grants[0] == 2, $sformatf(
              "link %0d to %0d: lane freed in cycle %s, bulk port 2 granted in cycle %0d",
              s,
              d,
              list_text(
                  run_gaps
              ),
              grant_cycle[s*8+Cores+2]
              ));
      end
    $display("net: aged single request on 12 links, highest link age %0d (AGE_LIMIT %0d)",
             worst_age, AgeLimit);
    end_case();
  endtask

  // Three bulk ports wait from the same cycle. Freed lanes go to them in round-robin order
  // after port 0, which was granted last.
  task automatic case_aged_round_robin();
    begin_case("aged_round_robin");
    prime_link(2, 1, 0);
    aged_run(2, 1, 4'b1110, 4'b0000, 0);
    check(run_grants.size() == 3 && run_grants[0] == 1 && run_grants[1] == 2 && run_grants[2] == 3,
          $sformatf(
          "lanes freed in cycles %s went to bulk ports %s, expected 1 2 3",
          list_text(
              run_gaps
          ),
          list_text(
              run_grants
          )
          ));
    $display("net: aged round robin: lanes freed in %s, granted to ports %s", list_text(run_gaps),
             list_text(run_grants));
    end_case();
  endtask

  // Port 2 waits from the start and ages. Port 1, next in round-robin order after port 0,
  // starts waiting 15 cycles later. The aged request goes above the later bulk request.
  task automatic case_aged_older();
    begin_case("aged_older");
    prime_link(3, 0, 0);
    aged_run(3, 0, 4'b0100, 4'b0010, 15);
    check(run_grants.size() == 2 && run_grants[0] == 2 && run_grants[1] == 1, $sformatf(
          "lanes freed in cycles %s went to bulk ports %s, expected the aged port 2 first",
          list_text(
              run_gaps
          ),
          list_text(
              run_grants
          )
          ));
    $display("net: aged request against a later one: lanes freed in %s, granted to ports %s",
             list_text(run_gaps), list_text(run_grants));
    end_case();
  endtask

  task automatic case_random(int seed, int cycles);
    int first_delivered;
    int first_answered;
    begin_case($sformatf("random_seed%0d", seed));
    void'($urandom(seed));
    first_delivered = delivered;
    first_answered = answered;
    worst_bulk_wait = 0;
    worst_held = 0;
    for (int k = 0; k < n_tiles * n_tiles; k++) begin
      link_scalar_seen[k] = 0;
      link_bulk_seen[k]   = 0;
    end
    host_seen = 0;
    reg_seen  = 0;
    random_on = 1'b1;
    wait_cycles(cycles);
    drain("random");
    for (int s = 0; s < n_tiles; s++)
      for (int d = 0; d < n_tiles; d++)
        if (s != d)
          check(link_scalar_seen[s*Tiles+d] != 0 && link_bulk_seen[s*Tiles+d] != 0, $sformatf(
                "link %0d to %0d carried %0d scalar and %0d bulk requests",
                s,
                d,
                link_scalar_seen[s*Tiles+d],
                link_bulk_seen[s*Tiles+d]
                ));
    check(host_seen != 0 && reg_seen != 0, "no host or no register traffic");
    $display(
        "net: random seed %0d: %0d requests delivered, %0d answered, longest bulk wait %0d, deepest response link %0d",
        seed, delivered - first_delivered, answered - first_answered, worst_bulk_wait, worst_held);
    check(delivered - first_delivered > cycles, "random traffic too thin");
    end_case();
  endtask

  // Reset during random traffic, then a scalar, a bulk, a host and a register access in the
  // first cycle after it
  task automatic case_reset();
    int ids[$];
    begin_case("reset_in_traffic");
    random_on = 1'b1;
    wait_cycles(300 + $urandom_range(200));
    random_on = 1'b0;
    first_script = 1'b1;
    first_checked = 1'b0;
    reset_hold = 4;
    wait_cycles(1);
    while (rst_n !== 1'b1) @(negedge clk);
    wait_cycles(1);
    wait_cycles(30);
    check(first_checked, "accesses not presented in the first cycle after reset");
    check(book.size() == 0, $sformatf("%0d first-cycle accesses unanswered", book.size()));
    drain("after reset");
    random_on = 1'b1;
    wait_cycles(2000);
    drain("traffic after reset");
    end_case();
  endtask

  // SEQUENCE
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int p = 0; p < n_ports; p++) begin
      bulk_want[p] = 1'b0;
      grant_cycle[p] = -1;
      port_id[p] = 0;
    end
    req_valid = '0;
    req_dst = '0;
    req = '0;
    reg_req_valid = '0;
    reg_req = '0;
    sys_req_valid = '0;
    sys_req = '0;
    net_credit = '0;
    quad_credit = '0;
    bank_rsp_valid = '0;
    bank_rsp = '0;
    sysreg_req_ready = '0;
    sysreg_rsp_valid = '0;
    sysreg_rsp = '0;
    while (rst_n !== 1'b1) @(negedge clk);
    wait_cycles(2);

    case_idle_bulk();
    case_aged_single();
    case_aged_round_robin();
    case_aged_older();
    for (int s = 1; s <= 3; s++) case_random(s, 3000);
    case_reset();

    $display("net: %0d passed, %0d failed", cases_passed, cases_failed);
    if (cases_failed != 0) begin
      // $fatal ends the run without writing coverage data, so it is written here first and
      // a known failure keeps the cover points of the other cases
      $c("\n#if VM_COVERAGE\n", "Verilated::threadContextp()->coveragep()->write(",
         "Verilated::threadContextp()->coverageFilename());", "\n#endif\n");
      $fatal(1, "net: failures");
    end
    $finish;
  end

  initial begin
    #5_000_000;
    $fatal(1, "net: timeout");
  end

endmodule
