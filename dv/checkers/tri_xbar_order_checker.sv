// Bound assertions for tri_tilexbar: per-source, per-bank order and one response per request of the local harts.
`include "tri_defs.vh"

module tri_xbar_order_checker #(
    parameter int TILE_ID = 0
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [             3:0] s_core_req_valid,
    input logic [             3:0] s_core_req_ready,
    input logic [             7:0] s_core_req_dest,
    input logic [            67:0] s_core_req_index,
    input logic [             3:0] s_core_req_tag,
    input logic [             7:0] s_core_rsp_valid,
    input logic [            15:0] src_in_valid,
    input logic [           127:0] src_in_sel,
    /* verilator lint_off UNUSEDSIGNAL */  // only the slot tag of each payload
    input logic [       16*59-1:0] src_in_pay,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [             7:0] m_bank_req_valid,
    input logic [             7:0] m_bank_req_ready,
    input logic [8*`TRI_REQ_W-1:0] m_bank_req
);

  localparam int ReqW = `TRI_REQ_W;
  localparam int Banks = `TRI_BANKS_PER_TILE;
  localparam int Harts = `TRI_NUM_HARTS;
  localparam int PayW = 59;

  logic [Harts-1:0] src_in_tag;

  for (genvar h = 0; h < Harts; h++) begin : g_tag
    assign src_in_tag[h] = src_in_pay[h*PayW];
  end

  // FORMAL PROPERTIES
  // The same properties are proved in dv/formal/path for one local and one
  // remote hart through the request link, the crossbar, a bank and the
  // response link.

  // GRANT ORDER
  // Slot tags of each hart's requests to each bank in arrival order, checked
  // against the tag of every grant of that hart at that bank.
  logic [1:0] queue_count_reg[Harts][Banks];
  logic queue_tag_reg[Harts][Banks][2];
  logic [Harts-1:0] granted[Banks];
  logic [Banks-1:0] grant_tag;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      logic [ReqW-1:0] req;
      req = m_bank_req[b*ReqW+:ReqW];
      grant_tag[b] = req[`TRI_REQ_TAG_LSB];
      for (int h = 0; h < Harts; h++)
      granted[b][h] = m_bank_req_valid[b] && m_bank_req_ready[b] &&
          req[`TRI_REQ_CLS_LSB] == `TRI_CLS_SCALAR && req[`TRI_REQ_SRC_LSB+:`TRI_SRC_W] == h;
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < Harts; h++) begin
      for (int b = 0; b < Banks; b++) begin
        logic [1:0] count;
        logic tags[3];
        count   = queue_count_reg[h][b];
        tags[0] = queue_tag_reg[h][b][0];
        tags[1] = queue_tag_reg[h][b][1];
        tags[2] = 1'b0;
        if (src_in_valid[h] && src_in_sel[h*Banks+b]) begin
          tags[count] = src_in_tag[h];
          count = count + 2'd1;
        end
        if (granted[b][h] && count != 2'd0) begin
          tags[0] = tags[1];
          tags[1] = tags[2];
          count   = count - 2'd1;
        end
        queue_count_reg[h][b]  <= rst_n ? count : 2'd0;
        queue_tag_reg[h][b][0] <= tags[0];
        queue_tag_reg[h][b][1] <= tags[1];
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar h = 0; h < Harts; h++) begin : g_hart
      wire arriving = src_in_valid[h] && src_in_sel[h*Banks+b];
      wire oldest_tag = queue_count_reg[h][b] != 2'd0 ? queue_tag_reg[h][b][0] : src_in_tag[h];

      // a hart's requests to one bank are granted once each, in arrival order
      a_grant_in_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          !granted[b][h] || ((queue_count_reg[h][b] != 2'd0 || arriving) &&
                             grant_tag[b] == oldest_tag));
    end
  end

  // RESPONSES OF THE LOCAL HARTS
  // Each slot holds one request until its response; two requests of a hart
  // to one bank, local or remote, are answered in issue order.
  logic [1:0] busy_reg [4];
  logic [4:0] bank_reg [4] [2];
  logic [1:0] first_reg[4];

  always_ff @(posedge clk) begin
    for (int c = 0; c < 4; c++) begin
      if (!rst_n) begin
        busy_reg[c] <= '0;
      end else begin
        for (int s = 0; s < 2; s++) if (s_core_rsp_valid[c*2+s]) busy_reg[c][s] <= 1'b0;
        if (s_core_req_valid[c] && s_core_req_ready[c]) begin
          logic t;
          t = s_core_req_tag[c];
          busy_reg[c][t] <= 1'b1;
          // a register or faulting access never shares a bank key
          bank_reg[c][t] <= (s_core_req_dest[c*2+:2] inside {`TRI_DEST_BANK, `TRI_DEST_REMOTE}) ?
              s_core_req_index[c*17+:5] : 5'h1f;
          first_reg[c][t] <= !busy_reg[c][!t] || s_core_rsp_valid[c*2+(t?0 : 1)];
          first_reg[c][!t] <= 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < 4; c++) begin : g_core
    a_slot_free_at_issue :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(s_core_req_valid[c] && s_core_req_ready[c]) || !busy_reg[c][s_core_req_tag[c]] ||
        s_core_rsp_valid[c*2+s_core_req_tag[c]]);

    for (genvar s = 0; s < 2; s++) begin : g_slot
      // one response per request, on the request's slot
      a_response_has_request :
      assert property (@(posedge clk) disable iff (!rst_n)
          !s_core_rsp_valid[c*2+s] || busy_reg[c][s]);

      // two requests to one bank are answered in issue order
      a_response_in_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(s_core_rsp_valid[c*2+s] && busy_reg[c][1-s] && bank_reg[c][1-s] == bank_reg[c][s] &&
            bank_reg[c][s] != 5'h1f) || first_reg[c][s]);
    end
  end

endmodule

bind tri_tilexbar tri_xbar_order_checker #(
    .TILE_ID(TILE_ID)
) u_tri_xbar_order_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_core_req_valid(s_core_req_valid),
    .s_core_req_ready(s_core_req_ready),
    .s_core_req_dest (s_core_req_dest),
    .s_core_req_index(s_core_req_index),
    .s_core_req_tag  (s_core_req_tag),
    .s_core_rsp_valid(s_core_rsp_valid),
    .src_in_valid    (src_in_valid),
    .src_in_sel      (src_in_sel),
    .src_in_pay      (src_in_pay),
    .m_bank_req_valid(m_bank_req_valid),
    .m_bank_req_ready(m_bank_req_ready),
    .m_bank_req      (m_bank_req)
);
