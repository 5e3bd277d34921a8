// Steers bank, network and register responses onto the slot lanes of the tile's cores.
`include "tri_defs.vh"

module tri_xbar_rsp_steer #(
    parameter integer TILE_ID = 0,
    parameter integer SOURCES = 25
) (
    input wire [            SOURCES-1:0] s_rsp_valid,
    input wire [ SOURCES*`TRI_RSP_W-1:0] s_rsp,
    input wire [`TRI_CORES_PER_TILE-1:0] err_valid,    // error responder, one per core
    input wire [`TRI_CORES_PER_TILE-1:0] err_tag,

    output wire [ `TRI_CORES_PER_TILE*2-1:0] m_core_rsp_valid,
    output wire [`TRI_CORES_PER_TILE*64-1:0] m_core_rsp_data,
    output wire [ `TRI_CORES_PER_TILE*2-1:0] m_core_rsp_err
);

  localparam integer Cores = `TRI_CORES_PER_TILE;
  localparam integer RspW = `TRI_RSP_W;
  localparam integer PayloadW = RspW - `TRI_RSP_ERR_LSB;  // error flag and data

  wire [PayloadW-1:0] payload[0:SOURCES-1];

  genvar s, c, l;
  generate
    for (s = 0; s < SOURCES; s = s + 1) begin : g_payload
      assign payload[s] = s_rsp[s*RspW+`TRI_RSP_ERR_LSB+:PayloadW];
    end

    for (c = 0; c < Cores; c = c + 1) begin : g_core
      localparam integer HartNum = TILE_ID * Cores + c;
      localparam [`TRI_SRC_W-1:0] Hart = HartNum[`TRI_SRC_W-1:0];

      for (l = 0; l < 2; l = l + 1) begin : g_slot
        wire [SOURCES-1:0] hit;
        reg [4:0] hit_index;
        integer n;

        for (s = 0; s < SOURCES; s = s + 1) begin : g_hit
          assign hit[s] = s_rsp_valid[s] && (s_rsp[s*RspW+`TRI_RSP_SRC_LSB+:`TRI_SRC_W] == Hart) &&
              (s_rsp[s*RspW+`TRI_RSP_TAG_LSB] == l[0]);
        end

        // at most one source answers a slot in a cycle
        always @* begin
          hit_index = 5'd0;
          for (n = 0; n < SOURCES; n = n + 1) begin
            hit_index = hit_index | (hit[n] ? n[4:0] : 5'd0);
          end
        end

        wire any_hit = |hit;
        wire [PayloadW-1:0] rsp = any_hit ? payload[hit_index] : {PayloadW{1'b0}};
        wire err_hit = err_valid[c] && (err_tag[c] == l[0]);

        assign m_core_rsp_valid[c*2+l] = any_hit | err_hit;
        assign m_core_rsp_data[(c*2+l)*32+:32] = rsp[PayloadW-1:1];
        assign m_core_rsp_err[c*2+l] = rsp[0] | err_hit;
      end
    end
  endgenerate

endmodule
