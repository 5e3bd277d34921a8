module tri_icache_checker #(
    parameter logic [31:0] WINDOW_BASE = 32'h1000_0000,
    parameter int          PORTS       = 4,
    parameter int          LINE_ADDR_W = 27,
    parameter int          SET_W       = 6
) (
    input logic                     clk,
    input logic                     rst_n,
    // ports
    input logic [        PORTS-1:0] s_fetch_req_valid,
    input logic [        PORTS-1:0] s_fetch_req_ready,
    input logic [     PORTS*32-1:0] s_fetch_req_addr,
    input logic [        PORTS-1:0] s_fetch_rsp_valid,
    input logic [        PORTS-1:0] fence_i,
    input logic [        PORTS-1:0] fetch_miss,
    input logic                     m_refill_req_valid,
    input logic                     m_refill_req_ready,
    input logic [             31:0] m_refill_req_addr,
    input logic                     m_refill_rsp_valid,
    input logic                     m_refill_rsp_last,
    // internal state
    input logic [        PORTS-1:0] waiting_reg,
    input logic [        PORTS-1:0] wait_slot_reg,
    input logic [        PORTS-1:0] parked_reg,
    input logic [              1:0] slot_busy,
    input logic [              1:0] slot_live,
    input logic [2*LINE_ADDR_W-1:0] slot_line,
    input logic                     demand_alloc,
    input logic                     prefetch_alloc,
    input logic                     lookup_valid,
    input logic                     lookup_read,
    input logic                     match_demand,
    input logic                     match_prefetch,
    input logic [              3:0] lookup_match,
    input logic [            255:0] valid_bits,
    input logic                     last_beat,
    input logic [        SET_W-1:0] last_beat_set,
    input logic                     fill_valid,
    input logic [  LINE_ADDR_W-1:0] fill_line
);

  // SHADOW COUNTERS
  logic [PORTS-1:0] port_busy_reg;
  logic [      1:0] refills_out_reg;
  logic             second_beat_reg;

  wire  [PORTS-1:0] accept = s_fetch_req_valid & s_fetch_req_ready;
  wire              refill_accept = m_refill_req_valid & m_refill_req_ready;
  wire              refill_done = m_refill_rsp_valid & m_refill_rsp_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_busy_reg   <= '0;
      refills_out_reg <= '0;
      second_beat_reg <= 1'b0;
    end else begin
      port_busy_reg   <= (port_busy_reg & ~s_fetch_rsp_valid) | accept;
      refills_out_reg <= refills_out_reg + 2'(refill_accept) - 2'(refill_done);
      if (m_refill_rsp_valid) begin
        second_beat_reg <= ~m_refill_rsp_last;
      end
    end
  end

  // FETCH HANDSHAKE
  a_one_accept :
  assert property (@(posedge clk) $onehot0(s_fetch_req_ready));

  a_ready_needs_valid :
  assert property (@(posedge clk) (s_fetch_req_ready & ~s_fetch_req_valid) == '0);

  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> s_fetch_req_ready == '0);

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |->
                   s_fetch_rsp_valid == '0 && !m_refill_req_valid && fetch_miss == '0);

  genvar port;
  generate
    for (port = 0; port < PORTS; port++) begin : g_port
      a_request_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
                       s_fetch_req_valid[port] && !s_fetch_req_ready[port] |=>
                       s_fetch_req_valid[port] && $stable(
          s_fetch_req_addr[port*32+:32]
      ));

      a_response_expected :
      assert property (@(posedge clk) disable iff (!rst_n)
                       s_fetch_rsp_valid[port] |-> port_busy_reg[port]);

      a_one_outstanding :
      assert property (@(posedge clk) disable iff (!rst_n)
                       accept[port] |-> !port_busy_reg[port] || s_fetch_rsp_valid[port]);

      a_hit_next_cycle :
      assert property (@(posedge clk) disable iff (!rst_n)
                       accept[port] ##1 !fetch_miss[port] |-> s_fetch_rsp_valid[port]);

      a_miss_after_accept :
      assert property (@(posedge clk) disable iff (!rst_n) fetch_miss[port] |-> $past(
          accept[port]
      ));

      a_waiting_slot_busy :
      assert property (@(posedge clk) disable iff (!rst_n)
                       waiting_reg[port] |-> slot_busy[wait_slot_reg[port]]);
    end
  endgenerate

  a_wait_or_park :
  assert property (@(posedge clk) disable iff (!rst_n) (waiting_reg & parked_reg) == '0);

  // REFILL PORT
  a_refill_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_refill_req_valid && !m_refill_req_ready
                   |=> m_refill_req_valid && $stable(
      m_refill_req_addr
  ));

  a_refill_line_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_refill_req_valid |-> m_refill_req_addr[4:0] == 5'd0);

  a_refill_outside_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_refill_req_valid |-> m_refill_req_addr[31:20] != WINDOW_BASE[31:20]);

  a_two_refills_at_most :
  assert property (@(posedge clk) disable iff (!rst_n) refills_out_reg <= 2'd2);

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_refill_rsp_valid |-> refills_out_reg != 2'd0);

  a_two_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_refill_rsp_valid |-> m_refill_rsp_last == second_beat_reg);

  // SLOTS AND TAGS
  a_demand_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) demand_alloc |-> !slot_busy[0]);

  a_prefetch_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_alloc |-> !slot_busy[1]);

  a_slots_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
                   slot_live == 2'b11 |-> slot_line[0+:LINE_ADDR_W] != slot_line[LINE_ADDR_W+:LINE_ADDR_W]);

  a_hit_not_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lookup_valid && lookup_read |-> !match_demand && !match_prefetch);

  a_one_way_hits :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lookup_match));

  // The install way comes from the set state copied at the last beat.
  a_fill_follows_capture :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> $past(
      last_beat
  ) && fill_line[SET_W-1:0] == $past(
      last_beat_set
  ));

  a_no_install_at_capture :
  assert property (@(posedge clk) disable iff (!rst_n) !(fill_valid && last_beat));

  a_fence_flushes :
  assert property (@(posedge clk) disable iff (!rst_n) fence_i != '0 |=> valid_bits == '0);

