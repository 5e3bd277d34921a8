// Tile-to-tile request link: lane allocation, bulk credits and two register stages.
`include "tri_defs.vh"

module tri_net_req_link #(
    parameter integer DST_TILE = 1,
    parameter integer AGE_LIMIT = `TRI_AGE_LIMIT_DEFAULT,
    parameter integer EGRESS_BULK = 8
) (
    input wire clk,
    input wire rst_n,

    // SOURCE TILE PORTS
    input  wire [           2*`TRI_CORES_PER_TILE-1:0] s_req_valid,
    input  wire [           4*`TRI_CORES_PER_TILE-1:0] s_req_dst,
    input  wire [2*`TRI_CORES_PER_TILE*`TRI_REQ_W-1:0] s_req,
    output wire [             `TRI_CORES_PER_TILE-1:0] bulk_grant,

    // CREDIT RETURN
    input wire       ingress_credit,  // one bulk ingress entry freed at the destination
    input wire [2:0] egress_release,  // bulk responses that left the reverse link

    // DESTINATION TILE LANES
    output wire [`TRI_LINK_LANES-1:0] m_lane_valid,
    output wire [`TRI_LINK_LANES*`TRI_REQ_W-1:0] m_lane_req,

    // OBSERVATION
    output wire [3:0] ingress_credit_count,
    output wire [3:0] egress_credit_count,
    output wire [6:0] age,
    output wire       bulk_starved
);

  localparam integer Cores = `TRI_CORES_PER_TILE;
  localparam integer Lanes = `TRI_LINK_LANES;
  localparam integer ReqW = `TRI_REQ_W;
  localparam [1:0] DstTile = DST_TILE[1:0];

  // CANDIDATES
  wire [Cores-1:0] scalar_valid;
  wire [Cores-1:0] bulk_valid;

  genvar c;
  generate
    for (c = 0; c < Cores; c = c + 1) begin : g_cand
      assign scalar_valid[c] = s_req_valid[c] && (s_req_dst[c*2+:2] == DstTile);
      assign bulk_valid[c]   = s_req_valid[Cores+c] && (s_req_dst[(Cores+c)*2+:2] == DstTile);
    end
  endgenerate

  // CREDITS
  reg [3:0] ingress_credit_reg;
  reg [3:0] egress_credit_reg;
  reg ingress_return_reg;
  reg [2:0] egress_return_reg;

  wire [3:0] credit_avail = (ingress_credit_reg < egress_credit_reg) ? ingress_credit_reg :
      egress_credit_reg;

  // LANE ALLOCATION
  // Scalar requests take lanes in core order and always fit, since a tile
  // has four cores and a link four lanes. Bulk requests fill the rest in
  // round-robin order, one credit each. Once the link has aged, the bulk pick
  // starts from the port that has waited longest instead of the pointer.
  reg [2:0] scalar_count;
  reg [1:0] scalar_lane[0:Cores-1];
  integer i;

  always @* begin
    scalar_count = 3'd0;
    for (i = 0; i < Cores; i = i + 1) begin
      scalar_lane[i] = scalar_count[1:0];
      scalar_count   = scalar_count + {2'b00, scalar_valid[i]};
    end
  end

  reg [1:0] bulk_ptr_reg;
  reg [6:0] age_reg;
  reg [1:0] oldest_port;
  wire aged = (age_reg == AGE_LIMIT[6:0]);
  wire [1:0] bulk_start = aged ? oldest_port : bulk_ptr_reg;
  reg [Cores-1:0] bulk_take;
  reg [2:0] bulk_count;
  reg [1:0] bulk_lane[0:Cores-1];
  reg [1:0] bulk_port;
  wire [3:0] lanes_free = 4'd4 - {1'b0, scalar_count};
  wire [3:0] bulk_limit = (credit_avail < lanes_free) ? credit_avail : lanes_free;
  integer j;

  always @* begin
    bulk_take  = {Cores{1'b0}};
    bulk_count = 3'd0;
    for (j = 0; j < Cores; j = j + 1) begin
      bulk_lane[j] = 2'd0;
    end
    for (j = 0; j < Cores; j = j + 1) begin
      bulk_port = bulk_start + j[1:0];
      if (bulk_valid[bulk_port] && ({1'b0, bulk_count} < bulk_limit)) begin
        bulk_take[bulk_port] = 1'b1;
        bulk_lane[bulk_port] = scalar_count[1:0] + bulk_count[1:0];
        bulk_count = bulk_count + 3'd1;
      end
    end
  end

  assign bulk_grant = bulk_take;

  // the port after the last one taken starts the next round
  reg [1:0] bulk_ptr_next;

  always @* begin
    bulk_ptr_next = bulk_ptr_reg;
    for (j = 0; j < Cores; j = j + 1) begin
      if (bulk_take[bulk_start+j[1:0]]) begin
        bulk_ptr_next = bulk_start + j[1:0] + 2'd1;
      end
    end
  end

  // BULK ARRIVAL ORDER
  // older_reg[i*Cores+j] is set when port i has waited longer than port j. A
  // refused bulk request is held, so a port that waits is still presenting
  // the same request. Ports that start waiting in the same cycle are ranked in
  // round-robin order from the pointer of that cycle.
  reg [Cores-1:0] waiting_reg;
  reg [Cores*Cores-1:0] older_reg;
  reg [Cores*Cores-1:0] older_next;
  reg [Cores-1:0] oldest;
  reg [1:0] distance_m;
  reg [1:0] distance_n;
  integer m;
  integer n;

  always @* begin
    for (m = 0; m < Cores; m = m + 1) begin
      for (n = 0; n < Cores; n = n + 1) begin
        distance_m = m[1:0] - bulk_ptr_reg;
        distance_n = n[1:0] - bulk_ptr_reg;
        if (waiting_reg[m] && waiting_reg[n]) begin
          older_next[m*Cores+n] = older_reg[m*Cores+n];
        end else if (waiting_reg[m] || waiting_reg[n]) begin
          older_next[m*Cores+n] = waiting_reg[m];
        end else begin
          older_next[m*Cores+n] = distance_m < distance_n;
        end
      end
    end
  end

  // the aged pick needs only registers, since an aged port was already waiting
  always @* begin
    for (m = 0; m < Cores; m = m + 1) begin
      oldest[m] = waiting_reg[m];
      for (n = 0; n < Cores; n = n + 1) begin
        if ((n != m) && waiting_reg[n] && !older_reg[m*Cores+n]) begin
          oldest[m] = 1'b0;
        end
      end
    end
    oldest_port = 2'd0;
    for (m = 0; m < Cores; m = m + 1) begin
      if (oldest[m]) begin
        oldest_port = m[1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg <= {Cores{1'b0}};
      older_reg   <= {Cores * Cores{1'b0}};
    end else begin
      waiting_reg <= bulk_valid & ~bulk_take;
      older_reg   <= older_next;
    end
  end

  // LANE MUX
  reg [Lanes-1:0] lane_valid;
  reg [Lanes*ReqW-1:0] lane_req;
  integer l;
  integer k;

  always @* begin
    lane_valid = {Lanes{1'b0}};
    lane_req   = {Lanes * ReqW{1'b0}};
    for (l = 0; l < Lanes; l = l + 1) begin
      for (k = 0; k < Cores; k = k + 1) begin
        if (scalar_valid[k] && (scalar_lane[k] == l[1:0])) begin
          lane_valid[l] = 1'b1;
          lane_req[l*ReqW+:ReqW] = lane_req[l*ReqW+:ReqW] | s_req[k*ReqW+:ReqW];
        end
        if (bulk_take[k] && (bulk_lane[k] == l[1:0])) begin
          lane_valid[l] = 1'b1;
          lane_req[l*ReqW+:ReqW] = lane_req[l*ReqW+:ReqW] | s_req[(Cores+k)*ReqW+:ReqW];
        end
      end
    end
  end

  // AGING
  // The age counts cycles in which bulk had a credit but found no lane, and
  // stops at AGE_LIMIT. Cycles without a credit are not counted, since the
  // destination bank, not the link, holds bulk back then.
  wire bulk_pending = |bulk_valid;
  wire bulk_sent = |bulk_take;

  assign bulk_starved = bulk_pending & ~bulk_sent & (credit_avail != 4'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      age_reg <= 7'd0;
    end else if (bulk_sent || !bulk_pending) begin
      age_reg <= 7'd0;
    end else if (bulk_starved && (age_reg < AGE_LIMIT[6:0])) begin
      age_reg <= age_reg + 7'd1;
    end
  end

  assign age = age_reg;

  // STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      bulk_ptr_reg <= 2'd0;
      ingress_credit_reg <= `TRI_LINK_BULK_DEPTH;
      egress_credit_reg <= EGRESS_BULK[3:0];
      ingress_return_reg <= 1'b0;
      egress_return_reg <= 3'd0;
    end else begin
      bulk_ptr_reg <= bulk_ptr_next;
      ingress_return_reg <= ingress_credit;
      egress_return_reg <= egress_release;
      ingress_credit_reg <= ingress_credit_reg + {3'd0, ingress_return_reg} - {1'b0, bulk_count};
      egress_credit_reg <= egress_credit_reg + {1'b0, egress_return_reg} - {1'b0, bulk_count};
    end
  end

  assign ingress_credit_count = ingress_credit_reg;
  assign egress_credit_count  = egress_credit_reg;

  // PIPELINE
  reg [Lanes-1:0] source_valid_reg;
  reg [Lanes*ReqW-1:0] source_req_reg;
  reg [Lanes-1:0] ingress_valid_reg;
  reg [Lanes*ReqW-1:0] ingress_req_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      source_valid_reg  <= {Lanes{1'b0}};
      ingress_valid_reg <= {Lanes{1'b0}};
    end else begin
      source_valid_reg  <= lane_valid;
      ingress_valid_reg <= source_valid_reg;
    end
  end

  always @(posedge clk) begin
    source_req_reg  <= lane_req;
    ingress_req_reg <= source_req_reg;
  end

  assign m_lane_valid = ingress_valid_reg;
  assign m_lane_req   = ingress_req_reg;

endmodule
