// Bound assertions for tri_tilexbar: handshakes, buffer occupancy, grants, response slots and order.
`include "tri_defs.vh"

module tri_tilexbar_checker #(
    parameter int TILE_ID      = 0,
    parameter int AGE_LIMIT    = `TRI_AGE_LIMIT_DEFAULT,
    parameter int QUAD_COUNT_W = $clog2(`TRI_QUAD_LANE_DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic [  3:0] s_core_req_valid,
    input logic [  3:0] s_core_req_ready,
    input logic [  7:0] s_core_req_dest,
    input logic [ 67:0] s_core_req_index,
    input logic [ 15:0] s_core_req_op,
    input logic [ 15:0] s_core_req_be,
    input logic [127:0] s_core_req_wdata,
    input logic [  3:0] s_core_req_tag,
    input logic [  7:0] s_core_rsp_valid,

    input logic [7:0] m_bank_req_valid,
    input logic [7:0] m_bank_req_ready,
    input logic [8*`TRI_REQ_W-1:0] m_bank_req,
    input logic [7:0] m_bank_rsp_valid,
    input logic [8*`TRI_RSP_W-1:0] m_bank_rsp,

    input logic [7:0] m_net_req_valid,
    input logic [7:0] m_net_req_ready,
    input logic [15:0] s_net_rsp_valid,
    input logic [16*`TRI_RSP_W-1:0] s_net_rsp,
    input logic [7:0] m_net_rsp_valid,
    input logic m_reg_req_valid,
    input logic m_reg_req_ready,
    input logic [`TRI_REQ_W-1:0] m_reg_req,
    input logic s_reg_rsp_valid,
    input logic [`TRI_RSP_W-1:0] s_reg_rsp,

    input logic [31:0] pos_valid,
    input logic [32*10-1:0] pos_key,
    input logic [31:0] pos_take,
    input logic [3:0] s_vlsu_req_valid,
    input logic [3:0] s_vlsu_req_ready,
    input logic [7:0] s_vlsu_req_dest,
    input logic [4*`TRI_REQ_W-1:0] s_vlsu_req,
    input logic [3:0] s_quad_req_valid,
    input logic [4*`TRI_REQ_W-1:0] s_quad_req,
    input logic [3:0] vlsu_overflow,
    input logic [15:0] src_overflow,
    input logic [2:0] link_overflow,
    input logic [11:0] link_count,
    input logic [7:0] quad_overflow,
    input logic [8*QUAD_COUNT_W-1:0] quad_count,
    input logic [55:0] bank_age,
    input logic [15:0] bank_bulk_age,
    input logic [3:0] err_valid_reg,
    input logic [3:0] err_tag_reg
);

  localparam int ReqW = `TRI_REQ_W;
  localparam int RspW = `TRI_RSP_W;
  localparam int KeyW = 10;

  // CORE PORTS
  for (genvar c = 0; c < 4; c++) begin : g_core
    // the core holds a refused request unchanged
    a_core_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_core_req_valid[c] && !s_core_req_ready[c] |=> s_core_req_valid[c] &&
        $stable(
        {s_core_req_dest[c*2+:2], s_core_req_index[c*17+:17], s_core_req_op[c*4+:4],
                 s_core_req_be[c*4+:4], s_core_req_wdata[c*32+:32], s_core_req_tag[c]}
    ));

    a_core_reset_ready :
    assert property (@(posedge clk) !rst_n |-> !s_core_req_ready[c]);

    // a core never has more requests than its source queue has positions
    a_core_ready :
    assert property (@(posedge clk) disable iff (!rst_n) s_core_req_valid[c] |-> s_core_req_ready[c]);

    // scalar requests to other tiles are never held back
    a_net_scalar_ready :
    assert property (@(posedge clk) disable iff (!rst_n) m_net_req_valid[c] |-> m_net_req_ready[c]);

    // every slot lane takes at most one response per cycle
    for (genvar l = 0; l < 2; l++) begin : g_slot
      logic [5:0] hart;
      int hits;
      assign hart = 6'(TILE_ID * 4 + c);
      always_comb begin
        hits = 0;
        for (int b = 0; b < 8; b++)
        if (m_bank_rsp_valid[b] && m_bank_rsp[b*RspW+`TRI_RSP_SRC_LSB+:6] == hart &&
              m_bank_rsp[b*RspW+`TRI_RSP_TAG_LSB] == l[0])
          hits++;
        for (int k = 0; k < 16; k++)
        if (s_net_rsp_valid[k] && s_net_rsp[k*RspW+`TRI_RSP_SRC_LSB+:6] == hart &&
              s_net_rsp[k*RspW+`TRI_RSP_TAG_LSB] == l[0])
          hits++;
        if (s_reg_rsp_valid && s_reg_rsp[`TRI_RSP_SRC_LSB+:6] == hart &&
            s_reg_rsp[`TRI_RSP_TAG_LSB] == l[0])
          hits++;
        if (err_valid_reg[c] && err_tag_reg[c] == l[0]) hits++;
      end

      a_one_response :
      assert property (@(posedge clk) disable iff (!rst_n) hits <= 1);

      a_response_valid :
      assert property (@(posedge clk) disable iff (!rst_n) s_core_rsp_valid[c*2+l] == (hits != 0));
    end
  end

  // BANK PORTS
  for (genvar b = 0; b < 8; b++) begin : g_bank
    a_grant_ready :
    assert property (@(posedge clk) m_bank_req_valid[b] |-> m_bank_req_ready[b]);

    a_grant_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_bank_req_valid[b] |-> m_bank_req[b*ReqW+`TRI_REQ_BANK_LSB+:5] == 5'(TILE_ID * 8 + b));

    // neither a hart (src 0 to 15) nor a vector unit (16 to 31) of this tile
    a_net_rsp_remote :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_net_rsp_valid[b] |-> m_bank_rsp[b*RspW+`TRI_RSP_SRC_LSB+5] != 1'b0 ||
        m_bank_rsp[b*RspW+`TRI_RSP_SRC_LSB+2+:2] != 2'(TILE_ID));

    a_age :
    assert property (@(posedge clk) disable iff (!rst_n) bank_age[b*7+:7] <= 7'(AGE_LIMIT));

    a_bulk_age :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_bulk_age[b*2+:2] <= 2'(`TRI_BULK_AGE_LIMIT));

    a_quad_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) !quad_overflow[b]);

    a_quad_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        quad_count[b*QUAD_COUNT_W+:QUAD_COUNT_W] <= QUAD_COUNT_W'(`TRI_QUAD_LANE_DEPTH));
  end

  // LINK BUFFERS
  for (genvar r = 0; r < 3; r++) begin : g_link
    a_link_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) !link_overflow[r]);

    a_link_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        link_count[r*4+:4] <= 4'(`TRI_LINK_BULK_DEPTH));
  end

  // SOURCE BUFFERS AND ORDER
  // A younger request never leaves while an older one of the same source
  // waits for the same destination.
  for (genvar h = 0; h < 16; h++) begin : g_src
    a_src_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) !src_overflow[h]);

    a_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(pos_take[h*2+1] && pos_valid[h*2] && !pos_take[h*2] &&
          pos_key[(h*2)*KeyW+:KeyW] == pos_key[(h*2+1)*KeyW+:KeyW] && pos_valid[h*2+1]));

    a_take_valid :
    assert property (@(posedge clk) disable iff (!rst_n) (pos_take[h*2+:2] & ~pos_valid[h*2+:2]) == 2'b00);
  end

  // VECTOR LOAD-STORE PORTS
  for (genvar c = 0; c < 4; c++) begin : g_vlsu
    a_vlsu_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) !vlsu_overflow[c]);

    // a vector unit sends only scratchpad requests, for this tile or another
    a_vlsu_dest :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_vlsu_req_valid[c] && s_vlsu_req_ready[c] |->
        s_vlsu_req_dest[c*2+:2] inside {`TRI_DEST_BANK, `TRI_DEST_REMOTE});

    // the bank multiplexer gives every bulk grant the bulk class
    a_vlsu_bulk :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_vlsu_req_valid[c] |-> s_vlsu_req[c*ReqW+`TRI_REQ_CLS_LSB] == `TRI_CLS_BULK);
  end

  // SYSTEM NODE LANES
  for (genvar l = 0; l < 4; l++) begin : g_quad_lane
    a_quad_bulk :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_quad_req_valid[l] |-> s_quad_req[l*ReqW+`TRI_REQ_CLS_LSB] == `TRI_CLS_BULK);
  end

  // REGISTER LINK
  a_reg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_reg_req_valid && !m_reg_req_ready |=> m_reg_req_valid && $stable(
      m_reg_req
  ));