endmodule

bind tri_icache tri_icache_checker #(
    .WINDOW_BASE(WINDOW_BASE)
) u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_fetch_req_valid (s_fetch_req_valid),
    .s_fetch_req_ready (s_fetch_req_ready),
    .s_fetch_req_addr  (s_fetch_req_addr),
    .s_fetch_rsp_valid (s_fetch_rsp_valid),
    .fence_i           (fence_i),
    .fetch_miss        (fetch_miss),
    .m_refill_req_valid(m_refill_req_valid),
    .m_refill_req_ready(m_refill_req_ready),
    .m_refill_req_addr (m_refill_req_addr),
    .m_refill_rsp_valid(m_refill_rsp_valid),
    .m_refill_rsp_last (m_refill_rsp_last),
    .waiting_reg       (waiting_reg),
    .wait_slot_reg     (wait_slot_reg),
    .parked_reg        (parked_reg),
    .slot_busy         (slot_busy),
    .slot_live         (slot_live),
    .slot_line         (slot_line),
    .demand_alloc      (demand_alloc),
    .prefetch_alloc    (prefetch_alloc),
    .lookup_valid      (lookup_valid),
    .lookup_read       (lookup_read),
    .match_demand      (match_demand),
    .match_prefetch    (match_prefetch),
    .lookup_match      (u_tags.lookup_match),
    .valid_bits        (u_tags.valid_reg),
    .last_beat         (last_beat),
    .last_beat_set     (last_beat_set),
    .fill_valid        (fill_valid),
    .fill_line         (fill_line)
);

// COVER POINTS
module tri_icache_cover (
    input logic clk,
    input logic rst_n,
    input logic attach_prefetch,
    input logic park,
    input logic fence_during_refill,
    input logic fetch_error
);

  c_icache_attach_prefetch :
  cover property (@(posedge clk) disable iff (!rst_n) attach_prefetch);

  c_icache_park :
  cover property (@(posedge clk) disable iff (!rst_n) park);

  c_icache_fence_during_refill :
  cover property (@(posedge clk) disable iff (!rst_n) fence_during_refill);

  c_icache_fetch_error :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_error);

endmodule

bind tri_icache tri_icache_cover u_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .attach_prefetch    (lookup_valid && lookup_miss && match_prefetch),
    .park               (lookup_valid && lookup_park),
    .fence_during_refill(fence_any && (|slot_busy)),
    .fetch_error        (|(s_fetch_rsp_valid & s_fetch_rsp_err))
);
