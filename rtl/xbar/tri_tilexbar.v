// Tile crossbar: address mapping, per-bank arbitration and response steering for one tile.
`include "tri_defs.vh"

module tri_tilexbar #(
    parameter integer TILE_ID = 0,
    parameter [31:0] WINDOW_BASE = `TRI_WINDOW_BASE_DEFAULT,
    parameter integer AGE_LIMIT = `TRI_AGE_LIMIT_DEFAULT
) (
    input wire clk,
    input wire rst_n,

    // CORE PORTS
    input wire [`TRI_CORES_PER_TILE-1:0] s_core_req_valid,
    output wire [`TRI_CORES_PER_TILE-1:0] s_core_req_ready,
    input wire [`TRI_CORES_PER_TILE*32-1:0] s_core_req_addr,
    input wire [`TRI_CORES_PER_TILE*`TRI_OP_W-1:0] s_core_req_op,
    input wire [`TRI_CORES_PER_TILE*4-1:0] s_core_req_be,
    input wire [`TRI_CORES_PER_TILE*32-1:0] s_core_req_wdata,
    input wire [`TRI_CORES_PER_TILE-1:0] s_core_req_tag,
    output wire [`TRI_CORES_PER_TILE*2-1:0] s_core_rsp_valid,
    output wire [`TRI_CORES_PER_TILE*64-1:0] s_core_rsp_data,
    output wire [`TRI_CORES_PER_TILE*2-1:0] s_core_rsp_err,

    // BANK PORTS
    output wire [`TRI_BANKS_PER_TILE-1:0] m_bank_req_valid,
    input wire [`TRI_BANKS_PER_TILE-1:0] m_bank_req_ready,
    output wire [`TRI_BANKS_PER_TILE*`TRI_REQ_W-1:0] m_bank_req,
    input wire [`TRI_BANKS_PER_TILE-1:0] m_bank_rsp_valid,
    input wire [`TRI_BANKS_PER_TILE*`TRI_RSP_W-1:0] m_bank_rsp,

    input wire [`TRI_NUM_REGIONS*`TRI_REGION_W-1:0] region_cfg,

    // NETWORK PORTS
    output wire [                    2*`TRI_CORES_PER_TILE-1:0] m_net_req_valid,
    input  wire [                    2*`TRI_CORES_PER_TILE-1:0] m_net_req_ready,
    output wire [                    4*`TRI_CORES_PER_TILE-1:0] m_net_req_dst,
    output wire [         2*`TRI_CORES_PER_TILE*`TRI_REQ_W-1:0] m_net_req,
    input  wire [           `TRI_NUM_TILES*`TRI_LINK_LANES-1:0] s_net_req_valid,
    input  wire [`TRI_NUM_TILES*`TRI_LINK_LANES*`TRI_REQ_W-1:0] s_net_req,
    output wire [                           `TRI_NUM_TILES-1:0] m_net_credit,
    output wire [                      `TRI_BANKS_PER_TILE-1:0] m_net_rsp_valid,
    output wire [           `TRI_BANKS_PER_TILE*`TRI_RSP_W-1:0] m_net_rsp,
    input  wire [           `TRI_NUM_TILES*`TRI_LINK_LANES-1:0] s_net_rsp_valid,
    input  wire [`TRI_NUM_TILES*`TRI_LINK_LANES*`TRI_RSP_W-1:0] s_net_rsp,
    output wire                                                 m_reg_req_valid,
    input  wire                                                 m_reg_req_ready,
    output wire [                               `TRI_REQ_W-1:0] m_reg_req,
    input  wire                                                 s_reg_rsp_valid,
    input  wire [                               `TRI_RSP_W-1:0] s_reg_rsp,
    input  wire [                          `TRI_LINK_LANES-1:0] s_quad_req_valid,
    input  wire [               `TRI_LINK_LANES*`TRI_REQ_W-1:0] s_quad_req,
    output wire [                      `TRI_BANKS_PER_TILE-1:0] m_quad_credit
);

  // SIZES
  localparam integer Cores = `TRI_CORES_PER_TILE;
  localparam integer Harts = `TRI_NUM_HARTS;
  localparam integer Banks = `TRI_BANKS_PER_TILE;
  localparam integer Tiles = `TRI_NUM_TILES;
  localparam integer Lanes = `TRI_LINK_LANES;
  localparam integer ReqW = `TRI_REQ_W;
  localparam integer RspW = `TRI_RSP_W;
  localparam integer Pos = 3;  // two buffered entries and the arriving request
  localparam integer KeyW = 2 + `TRI_BANK_W;
  localparam integer Bulk = 8;  // three link heads, the system node lane, four vector units
  localparam integer BulkQuad = `TRI_NUM_TILES - 1;
  localparam integer LinkDepth = `TRI_LINK_BULK_DEPTH;
  localparam integer QuadDepth = `TRI_QUAD_LANE_DEPTH;

  // DESTINATION KINDS
  localparam [1:0] KindBank = 2'd0;
  localparam [1:0] KindRemote = 2'd1;
  localparam [1:0] KindReg = 2'd2;
  localparam [1:0] KindReserved = 2'd3;

  localparam [1:0] TileId = TILE_ID[1:0];
  localparam [11:0] WindowTop = WINDOW_BASE[31:20];

  genvar h, p, b, c, l, r;

  // SOURCE BUFFERS
  // Every hart of the cluster has a pending buffer here. Local harts fill it
  // from their core port, remote harts from the scalar lanes of their link.
  wire [Harts-1:0] src_in_valid;
  wire [Harts*ReqW-1:0] src_in_req;
  wire [Harts*KeyW-1:0] src_in_key;
  wire [Harts*Pos-1:0] pos_valid;
  wire [Harts*Pos*KeyW-1:0] pos_key;
  wire [Harts*Pos-1:0] pos_eligible;
  wire [Harts*Pos-1:0] pos_follower;
  wire [Harts*Pos-1:0] pos_grant;
  wire [Harts-1:0] src_full;
  wire [Harts-1:0] src_overflow;
  wire [ReqW-1:0] pos_req_array[0:Harts*Pos-1];

  generate
    for (h = 0; h < Harts; h = h + 1) begin : g_src
      if (h / Cores == TILE_ID) begin : g_local
        localparam integer Core = h % Cores;

        wire [11:0] addr_top = s_core_req_addr[Core*32+20+:12];
        wire [`TRI_WINDOW_OFS_W-3:0] word_offset = s_core_req_addr[Core*32+2+:`TRI_WINDOW_OFS_W-2];
        wire is_spm;
        wire is_reg;
        wire is_reserved;
        wire [`TRI_BANK_W-1:0] bank;
        wire [`TRI_ROW_W-1:0] row;
        wire [`TRI_INDEX_W-1:0] index;
        wire region_match;
        wire [1:0] region_index;

        tri_addr_map u_map (
            .word_offset (word_offset),
            .region_cfg  (region_cfg),
            .is_spm      (is_spm),
            .is_reg      (is_reg),
            .is_reserved (is_reserved),
            .bank        (bank),
            .row         (row),
            .index       (index),
            .region_match(region_match),
            .region_index(region_index)
        );

        wire in_window = (addr_top == WindowTop);
        wire [1:0] kind = !in_window || is_reserved ? KindReserved :
                          is_reg ? KindReg :
                          (bank[`TRI_BANK_W-1:`TRI_LOCAL_BANK_W] == TileId) ? KindBank : KindRemote;
        wire key_has_bank = (kind == KindBank) || (kind == KindRemote);

        assign src_in_valid[h] = s_core_req_valid[Core] & s_core_req_ready[Core];
        assign src_in_key[h*KeyW+:KeyW] = {kind, key_has_bank ? bank : {`TRI_BANK_W{1'b0}}};
        assign src_in_req[h*ReqW+:ReqW] = {
          s_core_req_op[Core*`TRI_OP_W+:`TRI_OP_W],
          index,
          s_core_req_be[Core*4+:4],
          s_core_req_wdata[Core*32+:32],
          `TRI_CLS_SCALAR,
          h[`TRI_SRC_W-1:0],
          {(`TRI_TAG_W - 1) {1'b0}},
          s_core_req_tag[Core]
        };

        // the core decodes these itself; only the bank index is needed here
        wire unused_map = &{1'b0, is_spm, row, region_match, region_index};
      end else begin : g_remote
        localparam integer Link = h / Cores;

        wire [Lanes-1:0] lane_hit;
        wire [ ReqW-1:0] lane_req [0:Lanes];

        assign lane_req[0] = {ReqW{1'b0}};
        for (l = 0; l < Lanes; l = l + 1) begin : g_lane
          wire [ReqW-1:0] req = s_net_req[(Link*Lanes+l)*ReqW+:ReqW];
          assign lane_hit[l] = s_net_req_valid[Link*Lanes+l] &&
              (req[`TRI_REQ_CLS_LSB] == `TRI_CLS_SCALAR) &&
              (req[`TRI_REQ_SRC_LSB+:`TRI_SRC_W] == h[`TRI_SRC_W-1:0]);
          assign lane_req[l+1] = lane_req[l] | (lane_hit[l] ? req : {ReqW{1'b0}});
        end

        assign src_in_valid[h] = |lane_hit;
        assign src_in_req[h*ReqW+:ReqW] = lane_req[Lanes];
        assign src_in_key[h*KeyW+:KeyW] = {
          KindBank, lane_req[Lanes][`TRI_REQ_BANK_LSB+:`TRI_BANK_W]
        };
      end

      tri_xbar_srcq #(
          .KEY_W(KeyW)
      ) u_srcq (
          .clk         (clk),
          .rst_n       (rst_n),
          .s_in_valid  (src_in_valid[h]),
          .s_in_req    (src_in_req[h*ReqW+:ReqW]),
          .s_in_key    (src_in_key[h*KeyW+:KeyW]),
          .pos_valid   (pos_valid[h*Pos+:Pos]),
          .pos_req0    (pos_req_array[h*Pos+0]),
          .pos_req1    (pos_req_array[h*Pos+1]),
          .pos_req2    (pos_req_array[h*Pos+2]),
          .pos_key     (pos_key[h*Pos*KeyW+:Pos*KeyW]),
          .pos_eligible(pos_eligible[h*Pos+:Pos]),
          .pos_follower(pos_follower[h*Pos+:Pos]),
          .pos_grant   (pos_grant[h*Pos+:Pos]),
          .full        (src_full[h]),
          .overflow    (src_overflow[h])
      );
    end
  endgenerate

  // CORE READY
  // The buffer is full only if the core broke its two-request limit, so ready
  // is in practice high whenever the tile is out of reset.
  generate
    for (c = 0; c < Cores; c = c + 1) begin : g_ready
      assign s_core_req_ready[c] = rst_n & ~src_full[TILE_ID*Cores+c];
    end
  endgenerate

  // BANK CANDIDATES
  // sel marks, per bank and hart, the one position that bank may take.
  wire [Banks*Harts*Pos-1:0] bank_sel;
  wire [Banks*Harts-1:0] bank_scalar_valid;
  wire [Banks*Harts-1:0] bank_scalar_follower;

  generate
    for (b = 0; b < Banks; b = b + 1) begin : g_cand
      for (h = 0; h < Harts; h = h + 1) begin : g_hart
        for (p = 0; p < Pos; p = p + 1) begin : g_pos
          assign bank_sel[(b*Harts+h)*Pos+p] = pos_eligible[h*Pos+p] &&
              (pos_key[(h*Pos+p)*KeyW+:KeyW] == {KindBank, TileId, b[`TRI_LOCAL_BANK_W-1:0]});
        end
        assign bank_scalar_valid[b*Harts+h] = |bank_sel[(b*Harts+h)*Pos+:Pos];
        assign bank_scalar_follower[b*Harts+h] =
            |(bank_sel[(b*Harts+h)*Pos+:Pos] & pos_follower[h*Pos+:Pos]);
      end
    end
  endgenerate

  // BULK INGRESS FROM LINKS
  // Links are numbered by the other tiles in ascending order.
  localparam integer Links = Tiles - 1;

  wire [Links-1:0] link_head_valid;
  wire [Links*ReqW-1:0] link_head;
  wire [Links-1:0] link_pop;
  wire [Links-1:0] link_overflow;
  wire [Links*4-1:0] link_count;
  reg [Links-1:0] link_credit_reg;

  generate
    for (r = 0; r < Links; r = r + 1) begin : g_link
      localparam integer Src = (r < TILE_ID) ? r : r + 1;
      wire [Lanes-1:0] lane_bulk;

      for (l = 0; l < Lanes; l = l + 1) begin : g_lane
        assign lane_bulk[l] = s_net_req_valid[Src*Lanes+l] &&
            (s_net_req[(Src*Lanes+l)*ReqW+`TRI_REQ_CLS_LSB] == `TRI_CLS_BULK);
      end

      tri_multi_queue #(
          .WIDTH (ReqW),
          .DEPTH (LinkDepth),
          .PTR_W (3),
          .WRITES(Lanes),
          .READS (1)
      ) u_bulk_ingress (
          .clk     (clk),
          .rst_n   (rst_n),
          .s_valid (lane_bulk),
          .s_data  (s_net_req[Src*Lanes*ReqW+:Lanes*ReqW]),
          .m_valid (link_head_valid[r]),
          .m_data  (link_head[r*ReqW+:ReqW]),
          .m_pop   (link_pop[r]),
          .count   (link_count[r*4+:4]),
          .overflow(link_overflow[r])
      );

      assign m_net_credit[Src] = link_credit_reg[r];
    end
  endgenerate

  assign m_net_credit[TILE_ID] = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      link_credit_reg <= {Links{1'b0}};
    end else begin
      link_credit_reg <= link_pop & link_head_valid;
    end
  end

  // SYSTEM NODE LANE BUFFERS
  wire [Banks-1:0] quad_head_valid;
  wire [Banks*ReqW-1:0] quad_head;
  wire [Banks-1:0] quad_pop;
  wire [Banks-1:0] quad_overflow;
  wire [Banks*3-1:0] quad_count;
  reg [Banks-1:0] quad_credit_reg;

  generate
    for (b = 0; b < Banks; b = b + 1) begin : g_quad
      localparam integer Lane = b % Lanes;
      wire [ReqW-1:0] lane_req = s_quad_req[Lane*ReqW+:ReqW];
      wire push = s_quad_req_valid[Lane] && (lane_req[`TRI_REQ_BANK_LSB+2] == b[2]);

      tri_multi_queue #(
          .WIDTH (ReqW),
          .DEPTH (QuadDepth),
          .PTR_W (2),
          .WRITES(1),
          .READS (1)
      ) u_lane_buffer (
          .clk     (clk),
          .rst_n   (rst_n),
          .s_valid (push),
          .s_data  (lane_req),
          .m_valid (quad_head_valid[b]),
          .m_data  (quad_head[b*ReqW+:ReqW]),
          .m_pop   (quad_pop[b]),
          .count   (quad_count[b*3+:3]),
          .overflow(quad_overflow[b])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      quad_credit_reg <= {Banks{1'b0}};
    end else begin
      quad_credit_reg <= quad_pop & quad_head_valid;
    end
  end

  assign m_quad_credit = quad_credit_reg;

  // BANK ARBITERS
  wire [Banks*Harts-1:0] bank_scalar_grant;
  wire [Banks*Bulk-1:0] bank_bulk_grant;
  wire [Banks*Bulk-1:0] bank_bulk_valid;
  wire [Banks-1:0] bank_grant_valid;
  wire [Banks*7-1:0] bank_age;

  generate
    for (b = 0; b < Banks; b = b + 1) begin : g_bank
      // link heads of the three other tiles, in tile order
      for (r = 0; r < Links; r = r + 1) begin : g_link_cand
        assign bank_bulk_valid[b*Bulk+r] = link_head_valid[r] &&
            (link_head[r*ReqW+`TRI_REQ_BANK_LSB+:`TRI_LOCAL_BANK_W] == b[`TRI_LOCAL_BANK_W-1:0]);
      end
      assign bank_bulk_valid[b*Bulk+BulkQuad] = quad_head_valid[b];

      // Local vector units take candidates 4 to 7 once they are built.
      assign bank_bulk_valid[b*Bulk+BulkQuad+1+:Cores] = {Cores{1'b0}};

      wire grant_bulk;
      wire [`TRI_HART_W-1:0] grant_hart;
      wire [2:0] grant_bulk_index;

      tri_xbar_bank_arb #(
          .NUM_SCALAR(Harts),
          .SCALAR_W  (`TRI_HART_W),
          .NUM_BULK  (Bulk),
          .BULK_W    (3),
          .AGE_LIMIT (AGE_LIMIT),
          .AGE_W     (7)
      ) u_arb (
          .clk               (clk),
          .rst_n             (rst_n),
          .bank_ready        (m_bank_req_ready[b]),
          .scalar_valid      (bank_scalar_valid[b*Harts+:Harts]),
          .scalar_follower   (bank_scalar_follower[b*Harts+:Harts]),
          .bulk_valid        (bank_bulk_valid[b*Bulk+:Bulk]),
          .scalar_grant      (bank_scalar_grant[b*Harts+:Harts]),
          .bulk_grant        (bank_bulk_grant[b*Bulk+:Bulk]),
          .grant_valid       (bank_grant_valid[b]),
          .grant_bulk        (grant_bulk),
          .scalar_grant_index(grant_hart),
          .bulk_grant_index  (grant_bulk_index),
          .age               (bank_age[b*7+:7])
      );

      // REQUEST MUX
      wire [Harts*Pos-1:0] bank_sel_slice = bank_sel[b*Harts*Pos+:Harts*Pos];
      wire [5:0] hart_base = {1'b0, grant_hart, 1'b0} + {2'b00, grant_hart};
      wire [Pos-1:0] hart_sel = bank_sel_slice[hart_base+:Pos];
      wire [1:0] grant_pos = {hart_sel[2], hart_sel[1]};  // one-hot to index
      wire unused_sel = hart_sel[0];
      wire [ReqW-1:0] scalar_req = pos_req_array[hart_base+{4'd0, grant_pos}];

      wire [ReqW-1:0] bulk_cand[0:Bulk-1];
      for (r = 0; r < Links; r = r + 1) begin : g_bulk_link
        assign bulk_cand[r] = link_head[r*ReqW+:ReqW];
      end
      assign bulk_cand[BulkQuad] = quad_head[b*ReqW+:ReqW];
      for (r = BulkQuad + 1; r < Bulk; r = r + 1) begin : g_bulk_vector
        assign bulk_cand[r] = {ReqW{1'b0}};
      end

      assign m_bank_req_valid[b] = bank_grant_valid[b];
      assign m_bank_req[b*ReqW+:ReqW] = grant_bulk ? bulk_cand[grant_bulk_index] : scalar_req;

      assign quad_pop[b] = bank_bulk_grant[b*Bulk+BulkQuad];
    end
  endgenerate

  generate
    for (r = 0; r < Links; r = r + 1) begin : g_link_pop
      wire [Banks-1:0] hit;
      for (b = 0; b < Banks; b = b + 1) begin : g_hit
        assign hit[b] = bank_bulk_grant[b*Bulk+r];
      end
      assign link_pop[r] = |hit;
    end
  endgenerate

  // LOCAL CORE ROUTES
  // Each local core can also leave toward a remote tile, the register link or
  // the error responder, always taking its oldest eligible request of that kind.
  wire [Cores*Pos-1:0] net_sel;
  wire [Cores*Pos-1:0] reg_sel;
  wire [Cores*Pos-1:0] rsv_sel;
  wire [Cores-1:0] reg_cand;
  wire [Cores-1:0] reg_grant;
  reg [1:0] reg_ptr_reg;
  reg [Cores-1:0] err_valid_reg;
  reg [Cores-1:0] err_tag_reg;

  generate
    for (c = 0; c < Cores; c = c + 1) begin : g_route
      localparam integer Hart = TILE_ID * Cores + c;
      wire [Pos-1:0] is_net;
      wire [Pos-1:0] is_reg;
      wire [Pos-1:0] is_rsv;

      for (p = 0; p < Pos; p = p + 1) begin : g_pos
        wire [1:0] kind = pos_key[(Hart*Pos+p)*KeyW+`TRI_BANK_W+:2];
        assign is_net[p] = pos_eligible[Hart*Pos+p] && (kind == KindRemote);
        assign is_reg[p] = pos_eligible[Hart*Pos+p] && (kind == KindReg);
        assign is_rsv[p] = pos_eligible[Hart*Pos+p] && (kind == KindReserved);
      end

      assign net_sel[c*Pos+:Pos] = is_net & ~{is_net[1:0], 1'b0} & ~{is_net[0], 2'b00};
      assign reg_sel[c*Pos+:Pos] = is_reg & ~{is_reg[1:0], 1'b0} & ~{is_reg[0], 2'b00};
      assign rsv_sel[c*Pos+:Pos] = is_rsv & ~{is_rsv[1:0], 1'b0} & ~{is_rsv[0], 2'b00};
      assign reg_cand[c] = |is_reg;

      // NETWORK REQUEST
      wire [ReqW-1:0] net_req = (net_sel[c*Pos+0] ? pos_req_array[Hart*Pos+0] : {ReqW{1'b0}}) |
          (net_sel[c*Pos+1] ? pos_req_array[Hart*Pos+1] : {ReqW{1'b0}}) |
          (net_sel[c*Pos+2] ? pos_req_array[Hart*Pos+2] : {ReqW{1'b0}});

      assign m_net_req_valid[c] = |is_net;
      assign m_net_req[c*ReqW+:ReqW] = net_req;
      assign m_net_req_dst[c*2+:2] = net_req[`TRI_REQ_BANK_LSB+`TRI_LOCAL_BANK_W+:2];

      // GRANTS INTO THE BUFFER
      wire [Pos-1:0] bank_take;
      for (p = 0; p < Pos; p = p + 1) begin : g_take
        wire [Banks-1:0] hit;
        for (b = 0; b < Banks; b = b + 1) begin : g_hit
          assign hit[b] = bank_scalar_grant[b*Harts+Hart] & bank_sel[(b*Harts+Hart)*Pos+p];
        end
        assign bank_take[p] = |hit;
      end

      assign pos_grant[Hart*Pos+:Pos] = bank_take |
          (m_net_req_ready[c] ? net_sel[c*Pos+:Pos] : {Pos{1'b0}}) |
          (reg_grant[c] ? reg_sel[c*Pos+:Pos] : {Pos{1'b0}}) | rsv_sel[c*Pos+:Pos];
    end
  endgenerate

  // Remote harts only ever reach a local bank.
  generate
    for (h = 0; h < Harts; h = h + 1) begin : g_remote_grant
      if (h / Cores != TILE_ID) begin : g_remote
        for (p = 0; p < Pos; p = p + 1) begin : g_pos
          wire [Banks-1:0] hit;
          for (b = 0; b < Banks; b = b + 1) begin : g_hit
            assign hit[b] = bank_scalar_grant[b*Harts+h] & bank_sel[(b*Harts+h)*Pos+p];
          end
          assign pos_grant[h*Pos+p] = |hit;
        end
      end
    end
  endgenerate

  // Vector units are not built; their network ports stay idle.
  assign m_net_req_valid[2*Cores-1:Cores] = {Cores{1'b0}};
  assign m_net_req_dst[4*Cores-1:2*Cores] = {2 * Cores{1'b0}};
  assign m_net_req[2*Cores*ReqW-1:Cores*ReqW] = {Cores * ReqW{1'b0}};

  // REGISTER LINK
  reg [Cores-1:0] reg_rr;
  reg reg_found;
  integer i;

  always @* begin
    reg_rr = {Cores{1'b0}};
    reg_found = 1'b0;
    for (i = 0; i < Cores; i = i + 1) begin
      if (!reg_found && reg_cand[reg_ptr_reg+i[1:0]]) begin
        reg_found = 1'b1;
        reg_rr[reg_ptr_reg+i[1:0]] = 1'b1;
      end
    end
  end

  assign reg_grant = m_reg_req_ready ? reg_rr : {Cores{1'b0}};
  assign m_reg_req_valid = reg_found;

  reg [ReqW-1:0] reg_req_mux;
  reg [1:0] reg_chosen;
  integer q;

  always @* begin
    reg_req_mux = {ReqW{1'b0}};
    reg_chosen  = reg_ptr_reg;
    for (i = 0; i < Cores; i = i + 1) begin
      if (reg_rr[i]) begin
        reg_chosen = i[1:0];
        for (q = 0; q < Pos; q = q + 1) begin
          if (reg_sel[i*Pos+q]) begin
            reg_req_mux = pos_req_array[(TILE_ID*Cores+i)*Pos+q];
          end
        end
      end
    end
  end

  assign m_reg_req = reg_req_mux;

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_ptr_reg <= 2'd0;
    end else if (m_reg_req_valid && m_reg_req_ready) begin
      reg_ptr_reg <= reg_chosen + 2'd1;
    end else if (m_reg_req_valid) begin
      // hold the offered request until the link takes it
      reg_ptr_reg <= reg_chosen;
    end
  end

  // ERROR RESPONDER
  // Reserved offsets are trapped by the core; one that gets here still gets
  // exactly one response, with err set, in the next cycle.
  integer e;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= {Cores{1'b0}};
    end else begin
      for (e = 0; e < Cores; e = e + 1) begin
        err_valid_reg[e] <= |rsv_sel[e*Pos+:Pos];
      end
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < Cores; e = e + 1) begin
      err_tag_reg[e] <= |(rsv_sel[e*Pos+:Pos] & {
        pos_req_array[(TILE_ID*Cores+e)*Pos+2][`TRI_REQ_TAG_LSB],
        pos_req_array[(TILE_ID*Cores+e)*Pos+1][`TRI_REQ_TAG_LSB],
        pos_req_array[(TILE_ID*Cores+e)*Pos+0][`TRI_REQ_TAG_LSB]
      });
    end
  end

  // RESPONSE STEERING
  // A response belongs to a local core when its source is a hart of this
  // tile; the hart's slot is the low tag bit.
  wire [Banks-1:0] bank_rsp_local;

  generate
    for (b = 0; b < Banks; b = b + 1) begin : g_bank_rsp
      assign bank_rsp_local[b] =
          (m_bank_rsp[b*RspW+`TRI_RSP_SRC_LSB+`TRI_HART_W+:2] == 2'b00) &&
          (m_bank_rsp[b*RspW+`TRI_RSP_SRC_LSB+2+:2] == TileId);
      assign m_net_rsp_valid[b] = m_bank_rsp_valid[b] & ~bank_rsp_local[b];
      assign m_net_rsp[b*RspW+:RspW] = m_bank_rsp[b*RspW+:RspW];
    end
  endgenerate

  localparam integer RspSources = Banks + Tiles * Lanes + 1;

  tri_xbar_rsp_steer #(
      .TILE_ID(TILE_ID),
      .SOURCES(RspSources)
  ) u_rsp_steer (
      .s_rsp_valid     ({s_reg_rsp_valid, s_net_rsp_valid, m_bank_rsp_valid & bank_rsp_local}),
      .s_rsp           ({s_reg_rsp, s_net_rsp, m_bank_rsp}),
      .err_valid       (err_valid_reg),
      .err_tag         (err_tag_reg),
      .m_core_rsp_valid(s_core_rsp_valid),
      .m_core_rsp_data (s_core_rsp_data),
      .m_core_rsp_err  (s_core_rsp_err)
  );

  // UNUSED
  // Address bits [1:0] are zero on a word port, vector readies wait for the
  // vector units, and the rest is read by the bound checker.
  wire unused_xbar = &{
    1'b0,
    s_core_req_addr[96+:2],
    s_core_req_addr[64+:2],
    s_core_req_addr[32+:2],
    s_core_req_addr[0+:2],
    m_net_req_ready[2*Cores-1:Cores],
    pos_valid,
    src_overflow,
    link_overflow,
    link_count,
    quad_overflow,
    quad_count,
    bank_age
  };

endmodule
