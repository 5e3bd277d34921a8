// Inter-tile network: request and response links between tiles and the system node paths.
`include "tri_defs.vh"

module tri_net #(
    parameter integer TILES = `TRI_NUM_TILES,
    parameter integer AGE_LIMIT = `TRI_AGE_LIMIT_DEFAULT
) (
    input wire clk,
    input wire rst_n,

    // TILE REQUESTS
    input  wire [           TILES*2*`TRI_CORES_PER_TILE-1:0] s_net_req_valid,
    output wire [           TILES*2*`TRI_CORES_PER_TILE-1:0] s_net_req_ready,
    input  wire [           TILES*4*`TRI_CORES_PER_TILE-1:0] s_net_req_dst,
    input  wire [TILES*2*`TRI_CORES_PER_TILE*`TRI_REQ_W-1:0] s_net_req,
    output wire [           TILES*TILES*`TRI_LINK_LANES-1:0] m_net_req_valid,
    output wire [TILES*TILES*`TRI_LINK_LANES*`TRI_REQ_W-1:0] m_net_req,
    input  wire [                           TILES*TILES-1:0] s_net_credit,

    // TILE RESPONSES
    input  wire [             TILES*`TRI_BANKS_PER_TILE-1:0] s_net_rsp_valid,
    input  wire [  TILES*`TRI_BANKS_PER_TILE*`TRI_RSP_W-1:0] s_net_rsp,
    output wire [           TILES*TILES*`TRI_LINK_LANES-1:0] m_net_rsp_valid,
    output wire [TILES*TILES*`TRI_LINK_LANES*`TRI_RSP_W-1:0] m_net_rsp,

    // TILE REGISTER LINKS
    input  wire [           TILES-1:0] s_reg_req_valid,
    output wire [           TILES-1:0] s_reg_req_ready,
    input  wire [TILES*`TRI_REQ_W-1:0] s_reg_req,
    output wire [           TILES-1:0] m_reg_rsp_valid,
    output wire [TILES*`TRI_RSP_W-1:0] m_reg_rsp,

    // TILE QUAD LANES
    output wire [           TILES*`TRI_LINK_LANES-1:0] m_quad_req_valid,
    output wire [TILES*`TRI_LINK_LANES*`TRI_REQ_W-1:0] m_quad_req,
    input  wire [       TILES*`TRI_BANKS_PER_TILE-1:0] s_quad_credit,

    // SYSTEM NODE
    input  wire [               TILES*`TRI_LINK_LANES-1:0] s_sys_req_valid,
    input  wire [    TILES*`TRI_LINK_LANES*`TRI_REQ_W-1:0] s_sys_req,
    output wire [           TILES*`TRI_BANKS_PER_TILE-1:0] m_sys_credit,
    output wire [           TILES*`TRI_BANKS_PER_TILE-1:0] m_sys_rsp_valid,
    output wire [TILES*`TRI_BANKS_PER_TILE*`TRI_RSP_W-1:0] m_sys_rsp,
    output wire [                               TILES-1:0] m_sysreg_req_valid,
    input  wire [                               TILES-1:0] m_sysreg_req_ready,
    output wire [                    TILES*`TRI_REQ_W-1:0] m_sysreg_req,
    input  wire [                               TILES-1:0] s_sysreg_rsp_valid,
    input  wire [                    TILES*`TRI_RSP_W-1:0] s_sysreg_rsp
);

  localparam integer Tiles = TILES;
  localparam integer Cores = `TRI_CORES_PER_TILE;
  localparam integer Ports = 2 * Cores;
  localparam integer Banks = `TRI_BANKS_PER_TILE;
  localparam integer AllBanks = Tiles * Banks;
  localparam integer Lanes = `TRI_LINK_LANES;
  localparam integer ReqW = `TRI_REQ_W;
  localparam integer RspW = `TRI_RSP_W;
  localparam integer EgressBulk = 8;

  genvar t, d, c, b;

  // SIZE CHECK
  // A single tile has no link, and tile numbers are two bits wide in the
  // destination and source fields.
  generate
    if ((TILES < 2) || (TILES > 4)) begin : g_unsupported
      $error("tri_net: TILES must be 2, 3 or 4");
    end
  endgenerate

  // TILE LINKS
  // Link (t, d) carries requests from tile t to tile d and the matching
  // responses back. A link to the tile itself does not exist.
  wire [Tiles*Tiles*Cores-1:0] link_bulk_grant;
  wire [Tiles*Tiles*3-1:0] link_release;  // entries (t, t) are tied off

  generate
    for (t = 0; t < Tiles; t = t + 1) begin : g_src
      for (d = 0; d < Tiles; d = d + 1) begin : g_dst
        if (t == d) begin : g_self
          assign link_bulk_grant[(t*Tiles+d)*Cores+:Cores] = {Cores{1'b0}};
          assign link_release[(t*Tiles+d)*3+:3] = 3'd0;
          wire unused_self = &{1'b0, link_release[(t*Tiles+d)*3+:3]};
          assign m_net_req_valid[(d*Tiles+t)*Lanes+:Lanes] = {Lanes{1'b0}};
          assign m_net_req[(d*Tiles+t)*Lanes*ReqW+:Lanes*ReqW] = {Lanes * ReqW{1'b0}};
          assign m_net_rsp_valid[(t*Tiles+d)*Lanes+:Lanes] = {Lanes{1'b0}};
          assign m_net_rsp[(t*Tiles+d)*Lanes*RspW+:Lanes*RspW] = {Lanes * RspW{1'b0}};
        end else begin : g_link
          wire [3:0] ingress_credit_count;
          wire [3:0] egress_credit_count;
          wire [6:0] age;
          wire bulk_starved;
          wire [3:0] scalar_count;
          wire [3:0] bulk_count;
          wire scalar_overflow;
          wire bulk_overflow;

          // requests t -> d, delivered to tile d at index t*4+l
          tri_net_req_link #(
              .DST_TILE   (d),
              .AGE_LIMIT  (AGE_LIMIT),
              .EGRESS_BULK(EgressBulk)
          ) u_req (
              .clk                 (clk),
              .rst_n               (rst_n),
              .s_req_valid         (s_net_req_valid[t*Ports+:Ports]),
              .s_req_dst           (s_net_req_dst[t*Ports*2+:Ports*2]),
              .s_req               (s_net_req[t*Ports*ReqW+:Ports*ReqW]),
              .bulk_grant          (link_bulk_grant[(t*Tiles+d)*Cores+:Cores]),
              .ingress_credit      (s_net_credit[d*Tiles+t]),
              .egress_release      (link_release[(t*Tiles+d)*3+:3]),
              .m_lane_valid        (m_net_req_valid[(d*Tiles+t)*Lanes+:Lanes]),
              .m_lane_req          (m_net_req[(d*Tiles+t)*Lanes*ReqW+:Lanes*ReqW]),
              .ingress_credit_count(ingress_credit_count),
              .egress_credit_count (egress_credit_count),
              .age                 (age),
              .bulk_starved        (bulk_starved)
          );

          // responses d -> t, delivered to tile t at index d*4+l
          tri_net_rsp_link #(
              .DST_TILE    (t),
              .SCALAR_DEPTH(2 * Cores),
              .BULK_DEPTH  (EgressBulk)
          ) u_rsp (
              .clk            (clk),
              .rst_n          (rst_n),
              .s_rsp_valid    (s_net_rsp_valid[d*Banks+:Banks]),
              .s_rsp          (s_net_rsp[d*Banks*RspW+:Banks*RspW]),
              .m_lane_valid   (m_net_rsp_valid[(t*Tiles+d)*Lanes+:Lanes]),
              .m_lane_rsp     (m_net_rsp[(t*Tiles+d)*Lanes*RspW+:Lanes*RspW]),
              .bulk_release   (link_release[(t*Tiles+d)*3+:3]),
              .scalar_count   (scalar_count),
              .bulk_count     (bulk_count),
              .scalar_overflow(scalar_overflow),
              .bulk_overflow  (bulk_overflow)
          );

          wire unused_link = &{
            1'b0,
            ingress_credit_count,
            egress_credit_count,
            age,
            bulk_starved,
            scalar_count,
            bulk_count,
            scalar_overflow,
            bulk_overflow
          };
        end
      end
    end
  endgenerate

  // REQUEST READY
  // Scalar ports are ready whenever the network is out of reset. A bulk port
  // is ready when the link of its destination gave it a lane.
  generate
    for (t = 0; t < Tiles; t = t + 1) begin : g_ready
      for (c = 0; c < Cores; c = c + 1) begin : g_port
        wire [Tiles-1:0] grant;
        for (d = 0; d < Tiles; d = d + 1) begin : g_dst
          assign grant[d] = link_bulk_grant[(t*Tiles+d)*Cores+c];
        end
        assign s_net_req_ready[t*Ports+c] = rst_n;
        assign s_net_req_ready[t*Ports+Cores+c] = rst_n & (|grant);
      end
    end
  endgenerate

  // SYSTEM NODE PORTS
  // Banks answer the host port and the DMA channels on their own lane.
  wire [AllBanks-1:0] sys_rsp_hit;

  generate
    for (b = 0; b < AllBanks; b = b + 1) begin : g_sys_rsp
      assign sys_rsp_hit[b] = s_net_rsp_valid[b] && s_net_rsp[b*RspW+`TRI_RSP_SRC_LSB+`TRI_SRC_W-1];
    end
  endgenerate

  generate
    for (t = 0; t < Tiles; t = t + 1) begin : g_sys
      tri_net_sys_port u_sys_port (
          .clk         (clk),
          .rst_n       (rst_n),
          .s_quad_valid(s_sys_req_valid[t*Lanes+:Lanes]),
          .s_quad      (s_sys_req[t*Lanes*ReqW+:Lanes*ReqW]),
          .m_quad_valid(m_quad_req_valid[t*Lanes+:Lanes]),
          .m_quad      (m_quad_req[t*Lanes*ReqW+:Lanes*ReqW]),
          .s_credit    (s_quad_credit[t*Banks+:Banks]),
          .m_credit    (m_sys_credit[t*Banks+:Banks]),
          .s_rsp_valid (sys_rsp_hit[t*Banks+:Banks]),
          .s_rsp       (s_net_rsp[t*Banks*RspW+:Banks*RspW]),
          .m_rsp_valid (m_sys_rsp_valid[t*Banks+:Banks]),
          .m_rsp       (m_sys_rsp[t*Banks*RspW+:Banks*RspW])
      );
    end
  endgenerate

  // REGISTER LINKS
  generate
    for (t = 0; t < Tiles; t = t + 1) begin : g_reg
      wire [1:0] occupancy;

      tri_net_reg_link u_reg_link (
          .clk        (clk),
          .rst_n      (rst_n),
          .s_req_valid(s_reg_req_valid[t]),
          .s_req_ready(s_reg_req_ready[t]),
          .s_req      (s_reg_req[t*ReqW+:ReqW]),
          .m_req_valid(m_sysreg_req_valid[t]),
          .m_req_ready(m_sysreg_req_ready[t]),
          .m_req      (m_sysreg_req[t*ReqW+:ReqW]),
          .s_rsp_valid(s_sysreg_rsp_valid[t]),
          .s_rsp      (s_sysreg_rsp[t*RspW+:RspW]),
          .m_rsp_valid(m_reg_rsp_valid[t]),
          .m_rsp      (m_reg_rsp[t*RspW+:RspW]),
          .occupancy  (occupancy)
      );

      wire unused_reg = &{1'b0, occupancy};
    end
  endgenerate

endmodule
