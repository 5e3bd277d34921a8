// Tile crossbar: per-bank arbitration from registers and response steering for one tile.
`include "tri_defs.vh"

module tri_tilexbar #(
    parameter integer TILES = `TRI_NUM_TILES,
    parameter integer TILE_ID = 0,
    parameter integer AGE_LIMIT = `TRI_AGE_LIMIT_DEFAULT
) (
    input wire clk,
    input wire rst_n,

    // CORE PORTS
    input wire [`TRI_CORES_PER_TILE-1:0] s_core_req_valid,
    output wire [`TRI_CORES_PER_TILE-1:0] s_core_req_ready,
    input wire [`TRI_CORES_PER_TILE*`TRI_OP_W-1:0] s_core_req_op,
    input wire [`TRI_CORES_PER_TILE*4-1:0] s_core_req_be,
    input wire [`TRI_CORES_PER_TILE*32-1:0] s_core_req_wdata,
    input wire [`TRI_CORES_PER_TILE-1:0] s_core_req_tag,
    input wire [`TRI_CORES_PER_TILE-1:0] s_core_req_debug,
    input wire [`TRI_CORES_PER_TILE*`TRI_DEST_W-1:0] s_core_req_dest,
    input wire [`TRI_CORES_PER_TILE*`TRI_INDEX_W-1:0] s_core_req_index,
    output wire [`TRI_CORES_PER_TILE*2-1:0] s_core_rsp_valid,
    output wire [`TRI_CORES_PER_TILE*64-1:0] s_core_rsp_data,
    output wire [`TRI_CORES_PER_TILE*2-1:0] s_core_rsp_err,

    // BANK PORTS
    output wire [`TRI_BANKS_PER_TILE-1:0] m_bank_req_valid,
    input wire [`TRI_BANKS_PER_TILE-1:0] m_bank_req_ready,
    output wire [`TRI_BANKS_PER_TILE*`TRI_REQ_W-1:0] m_bank_req,
    input wire [`TRI_BANKS_PER_TILE-1:0] m_bank_rsp_valid,
    input wire [`TRI_BANKS_PER_TILE*`TRI_RSP_W-1:0] m_bank_rsp,

    // VECTOR LOAD-STORE PORTS
    input wire [`TRI_CORES_PER_TILE-1:0] s_vlsu_req_valid,
    output wire [`TRI_CORES_PER_TILE-1:0] s_vlsu_req_ready,
    input wire [`TRI_CORES_PER_TILE*`TRI_DEST_W-1:0] s_vlsu_req_dest,
    input wire [`TRI_CORES_PER_TILE*`TRI_REQ_W-1:0] s_vlsu_req,
    output wire [`TRI_CORES_PER_TILE*(`TRI_BANKS_PER_TILE+TILES*`TRI_LINK_LANES)-1:0] s_vlsu_rsp_valid,
    output wire [(`TRI_BANKS_PER_TILE+TILES*`TRI_LINK_LANES)*`TRI_RSP_W-1:0] s_vlsu_rsp,

    // NETWORK PORTS
    output wire [           2*`TRI_CORES_PER_TILE-1:0] m_net_req_valid,
    input  wire [           2*`TRI_CORES_PER_TILE-1:0] m_net_req_ready,
    output wire [           4*`TRI_CORES_PER_TILE-1:0] m_net_req_dst,
    output wire [2*`TRI_CORES_PER_TILE*`TRI_REQ_W-1:0] m_net_req,
    input  wire [           TILES*`TRI_LINK_LANES-1:0] s_net_req_valid,
    input  wire [TILES*`TRI_LINK_LANES*`TRI_REQ_W-1:0] s_net_req,
    output wire [                           TILES-1:0] m_net_credit,
    output wire [             `TRI_BANKS_PER_TILE-1:0] m_net_rsp_valid,
    output wire [  `TRI_BANKS_PER_TILE*`TRI_RSP_W-1:0] m_net_rsp,
    input  wire [           TILES*`TRI_LINK_LANES-1:0] s_net_rsp_valid,
    input  wire [TILES*`TRI_LINK_LANES*`TRI_RSP_W-1:0] s_net_rsp,
    output wire                                        m_reg_req_valid,
    input  wire                                        m_reg_req_ready,
    output wire [                      `TRI_REQ_W-1:0] m_reg_req,
    input  wire                                        s_reg_rsp_valid,
    input  wire [                      `TRI_RSP_W-1:0] s_reg_rsp,
    input  wire [                 `TRI_LINK_LANES-1:0] s_quad_req_valid,
    input  wire [      `TRI_LINK_LANES*`TRI_REQ_W-1:0] s_quad_req,
    output wire [             `TRI_BANKS_PER_TILE-1:0] m_quad_credit
);

  // SIZES
  localparam integer Cores = `TRI_CORES_PER_TILE;
  localparam integer Harts = TILES * `TRI_CORES_PER_TILE;
  localparam integer Banks = `TRI_BANKS_PER_TILE;
  localparam integer Tiles = TILES;
  localparam integer Lanes = `TRI_LINK_LANES;
  localparam integer ReqW = `TRI_REQ_W;
  localparam integer RspW = `TRI_RSP_W;
  localparam integer IndexW = `TRI_INDEX_W;
  localparam integer DestW = `TRI_DEST_W;
  localparam integer Bulk = Tiles + Cores;  // link heads, the system node lane, vector units
  localparam integer BulkQuad = Tiles - 1;
  localparam integer LinkDepth = `TRI_LINK_BULK_DEPTH;
  localparam integer QuadDepth = `TRI_QUAD_LANE_DEPTH;
  localparam integer QuadPtrW = $clog2(QuadDepth);
  localparam integer VlsuDepth = 2;
  localparam integer RspLanes = Banks + Tiles * Lanes;

  // Buffered scalar payload: debug marker, op, index, byte enables, data and the slot tag
  localparam integer PayW = 1 + `TRI_OP_W + IndexW + 4 + 32 + 1;
  localparam integer PayTag = 0;
  localparam integer PayData = 1;
  localparam integer PayBe = 33;
  localparam integer PayIndex = 37;
  localparam integer PayOp = 37 + IndexW;
  localparam integer PayDebug = PayOp + `TRI_OP_W;

  localparam [1:0] TileId = TILE_ID[1:0];

  genvar h, b, c, l, r;

  // SIZE CHECK
  // A single tile has no link, and tile numbers are two bits wide in the bank
  // index and the source field.
  generate
    if ((TILES < 2) || (TILES > 4)) begin : g_unsupported_tiles
      $error("tri_tilexbar: TILES must be 2, 3 or 4");
    end
    if ((TILE_ID < 0) || (TILE_ID >= TILES)) begin : g_unsupported_tile_id
      $error("tri_tilexbar: TILE_ID must be below TILES");
    end
  endgenerate

  // PAYLOAD TO WORD REQUEST
  // A scalar tag is the slot, plus the debug marker of a command program's request.
  function automatic [`TRI_TAG_W-1:0] scalar_tag(input debug, input slot);
    begin
      scalar_tag = ({{(`TRI_TAG_W - 1) {1'b0}}, debug} << `TRI_TAG_DEBUG_BIT) |
          {{(`TRI_TAG_W - 1) {1'b0}}, slot};
    end
  endfunction

  function automatic [ReqW-1:0] scalar_request(input [PayW-1:0] pay, input [`TRI_SRC_W-1:0] src);
    begin
      scalar_request = {
        pay[PayOp+:`TRI_OP_W],
        pay[PayIndex+:IndexW],
        pay[PayBe+:4],
        pay[PayData+:32],
        `TRI_CLS_SCALAR,
        src,
        scalar_tag(pay[PayDebug], pay[PayTag])
      };
    end
  endfunction

  // SOURCE BUFFERS
  // Every hart of the cluster has a two-entry buffer here. Local harts fill it
  // from their core's request registers, which already carry the destination
  // mapped in decode, and remote harts from the scalar lanes of their link's
  // ingress register. The bank select is kept one-hot so that an arbiter only
  // reads register bits.
  wire [Harts-1:0] src_in_valid;
  wire [Harts*PayW-1:0] src_in_pay;
  wire [Harts*DestW-1:0] src_in_kind;
  wire [Harts*Banks-1:0] src_in_sel;
  wire [Harts*2-1:0] pos_valid;
  wire [Harts*2-1:0] pos_take;
  wire [PayW-1:0] pos_pay[0:Harts*2-1];
  wire [DestW-1:0] pos_kind[0:Harts*2-1];
  wire [Banks-1:0] pos_sel[0:Harts*2-1];
  wire [Harts-1:0] src_full;
  wire [Harts-1:0] src_overflow;
  wire [Harts*2*(DestW+Banks)-1:0] pos_key;  // destination of each position, for the checker

  generate
    for (h = 0; h < Harts; h = h + 1) begin : g_src
      if (h / Cores == TILE_ID) begin : g_local
        localparam integer Core = h % Cores;

        wire [DestW-1:0] dest = s_core_req_dest[Core*DestW+:DestW];
        wire [IndexW-1:0] index = s_core_req_index[Core*IndexW+:IndexW];
        wire [Banks-1:0] bank_onehot = {{(Banks - 1) {1'b0}}, 1'b1} << index[`TRI_LOCAL_BANK_W-1:0];

        assign src_in_valid[h] = s_core_req_valid[Core] & s_core_req_ready[Core];
        assign src_in_kind[h*DestW+:DestW] = dest;
        assign src_in_sel[h*Banks+:Banks] = (dest == `TRI_DEST_BANK) ? bank_onehot : {Banks{1'b0}};
        assign src_in_pay[h*PayW+:PayW] = {
          s_core_req_debug[Core],
          s_core_req_op[Core*`TRI_OP_W+:`TRI_OP_W],
          index,
          s_core_req_be[Core*4+:4],
          s_core_req_wdata[Core*32+:32],
          s_core_req_tag[Core]
        };
      end else begin : g_remote
        localparam integer Link = h / Cores;

        wire [Lanes-1:0] lane_hit;
        wire [ ReqW-1:0] lane_req [0:Lanes];

        assign lane_req[0] = {ReqW{1'b0}};
        for (l = 0; l < Lanes; l = l + 1) begin : g_lane
          wire [ReqW-1:0] word = s_net_req[(Link*Lanes+l)*ReqW+:ReqW];
          assign lane_hit[l] = s_net_req_valid[Link*Lanes+l] &&
              (word[`TRI_REQ_CLS_LSB] == `TRI_CLS_SCALAR) &&
              (word[`TRI_REQ_SRC_LSB+:`TRI_SRC_W] == h[`TRI_SRC_W-1:0]);
          assign lane_req[l+1] = lane_req[l] | (lane_hit[l] ? word : {ReqW{1'b0}});
        end

        wire [ReqW-1:0] req = lane_req[Lanes];

        assign src_in_valid[h] = |lane_hit;
        assign src_in_kind[h*DestW+:DestW] = `TRI_DEST_BANK;
        assign src_in_sel[h*Banks+:Banks] =
            {{(Banks - 1) {1'b0}}, 1'b1} << req[`TRI_REQ_BANK_LSB+:`TRI_LOCAL_BANK_W];
        assign src_in_pay[h*PayW+:PayW] = {
          req[`TRI_REQ_TAG_LSB+`TRI_TAG_DEBUG_BIT],
          req[`TRI_REQ_OP_LSB+:`TRI_OP_W],
          req[`TRI_REQ_INDEX_LSB+:IndexW],
          req[`TRI_REQ_BE_LSB+:4],
          req[`TRI_REQ_DATA_LSB+:32],
          req[`TRI_REQ_TAG_LSB]
        };

        // The tile bits of the bank were used by the sender, and a scalar tag has only its
        // slot and marker bits.
        wire unused_remote = &{1'b0, req[`TRI_REQ_TAG_LSB+1+:`TRI_REQ_CLS_LSB]};
      end

      tri_xbar_srcq #(
          .PAY_W (PayW),
          .KIND_W(DestW),
          .SEL_W (Banks)
      ) u_srcq (
          .clk      (clk),
          .rst_n    (rst_n),
          .s_in_valid(src_in_valid[h]),
          .s_in_pay (src_in_pay[h*PayW+:PayW]),
          .s_in_kind(src_in_kind[h*DestW+:DestW]),
          .s_in_sel (src_in_sel[h*Banks+:Banks]),
          .pos_valid(pos_valid[h*2+:2]),
          .pos0_pay (pos_pay[h*2]),
          .pos1_pay (pos_pay[h*2+1]),
          .pos0_kind(pos_kind[h*2]),
          .pos1_kind(pos_kind[h*2+1]),
          .pos0_sel (pos_sel[h*2]),
          .pos1_sel (pos_sel[h*2+1]),
          .pos_take (pos_take[h*2+:2]),
          .full     (src_full[h]),
          .overflow (src_overflow[h])
      );

      assign pos_key[h*2*(DestW+Banks)+:2*(DestW+Banks)] = {
        pos_kind[h*2+1], pos_sel[h*2+1], pos_kind[h*2], pos_sel[h*2]
      };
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
  // A hart offers a bank its oldest request to that bank: position 0 when it
  // selects the bank, otherwise position 1. Both selects are zero for a
  // position that is not valid.
  wire [Banks*Harts-1:0] cand0;
  wire [Banks*Harts-1:0] cand1;
  wire [Banks*Harts-1:0] bank_scalar_valid;
  wire [Banks*Harts-1:0] bank_scalar_follower;

  generate
    for (b = 0; b < Banks; b = b + 1) begin : g_cand
      for (h = 0; h < Harts; h = h + 1) begin : g_hart
        wire first = pos_sel[h*2][b];
        wire second = pos_sel[h*2+1][b];
        assign cand0[b*Harts+h] = first;
        assign cand1[b*Harts+h] = second & ~first;
        assign bank_scalar_valid[b*Harts+h] = first | second;
        assign bank_scalar_follower[b*Harts+h] = first & second;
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
  wire [Banks*(QuadPtrW+1)-1:0] quad_count;
  reg [Banks-1:0] quad_credit_reg;

  generate
    for (b = 0; b < Banks; b = b + 1) begin : g_quad
      localparam integer Lane = b % Lanes;
      wire [ReqW-1:0] lane_req = s_quad_req[Lane*ReqW+:ReqW];
      wire push = s_quad_req_valid[Lane] && (lane_req[`TRI_REQ_BANK_LSB+2] == b[2]);

      tri_multi_queue #(
          .WIDTH (ReqW),
          .DEPTH (QuadDepth),
          .PTR_W (QuadPtrW),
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
          .count   (quad_count[b*(QuadPtrW+1)+:QuadPtrW+1]),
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

  // VECTOR LOAD-STORE QUEUES
  // Two entries per unit, so ready comes from the registered count and the
  // unit can issue one request per cycle while the head is granted.
  wire [Cores-1:0] vlsu_head_valid;
  wire [Cores*ReqW-1:0] vlsu_head;
  wire [Cores*DestW-1:0] vlsu_head_dest;
  wire [Cores-1:0] vlsu_pop;
  wire [Cores-1:0] vlsu_overflow;
  wire [Cores*2-1:0] vlsu_count;
  wire [Cores-1:0] vlsu_bank_pop;
  wire [Cores-1:0] vlsu_net_pop;

  generate
    for (c = 0; c < Cores; c = c + 1) begin : g_vlsu
      wire [DestW+ReqW-1:0] head;

      tri_multi_queue #(
          .WIDTH (DestW + ReqW),
          .DEPTH (VlsuDepth),
          .PTR_W (1),
          .WRITES(1),
          .READS (1)
      ) u_vlsu_queue (
          .clk     (clk),
          .rst_n   (rst_n),
          .s_valid (s_vlsu_req_valid[c] & s_vlsu_req_ready[c]),
          .s_data  ({s_vlsu_req_dest[c*DestW+:DestW], s_vlsu_req[c*ReqW+:ReqW]}),
          .m_valid (vlsu_head_valid[c]),
          .m_data  (head),
          .m_pop   (vlsu_pop[c]),
          .count   (vlsu_count[c*2+:2]),
          .overflow(vlsu_overflow[c])
      );

      assign s_vlsu_req_ready[c] = rst_n & (vlsu_count[c*2+:2] != 2'd2);
      assign vlsu_head[c*ReqW+:ReqW] = head[ReqW-1:0];
      assign vlsu_head_dest[c*DestW+:DestW] = head[ReqW+:DestW];

      // NETWORK REQUEST
      wire to_net = vlsu_head_valid[c] && (head[ReqW+:DestW] == `TRI_DEST_REMOTE);
      assign m_net_req_valid[Cores+c] = to_net;
      assign m_net_req[(Cores+c)*ReqW+:ReqW] = head[ReqW-1:0];
      assign m_net_req_dst[(Cores+c)*2+:2] = head[`TRI_REQ_BANK_LSB+`TRI_LOCAL_BANK_W+:2];
      assign vlsu_net_pop[c] = to_net & m_net_req_ready[Cores+c];
      assign vlsu_pop[c] = vlsu_bank_pop[c] | vlsu_net_pop[c];
    end
  endgenerate

  // BANK ARBITERS
  wire [Banks*Harts-1:0] bank_scalar_grant;
  wire [Banks*Bulk-1:0] bank_bulk_grant;
  wire [Banks*Bulk-1:0] bank_bulk_valid;
  wire [Banks-1:0] bank_grant_valid;
  wire [Banks*7-1:0] bank_age;
  wire [Banks*2-1:0] bank_bulk_age;

  generate
    for (b = 0; b < Banks; b = b + 1) begin : g_bank
      // link heads of the other tiles, in tile order
      for (r = 0; r < Links; r = r + 1) begin : g_link_cand
        assign bank_bulk_valid[b*Bulk+r] = link_head_valid[r] &&
            (link_head[r*ReqW+`TRI_REQ_BANK_LSB+:`TRI_LOCAL_BANK_W] == b[`TRI_LOCAL_BANK_W-1:0]);
      end
      assign bank_bulk_valid[b*Bulk+BulkQuad] = quad_head_valid[b];
      for (c = 0; c < Cores; c = c + 1) begin : g_vlsu_cand
        assign bank_bulk_valid[b*Bulk+BulkQuad+1+c] = vlsu_head_valid[c] &&
            (vlsu_head_dest[c*DestW+:DestW] == `TRI_DEST_BANK) &&
            (vlsu_head[c*ReqW+`TRI_REQ_BANK_LSB+:`TRI_LOCAL_BANK_W] == b[`TRI_LOCAL_BANK_W-1:0]);
      end

      tri_xbar_bank_arb #(
          .NUM_SCALAR    (Harts),
          .NUM_BULK      (Bulk),
          .SYS_BULK      (BulkQuad),
          .AGE_LIMIT     (AGE_LIMIT),
          .AGE_W         (7),
          .BULK_AGE_LIMIT(`TRI_BULK_AGE_LIMIT),
          .BULK_AGE_W    (2)
      ) u_arb (
          .clk            (clk),
          .rst_n          (rst_n),
          .bank_ready     (m_bank_req_ready[b]),
          .scalar_valid   (bank_scalar_valid[b*Harts+:Harts]),
          .scalar_follower(bank_scalar_follower[b*Harts+:Harts]),
          .bulk_valid     (bank_bulk_valid[b*Bulk+:Bulk]),
          .scalar_grant   (bank_scalar_grant[b*Harts+:Harts]),
          .bulk_grant     (bank_bulk_grant[b*Bulk+:Bulk]),
          .grant_valid    (bank_grant_valid[b]),
          .age            (bank_age[b*7+:7]),
          .bulk_age       (bank_bulk_age[b*2+:2])
      );

      // REQUEST MUX
      // One-hot AND-OR over the harts and the bulk heads. A hart first picks
      // the position it offers this bank. The bank field of every request here
      // is this bank, a scalar request's source is the granted hart, and every
      // bulk head is of the bulk class, so none of these passes through the
      // multiplexer.
      localparam integer ScalarW = 1 + `TRI_OP_W + `TRI_ROW_W + 4 + 32 + 1;
      localparam integer BulkW = ReqW - `TRI_BANK_W - 1;
      wire [Harts*ScalarW-1:0] scalar_term;
      wire [Bulk*BulkW-1:0] bulk_term;

      for (h = 0; h < Harts; h = h + 1) begin : g_scalar_term
        wire [PayW-1:0] pay = cand0[b*Harts+h] ? pos_pay[h*2] : pos_pay[h*2+1];
        wire [ScalarW-1:0] fields = {
          pay[PayDebug],
          pay[PayOp+:`TRI_OP_W],
          pay[PayIndex+`TRI_BANK_W+:`TRI_ROW_W],
          pay[PayBe+:4],
          pay[PayData+:32],
          pay[PayTag]
        };
        assign scalar_term[h*ScalarW+:ScalarW] =
            bank_scalar_grant[b*Harts+h] ? fields : {ScalarW{1'b0}};
        wire unused_pay = &{1'b0, pay[PayIndex+:`TRI_BANK_W]};
      end

      wire [ReqW-1:0] bulk_cand[0:Bulk-1];
      for (r = 0; r < Links; r = r + 1) begin : g_bulk_link
        assign bulk_cand[r] = link_head[r*ReqW+:ReqW];
      end
      assign bulk_cand[BulkQuad] = quad_head[b*ReqW+:ReqW];
      for (c = 0; c < Cores; c = c + 1) begin : g_bulk_vector
        assign bulk_cand[BulkQuad+1+c] = vlsu_head[c*ReqW+:ReqW];
      end

      for (r = 0; r < Bulk; r = r + 1) begin : g_bulk_term
        wire [ReqW-1:0] cand = bulk_cand[r];
        assign bulk_term[r*BulkW+:BulkW] = bank_bulk_grant[b*Bulk+r] ? {
          cand[ReqW-1:`TRI_REQ_BANK_LSB+`TRI_BANK_W],
          cand[`TRI_REQ_BANK_LSB-1:`TRI_REQ_CLS_LSB+1],
          cand[`TRI_REQ_CLS_LSB-1:0]
        } : {BulkW{1'b0}};
        wire unused_cand = &{1'b0, cand[`TRI_REQ_BANK_LSB+:`TRI_BANK_W], cand[`TRI_REQ_CLS_LSB]};
      end

      // balanced OR of each bit over all terms
      wire [ScalarW-1:0] scalar_granted;
      wire [BulkW-1:0] bulk_granted;
      for (l = 0; l < ScalarW; l = l + 1) begin : g_scalar_bit
        wire [Harts-1:0] column;
        for (r = 0; r < Harts; r = r + 1) begin : g_term
          assign column[r] = scalar_term[r*ScalarW+l];
        end
        assign scalar_granted[l] = |column;
      end
      for (l = 0; l < BulkW; l = l + 1) begin : g_bulk_bit
        wire [Bulk-1:0] column;
        for (r = 0; r < Bulk; r = r + 1) begin : g_term
          assign column[r] = bulk_term[r*BulkW+l];
        end
        assign bulk_granted[l] = |column;
      end

      // source of a scalar grant, encoded from the one-hot grant
      reg [`TRI_HART_W-1:0] grant_hart;
      integer g;
      always @* begin
        grant_hart = {`TRI_HART_W{1'b0}};
        for (g = 0; g < Harts; g = g + 1) begin
          grant_hart = grant_hart | (bank_scalar_grant[b*Harts+g] ? g[`TRI_HART_W-1:0] :
              {`TRI_HART_W{1'b0}});
        end
      end

      wire [`TRI_SRC_W-1:0] scalar_src = {{(`TRI_SRC_W - `TRI_HART_W) {1'b0}}, grant_hart};
      wire [ReqW-1:0] scalar_req = {
        scalar_granted[ScalarW-2-:`TRI_OP_W],
        scalar_granted[37+:`TRI_ROW_W],
        TileId,
        b[`TRI_LOCAL_BANK_W-1:0],
        scalar_granted[1+:36],
        `TRI_CLS_SCALAR,
        scalar_src,
        scalar_tag(scalar_granted[ScalarW-1], scalar_granted[0])
      };
      wire [ReqW-1:0] bulk_req = {
        bulk_granted[BulkW-1:`TRI_REQ_BANK_LSB-1],
        TileId,
        b[`TRI_LOCAL_BANK_W-1:0],
        bulk_granted[`TRI_REQ_BANK_LSB-2:`TRI_REQ_CLS_LSB],
        `TRI_CLS_BULK,
        bulk_granted[`TRI_REQ_CLS_LSB-1:0]
      };
      wire any_bulk = |bank_bulk_grant[b*Bulk+:Bulk];

      assign m_bank_req_valid[b] = bank_grant_valid[b];
      assign m_bank_req[b*ReqW+:ReqW] = any_bulk ? bulk_req : scalar_req;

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

    for (c = 0; c < Cores; c = c + 1) begin : g_vlsu_pop
      wire [Banks-1:0] hit;
      for (b = 0; b < Banks; b = b + 1) begin : g_hit
        assign hit[b] = bank_bulk_grant[b*Bulk+BulkQuad+1+c];
      end
      assign vlsu_bank_pop[c] = |hit;
    end
  endgenerate

  // POSITIONS TAKEN BY BANKS
  wire [Harts*2-1:0] bank_take;

  generate
    for (h = 0; h < Harts; h = h + 1) begin : g_bank_take
      wire [Banks-1:0] hit0;
      wire [Banks-1:0] hit1;
      for (b = 0; b < Banks; b = b + 1) begin : g_hit
        assign hit0[b] = bank_scalar_grant[b*Harts+h] & cand0[b*Harts+h];
        assign hit1[b] = bank_scalar_grant[b*Harts+h] & cand1[b*Harts+h];
      end
      assign bank_take[h*2]   = |hit0;
      assign bank_take[h*2+1] = |hit1;
    end
  endgenerate

  // LOCAL CORE ROUTES
  // A local core can also leave toward a remote tile, the register link or
  // the error responder, always with its older request of that kind first.
  wire [Cores*2-1:0] net_sel;
  wire [Cores*2-1:0] reg_sel;
  wire [Cores*2-1:0] rsv_sel;
  wire [Cores-1:0] reg_cand;
  wire [Cores-1:0] reg_grant;
  wire [ReqW-1:0] reg_cand_req[0:Cores-1];
  reg [1:0] reg_ptr_reg;
  reg [Cores-1:0] err_valid_reg;
  reg [Cores-1:0] err_tag_reg;

  generate
    for (c = 0; c < Cores; c = c + 1) begin : g_route
      localparam integer Hart = TILE_ID * Cores + c;
      wire [1:0] is_net;
      wire [1:0] is_reg;
      wire [1:0] is_rsv;

      for (l = 0; l < 2; l = l + 1) begin : g_pos
        wire [DestW-1:0] kind = pos_kind[Hart*2+l];
        assign is_net[l] = pos_valid[Hart*2+l] && (kind == `TRI_DEST_REMOTE);
        assign is_reg[l] = pos_valid[Hart*2+l] && (kind == `TRI_DEST_REG);
        assign is_rsv[l] = pos_valid[Hart*2+l] && (kind == `TRI_DEST_FAULT);
      end

      assign net_sel[c*2+:2] = {is_net[1] & ~is_net[0], is_net[0]};
      assign reg_sel[c*2+:2] = {is_reg[1] & ~is_reg[0], is_reg[0]};
      assign rsv_sel[c*2+:2] = {is_rsv[1] & ~is_rsv[0], is_rsv[0]};
      assign reg_cand[c] = |is_reg;

      // NETWORK REQUEST
      wire [PayW-1:0] net_pay = (net_sel[c*2] ? pos_pay[Hart*2] : {PayW{1'b0}}) |
          (net_sel[c*2+1] ? pos_pay[Hart*2+1] : {PayW{1'b0}});
      wire [ReqW-1:0] net_req = scalar_request(net_pay, Hart[`TRI_SRC_W-1:0]);

      assign m_net_req_valid[c] = |is_net;
      assign m_net_req[c*ReqW+:ReqW] = net_req;
      assign m_net_req_dst[c*2+:2] = net_req[`TRI_REQ_BANK_LSB+`TRI_LOCAL_BANK_W+:2];

      wire [PayW-1:0] reg_pay = (reg_sel[c*2] ? pos_pay[Hart*2] : {PayW{1'b0}}) |
          (reg_sel[c*2+1] ? pos_pay[Hart*2+1] : {PayW{1'b0}});
      assign reg_cand_req[c] = scalar_request(reg_pay, Hart[`TRI_SRC_W-1:0]);

      assign pos_take[Hart*2+:2] = bank_take[Hart*2+:2] |
          (m_net_req_ready[c] ? net_sel[c*2+:2] : 2'b00) |
          (reg_grant[c] ? reg_sel[c*2+:2] : 2'b00) | rsv_sel[c*2+:2];
    end
  endgenerate

  // Remote harts only ever reach a local bank.
  generate
    for (h = 0; h < Harts; h = h + 1) begin : g_remote_take
      if (h / Cores != TILE_ID) begin : g_remote
        assign pos_take[h*2+:2] = bank_take[h*2+:2];
        wire unused_kind = &{1'b0, pos_kind[h*2], pos_kind[h*2+1]};
      end
    end
  endgenerate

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

  always @* begin
    reg_req_mux = {ReqW{1'b0}};
    reg_chosen  = reg_ptr_reg;
    for (i = 0; i < Cores; i = i + 1) begin
      if (reg_rr[i]) begin
        reg_chosen  = i[1:0];
        reg_req_mux = reg_cand_req[i];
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
        err_valid_reg[e] <= |rsv_sel[e*2+:2];
      end
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < Cores; e = e + 1) begin
      err_tag_reg[e] <= (rsv_sel[e*2] & pos_pay[(TILE_ID*Cores+e)*2][PayTag]) |
          (rsv_sel[e*2+1] & pos_pay[(TILE_ID*Cores+e)*2+1][PayTag]);
    end
  end

  // RESPONSE STEERING
  // A bank response stays in the tile when its source is a hart or a vector
  // unit of this tile; a hart's slot is the low tag bit.
  wire [Banks-1:0] bank_rsp_hart;
  wire [Banks-1:0] bank_rsp_vlsu;

  generate
    for (b = 0; b < Banks; b = b + 1) begin : g_bank_rsp
      wire [`TRI_SRC_W-1:0] src = m_bank_rsp[b*RspW+`TRI_RSP_SRC_LSB+:`TRI_SRC_W];
      assign bank_rsp_hart[b] = (src[`TRI_SRC_W-1:`TRI_HART_W] == 2'b00) && (src[3:2] == TileId);
      assign bank_rsp_vlsu[b] = (src[`TRI_SRC_W-1:`TRI_HART_W] == 2'b01) && (src[3:2] == TileId);
      assign m_net_rsp_valid[b] = m_bank_rsp_valid[b] & ~bank_rsp_hart[b] & ~bank_rsp_vlsu[b];
      assign m_net_rsp[b*RspW+:RspW] = m_bank_rsp[b*RspW+:RspW];
      wire unused_core_bits = &{1'b0, src[1:0]};
    end
  endgenerate

  // VECTOR RESPONSES
  // Each unit sees every local bank response and every network response lane,
  // with a valid bit of its own; it can take several in one cycle.
  wire [RspLanes-1:0] rsp_lane_valid = {s_net_rsp_valid, m_bank_rsp_valid & bank_rsp_vlsu};
  wire [RspLanes*RspW-1:0] rsp_lane = {s_net_rsp, m_bank_rsp};

  assign s_vlsu_rsp = rsp_lane;

  generate
    for (c = 0; c < Cores; c = c + 1) begin : g_vlsu_rsp
      localparam integer UnitNum = `TRI_NUM_HARTS + TILE_ID * Cores + c;
      localparam [`TRI_SRC_W-1:0] Unit = UnitNum[`TRI_SRC_W-1:0];
      for (l = 0; l < RspLanes; l = l + 1) begin : g_lane
        assign s_vlsu_rsp_valid[c*RspLanes+l] = rsp_lane_valid[l] &&
            (rsp_lane[l*RspW+`TRI_RSP_SRC_LSB+:`TRI_SRC_W] == Unit);
      end
    end
  endgenerate

  localparam integer RspSources = Banks + Tiles * Lanes + 1;

  tri_xbar_rsp_steer #(
      .TILE_ID(TILE_ID),
      .SOURCES(RspSources)
  ) u_rsp_steer (
      .s_rsp_valid     ({s_reg_rsp_valid, s_net_rsp_valid, m_bank_rsp_valid & bank_rsp_hart}),
      .s_rsp           ({s_reg_rsp, s_net_rsp, m_bank_rsp}),
      .err_valid       (err_valid_reg),
      .err_tag         (err_tag_reg),
      .m_core_rsp_valid(s_core_rsp_valid),
      .m_core_rsp_data (s_core_rsp_data),
      .m_core_rsp_err  (s_core_rsp_err)
  );

  // UNUSED
  // Read by the bound checker.
  wire unused_xbar = &{
    1'b0,
    pos_key,
    src_overflow,
    link_overflow,
    link_count,
    quad_overflow,
    quad_count,
    vlsu_overflow,
    bank_age,
    bank_bulk_age
  };

endmodule
