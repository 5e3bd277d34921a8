// Bound assertions for tri_net and its links: handshakes, credits, queue occupancy and fixed latency.
`include "tri_defs.vh"

module tri_net_checker (
    input logic clk,
    input logic rst_n,

    input logic [31:0] s_net_req_valid,
    input logic [31:0] s_net_req_ready,
    input logic [63:0] s_net_req_dst,
    input logic [32*`TRI_REQ_W-1:0] s_net_req,
    input logic [31:0] s_net_rsp_valid,
    input logic [32*`TRI_RSP_W-1:0] s_net_rsp,
    input logic [15:0] s_sys_req_valid,
    input logic [15:0] m_quad_req_valid,
    input logic [31:0] m_sys_rsp_valid
);

  // cycles since reset, so that $past never looks into reset
  logic [1:0] alive_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) alive_reg <= 2'd0;
    else if (alive_reg != 2'd3) alive_reg <= alive_reg + 2'd1;
  end

  for (genvar t = 0; t < 4; t++) begin : g_tile
    for (genvar c = 0; c < 4; c++) begin : g_port
      a_scalar_ready :
      assert property (@(posedge clk) s_net_req_ready[t*8+c] == rst_n);

      // a vector unit holds a refused bulk request unchanged
      a_bulk_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_net_req_valid[t*8+4+c] && !s_net_req_ready[t*8+4+c] |=> s_net_req_valid[t*8+4+c] &&
          $stable(
          {s_net_req_dst[(t*8+4+c)*2+:2], s_net_req[(t*8+4+c)*`TRI_REQ_W+:`TRI_REQ_W]}
      ));

      a_no_self :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_net_req_valid[t*8+c] |-> s_net_req_dst[(t*8+c)*2+:2] != 2'(t));
    end
  end

  // SYSTEM NODE PATHS
  a_quad_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      alive_reg == 2'd3 |-> m_quad_req_valid == $past(
      s_sys_req_valid, 2
  ));

  logic [31:0] sys_hit;
  for (genvar b = 0; b < 32; b++) begin : g_bank
    assign sys_hit[b] = s_net_rsp_valid[b] & s_net_rsp[b*`TRI_RSP_W+`TRI_RSP_SRC_LSB+5];
  end

  a_sys_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      alive_reg != 2'd0 |-> m_sys_rsp_valid == $past(
      sys_hit
  ));

endmodule

module tri_net_req_link_checker #(
    parameter int AGE_LIMIT = `TRI_AGE_LIMIT_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] lane_valid,
    input logic [3:0] m_lane_valid,
    input logic [3:0] ingress_credit_count,
    input logic [3:0] egress_credit_count,
    input logic [2:0] bulk_count,
    input logic [3:0] credit_avail,
    input logic [2:0] scalar_count,
    input logic [3:0] bulk_valid,
    input logic [3:0] bulk_take,
    input logic [3:0] bulk_limit,
    input logic [6:0] age
);

  localparam int Cores = 4;

  logic [1:0] alive_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) alive_reg <= 2'd0;
    else if (alive_reg != 2'd3) alive_reg <= alive_reg + 2'd1;
  end

  a_ingress_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_credit_count <= 4'(`TRI_LINK_BULK_DEPTH));

  a_egress_credit :
  assert property (@(posedge clk) disable iff (!rst_n) egress_credit_count <= 4'd8);

  a_bulk_credit :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, bulk_count} <= credit_avail);

  a_lane_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      lane_valid
  ) == int'(scalar_count) + int'(bulk_count));

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) alive_reg == 2'd3 |-> m_lane_valid == $past(
      lane_valid, 2
  ));

  a_age_limit :
  assert property (@(posedge clk) disable iff (!rst_n) age <= 7'(AGE_LIMIT));

  // BULK WAITS
  // Counted here from the ports alone, without the link's own arrival order
  logic room;
  logic [15:0] wait_reg[Cores];  // cycles refused, saturating
  logic [4:0] room_refused_reg[Cores];  // cycles refused with a lane and a credit free
  logic [15:0] longest_wait;
  logic longest_taken;

  assign room = bulk_limit != 4'd0;

  always_ff @(posedge clk) begin
    for (int p = 0; p < Cores; p++) begin
      if (!rst_n || !bulk_valid[p] || bulk_take[p]) begin
        wait_reg[p] <= '0;
        room_refused_reg[p] <= '0;
      end else begin
        if (wait_reg[p] != '1) wait_reg[p] <= wait_reg[p] + 16'd1;
        if (room && room_refused_reg[p] != '1) room_refused_reg[p] <= room_refused_reg[p] + 5'd1;
      end
    end
  end

  always_comb begin
    longest_wait = '0;
    for (int p = 0; p < Cores; p++)
    if (bulk_valid[p] && wait_reg[p] > longest_wait) longest_wait = wait_reg[p];
    longest_taken = 1'b0;
    for (int p = 0; p < Cores; p++)
    if (bulk_take[p] && wait_reg[p] == longest_wait) longest_taken = 1'b1;
  end

  // an aged link gives its first free lane to a request that has waited longest
  a_aged_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      age == 7'(AGE_LIMIT) && room |-> longest_taken);

  // Scalar traffic can hold all four lanes for any time, so a bulk wait has no bound in
  // cycles. Counted in cycles with a free lane and a credit, round robin refuses a request
  // at most Cores-1 times between two aged picks, and each aged pick that passes it takes
  // one of the at most Cores-1 requests that arrived earlier.
  for (genvar p = 0; p < Cores; p++) begin : g_wait
    a_bulk_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        bulk_valid[p] && !bulk_take[p] && room |-> room_refused_reg[p] < 5'(Cores * Cores - 1));
  end

endmodule

module tri_net_rsp_link_checker (
    input logic clk,
    input logic rst_n,
    input logic scalar_overflow,
    input logic bulk_overflow,
    input logic [3:0] scalar_count,
    input logic [3:0] bulk_count,
    input logic [3:0] bulk_pop
);

  a_scalar_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !scalar_overflow && scalar_count <= 4'd8);

  a_bulk_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !bulk_overflow && bulk_count <= 4'd8);

  // bulk responses leave only behind every waiting scalar response
  a_scalar_first :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_pop != 4'd0 |-> scalar_count < 4'd4);

endmodule

module tri_net_reg_link_checker (
    input logic clk,
    input logic rst_n,
    input logic s_req_valid,
    input logic s_req_ready,
    input logic m_req_valid,
    input logic m_req_ready,
    input logic [`TRI_REQ_W-1:0] m_req,
    input logic first_valid_reg,
    input logic first_move,
    input logic accept,
    input logic [1:0] out_count_reg
);

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) out_count_reg <= 2'd2);

  // a request is taken only when the first stage is empty or moving on
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !first_valid_reg || first_move);

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && !m_req_ready |=> m_req_valid && $stable(
      m_req
  ));

  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !s_req_ready);

endmodule

bind tri_net tri_net_checker u_tri_net_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_net_req_valid (s_net_req_valid),
    .s_net_req_ready (s_net_req_ready),
    .s_net_req_dst   (s_net_req_dst),
    .s_net_req       (s_net_req),
    .s_net_rsp_valid (s_net_rsp_valid),
    .s_net_rsp       (s_net_rsp),
    .s_sys_req_valid (s_sys_req_valid),
    .m_quad_req_valid(m_quad_req_valid),
    .m_sys_rsp_valid (m_sys_rsp_valid)
);

bind tri_net_req_link tri_net_req_link_checker #(
    .AGE_LIMIT(AGE_LIMIT)
) u_tri_net_req_link_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .lane_valid          (lane_valid),
    .m_lane_valid        (m_lane_valid),
    .ingress_credit_count(ingress_credit_count),
    .egress_credit_count (egress_credit_count),
    .bulk_count          (bulk_count),
    .credit_avail        (credit_avail),
    .scalar_count        (scalar_count),
    .bulk_valid          (bulk_valid),
    .bulk_take           (bulk_take),
    .bulk_limit          (bulk_limit),
    .age                 (age)
);

bind tri_net_rsp_link tri_net_rsp_link_checker u_tri_net_rsp_link_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .scalar_overflow(scalar_overflow),
    .bulk_overflow  (bulk_overflow),
    .scalar_count   (scalar_count),
    .bulk_count     (bulk_count),
    .bulk_pop       (bulk_pop)
);

bind tri_net_reg_link tri_net_reg_link_checker u_tri_net_reg_link_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_req_valid    (s_req_valid),
    .s_req_ready    (s_req_ready),
    .m_req_valid    (m_req_valid),
    .m_req_ready    (m_req_ready),
    .m_req          (m_req),
    .first_valid_reg(first_valid_reg),
    .first_move     (first_move),
    .accept         (accept),
    .out_count_reg  (out_count_reg)
);

// COVER POINTS
module tri_net_cover (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] s_net_req_valid,
    input logic [31:0] s_net_req_ready
);

  c_net_req_stall :
  cover property (@(posedge clk) disable iff (!rst_n) |(s_net_req_valid & ~s_net_req_ready));

endmodule

bind tri_net tri_net_cover u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_net_req_valid(s_net_req_valid),
    .s_net_req_ready(s_net_req_ready)
);

// Bulk requests that waited for a lane until they aged
module tri_net_req_link_cover #(
    parameter int AGE_LIMIT = `TRI_AGE_LIMIT_DEFAULT
) (
    input logic       clk,
    input logic       rst_n,
    input logic [6:0] age,
    input logic [3:0] credit_avail
);

  c_net_bulk_aged :
  cover property (@(posedge clk) disable iff (!rst_n) age >= 7'(AGE_LIMIT));

  c_net_no_credit :
  cover property (@(posedge clk) disable iff (!rst_n) credit_avail == 4'd0);

endmodule

bind tri_net_req_link tri_net_req_link_cover #(
    .AGE_LIMIT(AGE_LIMIT)
) u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .age         (age),
    .credit_avail(credit_avail)
);
