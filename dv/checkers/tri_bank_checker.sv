// Handshake, FIFO and ordering rules of tri_bank.
`include "tri_defs.vh"

module tri_bank_checker (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   s_req_valid,
    input logic                                   s_req_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // only the id and bank fields are checked here
    input logic [                 `TRI_REQ_W-1:0] s_req,
    input logic                                   m_rsp_valid,
    input logic [                 `TRI_RSP_W-1:0] m_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                   ecc_inject_arm,
    input logic                                   ecc_inject_done,
    input logic                                   ecc_corrected,
    input logic                                   ecc_uncorrectable,
    input logic                                   wb_active,
    input logic                                   port_read,
    input logic                                   port_through,
    input logic                                   drain_valid,
    input logic                                   take_valid,
    input logic                                   fifo_write_alloc,
    input logic                                   fifo_full,
    input logic                                   fwd_rmw,
    input logic [           `TRI_WFIFO_DEPTH-1:0] fifo_valid,
    input logic [`TRI_WFIFO_DEPTH*`TRI_ROW_W-1:0] fifo_row
);

  localparam int DEPTH = `TRI_WFIFO_DEPTH;
  localparam int ROW_W = `TRI_ROW_W;
  localparam int ID_W = `TRI_TAG_W + `TRI_SRC_W + 1;  // tag, src and cls

  logic            accepted_reg;
  logic [ID_W-1:0] accepted_id_reg;
  logic            accepted_marked_reg;
  wire             accept = s_req_valid && s_req_ready;

  // a hart or vector request of a command program
  wire req_marked = s_req[`TRI_REQ_TAG_LSB+`TRI_TAG_DEBUG_BIT] &&
      (s_req[`TRI_REQ_SRC_LSB+:`TRI_SRC_W] < `TRI_SRC_HOST);

  always_ff @(posedge clk) begin
    accepted_reg        <= rst_n && accept;
    accepted_id_reg     <= s_req[ID_W-1:0];
    accepted_marked_reg <= req_marked;
  end

  // HANDSHAKE
  a_ready_registered :
  assert property (@(posedge clk) s_req_ready == (rst_n && !wb_active));

  // ONE RESPONSE PER REQUEST, IN ORDER
  a_rsp_follows_req :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> m_rsp_valid);

  a_rsp_has_req :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid |-> accepted_reg);

  a_rsp_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_rsp_valid |-> m_rsp[ID_W-1:0] == accepted_id_reg);

  // RAM PORT
  a_port_single_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {wb_active, port_read, port_through, drain_valid}
  ));

  a_through_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) port_through |-> fifo_full);

  a_fwd_rmw_has_result :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_rmw |-> wb_active);

  // FIFO OCCUPANCY
  a_alloc_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_write_alloc |-> !fifo_full);

  a_take_not_drain :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_valid && drain_valid));

  for (genvar i = 0; i < DEPTH; i++) begin : g_unique
    for (genvar j = i + 1; j < DEPTH; j++) begin : g_pair
      a_one_entry_per_word :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(fifo_valid[i] && fifo_valid[j] &&
          fifo_row[i*ROW_W+:ROW_W] == fifo_row[j*ROW_W+:ROW_W]));
    end
  end

  // ERROR INJECTION
  a_inject_armed :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_inject_done |-> ecc_inject_arm);

  // ERROR REPORTS
  // The report of a read comes the cycle after its response, and a marked read has none.
  a_marked_not_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    accepted_reg && accepted_marked_reg |=> !ecc_corrected && !ecc_uncorrectable);

endmodule

bind tri_bank tri_bank_checker u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_req_valid      (s_req_valid),
    .s_req_ready      (s_req_ready),
    .s_req            (s_req),
    .m_rsp_valid      (m_rsp_valid),
    .m_rsp            (m_rsp),
    .ecc_inject_arm   (ecc_inject_arm),
    .ecc_inject_done  (ecc_inject_done),
    .ecc_corrected    (ecc_corrected),
    .ecc_uncorrectable(ecc_uncorrectable),
    .wb_active        (wb_active_reg),
    .port_read        (port_read),
    .port_through     (port_through),
    .drain_valid      (drain_valid),
    .take_valid       (u_wfifo.take_valid),
    .fifo_write_alloc (u_wfifo.write_alloc),
    .fifo_full        (fifo_full),
    .fwd_rmw          (p1_valid_reg && p1_fwd_rmw_reg),
    .fifo_valid       (u_wfifo.valid_reg),
    .fifo_row         (u_wfifo.row_reg)
);

// COVER POINTS
module tri_bank_cover (
    input logic clk,
    input logic rst_n,
    input logic port_through,
    input logic fwd_fifo,
    input logic fwd_rmw,
    input logic sc_success,
    input logic ecc_inject_done,
    input logic ecc_corrected,
    input logic ecc_uncorrectable
);

  c_bank_write_through :
  cover property (@(posedge clk) disable iff (!rst_n) port_through);

  c_bank_forward_fifo :
  cover property (@(posedge clk) disable iff (!rst_n) fwd_fifo);

  c_bank_forward_rmw :
  cover property (@(posedge clk) disable iff (!rst_n) fwd_rmw);

  c_bank_sc_success :
  cover property (@(posedge clk) disable iff (!rst_n) sc_success);

  c_bank_ecc_inject :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_inject_done);

  c_bank_ecc_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_corrected);

  c_bank_ecc_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_uncorrectable);

endmodule

bind tri_bank tri_bank_cover u_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .port_through     (port_through),
    .fwd_fifo         (p1_valid_reg && p1_fwd_fifo_reg),
    .fwd_rmw          (p1_valid_reg && p1_fwd_rmw_reg),
    .sc_success       (accept && sc_success),
    .ecc_inject_done  (ecc_inject_done),
    .ecc_corrected    (ecc_corrected),
    .ecc_uncorrectable(ecc_uncorrectable)
);
