// Formal environment of one request path: tile 1 request link, tile 0 crossbar, bank and response link.
`include "tri_defs.vh"

module path_env #(
    parameter bit BULK = 1'b1
) (
    input logic                  clk,
    input logic                  rst_n,
    // local hart 0 (core 0 of tile 0)
    input logic                  core_valid,
    input logic [ `TRI_OP_W-1:0] core_op,
    input logic [           3:0] core_be,
    input logic                  core_tag,
    input logic                  core_bank,
    input logic [`TRI_ROW_W-1:0] core_row,
    // remote hart 4 (core 0 of tile 1) and vector unit 20 on the request link
    input logic                  remote_valid,
    input logic [ `TRI_OP_W-1:0] remote_op,
    input logic [           3:0] remote_be,
    input logic                  remote_tag,
    input logic                  remote_bank,
    input logic [`TRI_ROW_W-1:0] remote_row,
    input logic                  bulk_valid,
    input logic [ `TRI_OP_W-1:0] bulk_op,
    input logic [`TRI_TAG_W-1:0] bulk_tag,
    input logic                  bulk_bank,
    input logic [`TRI_ROW_W-1:0] bulk_row,
    // bank 1 model
    input logic                  bank1_ready
);

  localparam int Cores = `TRI_CORES_PER_TILE;
  localparam int Banks = `TRI_BANKS_PER_TILE;
  localparam int Tiles = `TRI_NUM_TILES;
  localparam int Lanes = `TRI_LINK_LANES;
  localparam int ReqW = `TRI_REQ_W;
  localparam int RspW = `TRI_RSP_W;
  localparam int IndexW = `TRI_INDEX_W;
  localparam int SeqW = 2;

  localparam logic [`TRI_SRC_W-1:0] RemoteHart = 6'd4;
  localparam logic [`TRI_SRC_W-1:0] BulkSrc = 6'd20;

  // RESET FIRST
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb begin
    if (init_reg) assume (!rst_n);
  end

  // SEQUENCE NUMBERS
  // Each scalar request carries in its data the count of earlier requests of
  // its hart to its bank, so a bank sees a lost, repeated or overtaken
  // request as a wrong number.
  logic [SeqW-1:0] issue_seq_reg[2][2];  // [hart][bank], hart 0 local, 1 remote
  logic [SeqW-1:0] grant_seq_reg[2][2];

  // SLOTS
  // A hart keeps at most one request per slot (tag), so at most two.
  logic [1:0] busy_reg[2];
  logic [1:0] slot_bank_reg[2];
  logic [1:0] slot_first_reg[2];  // the slot's request is older than the other slot's

  logic core_ready;
  wire core_issue = rst_n && core_valid && core_ready;
  wire remote_issue = rst_n && remote_valid;

  always_comb begin
    if (core_valid) assume (!busy_reg[0][core_tag]);
    if (remote_valid) assume (!busy_reg[1][remote_tag]);
  end

  // CROSSBAR PORTS
  logic [Cores*2-1:0] core_rsp_valid;
  logic [Cores*64-1:0] core_rsp_data;
  logic [Cores*2-1:0] core_rsp_err;
  logic [Cores-1:0] core_ready_all;

  logic [Banks-1:0] bank_req_valid;
  logic [Banks-1:0] bank_req_ready;
  logic [Banks*ReqW-1:0] bank_req;
  logic [Banks-1:0] bank_rsp_valid;
  logic [Banks*RspW-1:0] bank_rsp;

  logic [Tiles*Lanes-1:0] net_req_valid;
  logic [Tiles*Lanes*ReqW-1:0] net_req;
  logic [Tiles-1:0] net_credit;
  logic [Banks-1:0] net_rsp_valid;
  logic [Banks*RspW-1:0] net_rsp;

  logic [2*Cores-1:0] xbar_net_req_valid;
  logic [4*Cores-1:0] xbar_net_req_dst;
  logic [2*Cores*ReqW-1:0] xbar_net_req;
  logic xbar_reg_req_valid;
  logic [ReqW-1:0] xbar_reg_req;
  logic [Cores-1:0] vlsu_ready;
  logic [Cores*`TRI_VLSU_RSP_LANES-1:0] vlsu_rsp_valid;
  logic [`TRI_VLSU_RSP_LANES*RspW-1:0] vlsu_rsp;
  logic [Banks-1:0] quad_credit;

  assign core_ready = core_ready_all[0];

  // local hart 0 only; index is {row, tile 0, local bank}
  wire [IndexW-1:0] core_index = {core_row, 2'd0, 2'd0, core_bank};

  // REQUEST LINK, TILE 1 TO TILE 0
  logic [2*Cores-1:0] link_valid;
  logic [4*Cores-1:0] link_dst;
  logic [2*Cores*ReqW-1:0] link_req;
  logic [Cores-1:0] link_bulk_grant;
  logic [Lanes-1:0] link_lane_valid;
  logic [Lanes*ReqW-1:0] link_lane_req;
  logic [2:0] rsp_release;

  function automatic logic [ReqW-1:0] request(
      input logic [`TRI_OP_W-1:0] op, input logic [`TRI_ROW_W-1:0] row, input logic bank,
      input logic [3:0] be, input logic [31:0] data, input logic cls,
      input logic [`TRI_SRC_W-1:0] src, input logic [`TRI_TAG_W-1:0] tag);
    return {op, row, 2'd0, 2'd0, bank, be, data, cls, src, tag};
  endfunction

  always_comb begin
    link_valid = '0;
    link_dst = '0;
    link_req = '0;
    link_valid[0] = remote_issue;
    link_req[0+:ReqW] = request(
      remote_op,
      remote_row,
      remote_bank,
      remote_be,
      {
        30'd0, issue_seq_reg[1][remote_bank]
      },
      `TRI_CLS_SCALAR,
      RemoteHart,
      {
        4'd0, remote_tag
      }
    );
    link_valid[Cores] = rst_n && bulk_valid && BULK;
    link_req[Cores*ReqW+:ReqW] =
        request(bulk_op, bulk_row, bulk_bank, 4'hf, 32'd0, `TRI_CLS_BULK, BulkSrc, bulk_tag);
  end

  tri_net_req_link #(
      .DST_TILE   (0),
      .AGE_LIMIT  (`TRI_AGE_LIMIT_DEFAULT),
      .EGRESS_BULK(8)
  ) u_req_link (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_req_valid         (link_valid),
      .s_req_dst           (link_dst),
      .s_req               (link_req),
      .bulk_grant          (link_bulk_grant),
      .ingress_credit      (net_credit[1]),
      .egress_release      (rsp_release),
      .m_lane_valid        (link_lane_valid),
      .m_lane_req          (link_lane_req),
      .ingress_credit_count(),
      .egress_credit_count (),
      .age                 (),
      .bulk_starved        ()
  );

  always_comb begin
    net_req_valid = '0;
    net_req = '0;
    net_req_valid[1*Lanes+:Lanes] = link_lane_valid;
    net_req[1*Lanes*ReqW+:Lanes*ReqW] = link_lane_req;
  end

  // TILE 0 CROSSBAR
  tri_tilexbar #(
      .TILE_ID  (0),
      .AGE_LIMIT(`TRI_AGE_LIMIT_DEFAULT)
  ) u_xbar (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_core_req_valid({3'd0, core_valid && rst_n}),
      .s_core_req_ready(core_ready_all),
      .s_core_req_op   ({12'd0, core_op}),
      .s_core_req_be   ({12'd0, core_be}),
      .s_core_req_wdata({96'd0, 30'd0, issue_seq_reg[0][core_bank]}),
      .s_core_req_tag  ({3'd0, core_tag}),
      .s_core_req_debug(4'd0),
      .s_core_req_dest ({6'd0, `TRI_DEST_BANK}),
      .s_core_req_index({(3 * IndexW)'(0), core_index}),
      .s_core_rsp_valid(core_rsp_valid),
      .s_core_rsp_data (core_rsp_data),
      .s_core_rsp_err  (core_rsp_err),
      .m_bank_req_valid(bank_req_valid),
      .m_bank_req_ready(bank_req_ready),
      .m_bank_req      (bank_req),
      .m_bank_rsp_valid(bank_rsp_valid),
      .m_bank_rsp      (bank_rsp),
      .s_vlsu_req_valid('0),
      .s_vlsu_req_ready(vlsu_ready),
      .s_vlsu_req_dest ('0),
      .s_vlsu_req      ('0),
      .s_vlsu_rsp_valid(vlsu_rsp_valid),
      .s_vlsu_rsp      (vlsu_rsp),
      .m_net_req_valid (xbar_net_req_valid),
      .m_net_req_ready ('0),
      .m_net_req_dst   (xbar_net_req_dst),
      .m_net_req       (xbar_net_req),
      .s_net_req_valid (net_req_valid),
      .s_net_req       (net_req),
      .m_net_credit    (net_credit),
      .m_net_rsp_valid (net_rsp_valid),
      .m_net_rsp       (net_rsp),
      .s_net_rsp_valid ('0),
      .s_net_rsp       ('0),
      .m_reg_req_valid (xbar_reg_req_valid),
      .m_reg_req_ready (1'b0),
      .m_reg_req       (xbar_reg_req),
      .s_reg_rsp_valid (1'b0),
      .s_reg_rsp       ('0),
      .s_quad_req_valid('0),
      .s_quad_req      ('0),
      .m_quad_credit   (quad_credit)
  );

  // BANK 0 (RAM read data free)
  logic        bank0_inject_done;
  logic        bank0_corrected;
  logic        bank0_uncorrectable;
  logic [11:0] bank0_ecc_row;

  tri_bank #(
      .ENABLE_SECDED(0)
  ) u_bank0 (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_req_valid      (bank_req_valid[0]),
      .s_req_ready      (bank_req_ready[0]),
      .s_req            (bank_req[0+:ReqW]),
      .m_rsp_valid      (bank_rsp_valid[0]),
      .m_rsp            (bank_rsp[0+:RspW]),
      .ecc_inject_arm   (1'b0),
      .ecc_inject_mask  ('0),
      .ecc_inject_done  (bank0_inject_done),
      .ecc_corrected    (bank0_corrected),
      .ecc_uncorrectable(bank0_uncorrectable),
      .ecc_row          (bank0_ecc_row)
  );

  // BANK 1 MODEL
  // The bank contract: any ready, and one response in the cycle after
  // acceptance with the request's tag, source and class.
  logic bank1_rsp_valid_reg;
  logic [12:0] bank1_id_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) bank1_rsp_valid_reg <= 1'b0;
    else bank1_rsp_valid_reg <= bank_req_valid[1] && bank_req_ready[1];
    bank1_id_reg <= bank_req[ReqW+:12];
  end

  always_comb begin
    bank_req_ready[Banks-1:1] = {(Banks - 1) {rst_n}};
    bank_req_ready[1] = rst_n && bank1_ready;
    bank_rsp_valid[Banks-1:1] = '0;
    bank_rsp_valid[1] = bank1_rsp_valid_reg;
    bank_rsp[RspW*Banks-1:RspW] = '0;
    bank_rsp[RspW+:RspW] = {32'd0, 1'b0, bank1_id_reg[11:0]};
  end

  // RESPONSE LINK, TILE 0 TO TILE 1
  logic [Lanes-1:0] rsp_lane_valid;
  logic [Lanes*RspW-1:0] rsp_lane;

  tri_net_rsp_link #(
      .DST_TILE    (1),
      .SCALAR_DEPTH(2 * Cores),
      .BULK_DEPTH  (8)
  ) u_rsp_link (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_rsp_valid    (net_rsp_valid),
      .s_rsp          (net_rsp),
      .m_lane_valid   (rsp_lane_valid),
      .m_lane_rsp     (rsp_lane),
      .bulk_release   (rsp_release),
      .scalar_count   (),
      .bulk_count     (),
      .scalar_overflow(),
      .bulk_overflow  ()
  );

  // OBSERVED RESPONSES
  // Hart 0 on its two slot lanes, hart 4 on the response link lanes.
  logic [1:0] rsp_seen [2];
  logic [2:0] rsp_count[2] [2];

  always_comb begin
    rsp_seen[0] = core_rsp_valid[1:0];
    rsp_seen[1] = '0;
    for (int s = 0; s < 2; s++) begin
      rsp_count[0][s] = 3'(core_rsp_valid[s]);
      rsp_count[1][s] = '0;
    end
    for (int l = 0; l < Lanes; l++) begin
      if (rsp_lane_valid[l] && rsp_lane[l*RspW+`TRI_RSP_SRC_LSB+:`TRI_SRC_W] == RemoteHart &&
          rsp_lane[l*RspW+`TRI_RSP_CLS_LSB] == `TRI_CLS_SCALAR) begin
        rsp_seen[1][rsp_lane[l*RspW+`TRI_RSP_TAG_LSB]] = 1'b1;
        rsp_count[1][rsp_lane[l*RspW+`TRI_RSP_TAG_LSB]] =
            rsp_count[1][rsp_lane[l*RspW+`TRI_RSP_TAG_LSB]] + 3'd1;
      end
    end
  end

  // SOURCE BOOKKEEPING
  logic [1:0] issue;
  logic [1:0] issue_tag;
  logic [1:0] issue_bank;

  assign issue = {remote_issue, core_issue};
  assign issue_tag = {remote_tag, core_tag};
  assign issue_bank = {remote_bank, core_bank};

  always_ff @(posedge clk) begin
    for (int h = 0; h < 2; h++) begin
      if (!rst_n) begin
        busy_reg[h] <= '0;
        issue_seq_reg[h][0] <= '0;
        issue_seq_reg[h][1] <= '0;
      end else begin
        for (int s = 0; s < 2; s++) begin
          if (rsp_seen[h][s]) busy_reg[h][s] <= 1'b0;
        end
        if (issue[h]) begin
          busy_reg[h][issue_tag[h]] <= 1'b1;
          slot_bank_reg[h][issue_tag[h]] <= issue_bank[h];
          slot_first_reg[h][issue_tag[h]] <= !busy_reg[h][!issue_tag[h]] ||
              rsp_seen[h][!issue_tag[h]];
          slot_first_reg[h][!issue_tag[h]] <= 1'b1;
          issue_seq_reg[h][issue_bank[h]] <= issue_seq_reg[h][issue_bank[h]] + 1'b1;
        end
      end
    end
  end

  // GRANTS AT THE BANKS
  logic [1:0] grant[2];  // [hart][bank]
  logic [SeqW-1:0] grant_data[2];

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      logic [ReqW-1:0] req;
      req = bank_req[b*ReqW+:ReqW];
      grant_data[b] = req[`TRI_REQ_DATA_LSB+:SeqW];
      grant[0][b] = bank_req_valid[b] && bank_req_ready[b] &&
          req[`TRI_REQ_CLS_LSB] == `TRI_CLS_SCALAR && req[`TRI_REQ_SRC_LSB+:`TRI_SRC_W] == 6'd0;
      grant[1][b] = bank_req_valid[b] && bank_req_ready[b] &&
          req[`TRI_REQ_CLS_LSB] == `TRI_CLS_SCALAR && req[`TRI_REQ_SRC_LSB+:`TRI_SRC_W] == RemoteHart;
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < 2; h++) begin
      for (int b = 0; b < 2; b++) begin
        if (!rst_n) grant_seq_reg[h][b] <= '0;
        else if (grant[h][b]) grant_seq_reg[h][b] <= grant_seq_reg[h][b] + 1'b1;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (!init_reg && rst_n) begin
      for (int h = 0; h < 2; h++) begin
        // per source and bank, grants come in issue order, each request once
        for (int b = 0; b < 2; b++) begin
          if (grant[h][b]) assert (grant_data[b] == grant_seq_reg[h][b]);
          if (grant[h][b])
            assert (grant_seq_reg[h][b] != issue_seq_reg[h][b] || (issue[h] && issue_bank[h] == b));
        end
        for (int s = 0; s < 2; s++) begin
          // one response per request, on the request's slot
          if (rsp_seen[h][s]) assert (busy_reg[h][s] && rsp_count[h][s] == 3'd1);
          // responses to one bank in issue order
          if (rsp_seen[h][s] && busy_reg[h][!s] && slot_bank_reg[h][!s] == slot_bank_reg[h][s])
            assert (slot_first_reg[h][s]);
        end
      end
    end
  end

endmodule
