// Tile-to-tile response link: egress buffer per class, scalar responses leave first.
`include "tri_defs.vh"

module tri_net_rsp_link #(
    parameter integer DST_TILE = 1,
    parameter integer SCALAR_DEPTH = 8,
    parameter integer BULK_DEPTH = 8
) (
    input wire clk,
    input wire rst_n,

    // BANK RESPONSES OF THE SOURCE TILE
    input wire [`TRI_BANKS_PER_TILE-1:0] s_rsp_valid,
    input wire [`TRI_BANKS_PER_TILE*`TRI_RSP_W-1:0] s_rsp,

    // DESTINATION TILE LANES
    output reg [`TRI_LINK_LANES-1:0] m_lane_valid,
    output reg [`TRI_LINK_LANES*`TRI_RSP_W-1:0] m_lane_rsp,

    output wire [2:0] bulk_release,

    // OBSERVATION
    output wire [3:0] scalar_count,
    output wire [3:0] bulk_count,
    output wire       scalar_overflow,
    output wire       bulk_overflow
);

  localparam integer Banks = `TRI_BANKS_PER_TILE;
  localparam integer Lanes = `TRI_LINK_LANES;
  localparam integer RspW = `TRI_RSP_W;
  localparam [1:0] DstTile = DST_TILE[1:0];

  // ROUTING
  // Harts (source 0 to 15) and their vector units (16 to 31) sit in tile
  // source[3:2]; sources from 32 up belong to the system node.
  wire [Banks-1:0] scalar_push;
  wire [Banks-1:0] bulk_push;

  genvar b;
  generate
    for (b = 0; b < Banks; b = b + 1) begin : g_route
      wire [`TRI_SRC_W-1:0] src = s_rsp[b*RspW+`TRI_RSP_SRC_LSB+:`TRI_SRC_W];
      wire for_dst = s_rsp_valid[b] && !src[`TRI_SRC_W-1] && (src[3:2] == DstTile);
      assign scalar_push[b] = for_dst && (s_rsp[b*RspW+`TRI_RSP_CLS_LSB] == `TRI_CLS_SCALAR);
      assign bulk_push[b]   = for_dst && (s_rsp[b*RspW+`TRI_RSP_CLS_LSB] == `TRI_CLS_BULK);
      wire unused_src = &{1'b0, src[`TRI_SRC_W-2:4], src[1:0]};
    end
  endgenerate

  // EGRESS QUEUES
  wire [Lanes-1:0] scalar_head_valid;
  wire [Lanes*RspW-1:0] scalar_head;
  wire [Lanes-1:0] bulk_head_valid;
  wire [Lanes*RspW-1:0] bulk_head;
  reg [Lanes-1:0] scalar_pop;
  reg [Lanes-1:0] bulk_pop;

  tri_multi_queue #(
      .WIDTH (RspW),
      .DEPTH (SCALAR_DEPTH),
      .PTR_W (3),
      .WRITES(Banks),
      .READS (Lanes)
  ) u_scalar_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (scalar_push),
      .s_data  (s_rsp),
      .m_valid (scalar_head_valid),
      .m_data  (scalar_head),
      .m_pop   (scalar_pop),
      .count   (scalar_count),
      .overflow(scalar_overflow)
  );

  tri_multi_queue #(
      .WIDTH (RspW),
      .DEPTH (BULK_DEPTH),
      .PTR_W (3),
      .WRITES(Banks),
      .READS (Lanes)
  ) u_bulk_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (bulk_push),
      .s_data  (s_rsp),
      .m_valid (bulk_head_valid),
      .m_data  (bulk_head),
      .m_pop   (bulk_pop),
      .count   (bulk_count),
      .overflow(bulk_overflow)
  );

  // LANES
  reg [2:0] scalar_used;
  reg [2:0] bulk_used;
  reg [1:0] lane;
  integer l;

  always @* begin
    scalar_used = 3'd0;
    for (l = 0; l < Lanes; l = l + 1) begin
      scalar_used = scalar_used + {2'b00, scalar_head_valid[l]};
    end
  end

  always @* begin
    scalar_pop = scalar_head_valid;
    bulk_pop = {Lanes{1'b0}};
    bulk_used = 3'd0;
    lane = 2'd0;
    m_lane_valid = {Lanes{1'b0}};
    m_lane_rsp = {Lanes * RspW{1'b0}};
    for (l = 0; l < Lanes; l = l + 1) begin
      if (scalar_head_valid[l]) begin
        m_lane_valid[l] = 1'b1;
        m_lane_rsp[l*RspW+:RspW] = scalar_head[l*RspW+:RspW];
      end
    end
    for (l = 0; l < Lanes; l = l + 1) begin
      if (({1'b0, l[1:0]} + scalar_used < 3'd4) && bulk_head_valid[l]) begin
        bulk_pop[l] = 1'b1;
        bulk_used = bulk_used + 3'd1;
        lane = l[1:0] + scalar_used[1:0];
        m_lane_valid[lane] = 1'b1;
        m_lane_rsp[lane*RspW+:RspW] = bulk_head[l*RspW+:RspW];
      end
    end
  end

  assign bulk_release = bulk_used;

endmodule