endmodule

bind tri_tilexbar tri_tilexbar_checker #(
    .TILE_ID  (TILE_ID),
    .AGE_LIMIT(AGE_LIMIT)
) u_tri_tilexbar_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_core_req_valid(s_core_req_valid),
    .s_core_req_ready(s_core_req_ready),
    .s_core_req_dest (s_core_req_dest),
    .s_core_req_index(s_core_req_index),
    .s_core_req_op   (s_core_req_op),
    .s_core_req_be   (s_core_req_be),
    .s_core_req_wdata(s_core_req_wdata),
    .s_core_req_tag  (s_core_req_tag),
    .s_core_rsp_valid(s_core_rsp_valid),
    .m_bank_req_valid(m_bank_req_valid),
    .m_bank_req_ready(m_bank_req_ready),
    .m_bank_req      (m_bank_req),
    .m_bank_rsp_valid(m_bank_rsp_valid),
    .m_bank_rsp      (m_bank_rsp),
    .m_net_req_valid (m_net_req_valid),
    .m_net_req_ready (m_net_req_ready),
    .s_net_rsp_valid (s_net_rsp_valid),
    .s_net_rsp       (s_net_rsp),
    .m_net_rsp_valid (m_net_rsp_valid),
    .m_reg_req_valid (m_reg_req_valid),
    .m_reg_req_ready (m_reg_req_ready),
    .m_reg_req       (m_reg_req),
    .s_reg_rsp_valid (s_reg_rsp_valid),
    .s_reg_rsp       (s_reg_rsp),
    .pos_valid       (pos_valid),
    .pos_key         (pos_key),
    .pos_take        (pos_take),
    .s_vlsu_req_valid(s_vlsu_req_valid),
    .s_vlsu_req_ready(s_vlsu_req_ready),
    .s_vlsu_req_dest (s_vlsu_req_dest),
    .s_vlsu_req      (s_vlsu_req),
    .s_quad_req_valid(s_quad_req_valid),
    .s_quad_req      (s_quad_req),
    .vlsu_overflow   (vlsu_overflow),
    .src_overflow    (src_overflow),
    .link_overflow   (link_overflow),
    .link_count      (link_count),
    .quad_overflow   (quad_overflow),
    .quad_count      (quad_count),
    .bank_age        (bank_age),
    .bank_bulk_age   (bank_bulk_age),
    .err_valid_reg   (err_valid_reg),
    .err_tag_reg     (err_tag_reg)
);

// COVER POINTS
module tri_tilexbar_cover (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] s_core_req_valid,
    input logic [3:0] s_vlsu_req_valid,
    input logic [3:0] s_vlsu_req_ready,
    input logic [7:0] m_net_req_valid,
    input logic [7:0] m_net_req_ready
);

  c_xbar_four_cores :
  cover property (@(posedge clk) disable iff (!rst_n) &s_core_req_valid);

  c_xbar_vlsu_stall :
  cover property (@(posedge clk) disable iff (!rst_n) |(s_vlsu_req_valid & ~s_vlsu_req_ready));

  c_xbar_net_stall :
  cover property (@(posedge clk) disable iff (!rst_n) |(m_net_req_valid & ~m_net_req_ready));

endmodule

bind tri_tilexbar tri_tilexbar_cover u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_core_req_valid(s_core_req_valid),
    .s_vlsu_req_valid(s_vlsu_req_valid),
    .s_vlsu_req_ready(s_vlsu_req_ready),
    .m_net_req_valid (m_net_req_valid),
    .m_net_req_ready (m_net_req_ready)
);

// Aging and turn completion of the per-bank arbiter
module tri_xbar_bank_arb_cover (
    input logic clk,
    input logic rst_n,
    input logic aged_bulk_grant,
    input logic lower_aged_grant,
    input logic turn_kept,
    input logic bank_stall
);

  c_xbar_bulk_aged :
  cover property (@(posedge clk) disable iff (!rst_n) aged_bulk_grant);

  // the system node lane was passed by a lower bulk head
  c_xbar_lower_aged :
  cover property (@(posedge clk) disable iff (!rst_n) lower_aged_grant);

  c_xbar_turn_kept :
  cover property (@(posedge clk) disable iff (!rst_n) turn_kept);

  // The arbiter grants only while the bank is ready, so a held request waits here
  c_xbar_bank_stall :
  cover property (@(posedge clk) disable iff (!rst_n) bank_stall);

endmodule

bind tri_xbar_bank_arb tri_xbar_bank_arb_cover u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .aged_bulk_grant (aged && (|scalar_valid) && (|bulk_grant)),
    .lower_aged_grant(sys_valid && (|(bulk_grant & ~SysBit))),
    .turn_kept       (grant_valid && stay_hit),
    .bank_stall      (!bank_ready && (scalar_any || bulk_any))
);
