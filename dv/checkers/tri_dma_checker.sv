// Bound checks of tri_dma: burst shapes and limits, write order, lane requests and responses.
`include "tri_defs.vh"

module tri_dma_checker (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [                           1:0] m_ar_valid,
    input logic [                           1:0] m_ar_ready,
    input logic [                          63:0] m_ar_addr,
    input logic [                          15:0] m_ar_len,
    input logic [                           1:0] s_r_valid,
    input logic                                  s_r_last,
    input logic                                  m_aw_valid,
    input logic                                  m_aw_ready,
    input logic [                          31:0] m_aw_addr,
    input logic [                           7:0] m_aw_len,
    input logic                                  m_w_valid,
    input logic                                  m_w_ready,
    input logic                                  m_w_last,
    input logic [                           1:0] s_b_valid,
    input logic                                  m_quad_valid,
    input logic                                  m_quad_ready,
    input logic [                           1:0] m_quad_tile,
    input logic [                           3:0] m_quad_lane_valid,
    input logic [              4*`TRI_REQ_W-1:0] m_quad_req,
    input logic [            `TRI_NUM_BANKS-1:0] s_sys_rsp_valid,
    input logic [ `TRI_NUM_BANKS*`TRI_RSP_W-1:0] s_sys_rsp,
    input logic [                           1:0] irq_host_dma,
    input logic                                  irq_dma
);

  localparam int REQ_W = `TRI_REQ_W;
  localparam int RSP_W = `TRI_RSP_W;
  localparam int NUM_BANKS = `TRI_NUM_BANKS;
  localparam int READ_LIMIT = 16;
  localparam int WRITE_LIMIT = 8;

  // BURST SHAPES
  // A burst starts on a 16-byte beat and stays inside one 256-byte block.
  for (genvar c = 0; c < 2; c++) begin : gen_ar
    wire [31:0] addr = m_ar_addr[c*32+:32];
    wire [7:0] len = m_ar_len[c*8+:8];

    assert property (@(posedge clk) disable iff (!rst_n) m_ar_valid[c] |->
        (addr[3:0] == 4'd0) && (len < 8'd16) && ({4'd0, addr[7:4]} + len < 8'd16))
    else $error("tri_dma: channel %0d AR %08h len %0d leaves its 256-byte block", c, addr, len);
  end

  assert property (@(posedge clk) disable iff (!rst_n) m_aw_valid |->
      (m_aw_addr[3:0] == 4'd0) && (m_aw_len < 8'd16) && ({4'd0, m_aw_addr[7:4]} + m_aw_len < 8'd16))
  else $error("tri_dma: AW %08h len %0d leaves its 256-byte block", m_aw_addr, m_aw_len);

  // BURSTS IN FLIGHT
  int reads_out;
  int writes_out;
  wire ar_fire = |(m_ar_valid & m_ar_ready);
  wire r_done = (|s_r_valid) && s_r_last;
  wire aw_fire = m_aw_valid && m_aw_ready;
  wire b_fire = |s_b_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_out  <= 0;
      writes_out <= 0;
    end else begin
      reads_out  <= reads_out + int'(ar_fire) - int'(r_done);
      writes_out <= writes_out + int'(aw_fire) - int'(b_fire);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) $countones(m_ar_valid & m_ar_ready) <= 1)
  else $error("tri_dma: two AR accepted in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) (reads_out <= READ_LIMIT) && (reads_out >= 0))
  else $error("tri_dma: %0d read bursts in flight", reads_out);

  assert property (@(posedge clk) disable iff (!rst_n) (writes_out <= WRITE_LIMIT) && (writes_out >= 0))
  else $error("tri_dma: %0d write bursts in flight", writes_out);

  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> reads_out < READ_LIMIT)
  else $error("tri_dma: AR accepted with %0d read bursts in flight", reads_out);

  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> writes_out < WRITE_LIMIT)
  else $error("tri_dma: AW accepted with %0d write bursts in flight", writes_out);

  assert property (@(posedge clk) disable iff (!rst_n) $countones(s_b_valid) <= 1)
  else $error("tri_dma: two B responses in one cycle");

  // WRITE ORDER
  // W beats follow the accepted AW lengths in order, and WLAST ends each burst.
  int unsigned aw_lens[$];
  int unsigned w_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_beat <= 0;
    end else begin
      if (m_w_valid && m_w_ready) begin
        if (aw_lens.size() == 0) begin
          $error("tri_dma: W beat without an accepted AW");
        end else if (m_w_last != (w_beat == aw_lens[0])) begin
          $error("tri_dma: WLAST %0d on beat %0d of a %0d-beat burst", m_w_last, w_beat,
                 aw_lens[0] + 1);
        end
        if (m_w_last) begin
          if (aw_lens.size() != 0) void'(aw_lens.pop_front());
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end
      if (aw_fire) aw_lens.push_back(int'(m_aw_len));
    end
  end

  // LANE REQUESTS
  // Lane l of a quad carries bank {tile, x, l}, a bulk request of a DMA source.
  for (genvar l = 0; l < 4; l++) begin : gen_lane
    wire [REQ_W-1:0] req = m_quad_req[l*REQ_W+:REQ_W];
    wire [4:0] bank = req[`TRI_REQ_BANK_LSB+:5];
    wire [5:0] src = req[`TRI_REQ_SRC_LSB+:6];
    wire [3:0] op = req[`TRI_REQ_OP_LSB+:4];

    assert property (@(posedge clk) disable iff (!rst_n) m_quad_valid && m_quad_lane_valid[l] |->
        (bank[1:0] == 2'(l)) && (bank[4:3] == m_quad_tile) &&
        (req[`TRI_REQ_CLS_LSB] == `TRI_CLS_BULK) &&
        ((src == `TRI_SRC_DMA0) || (src == `TRI_SRC_DMA1)) &&
        ((op == `TRI_OP_READ) || (op == `TRI_OP_WRITE)))
    else $error("tri_dma: malformed request on lane %0d", l);
  end

  assert property (@(posedge clk) disable iff (!rst_n) m_quad_valid |-> (m_quad_lane_valid != 4'd0))
  else $error("tri_dma: quad without a word");

  // ONE RESPONSE PER REQUEST
  // Every response of a DMA source finds a request of that source to its bank.
  int outstanding[2][NUM_BANKS];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (outstanding[c, b]) outstanding[c][b] <= 0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          automatic int delta = 0;
          automatic logic [RSP_W-1:0] rsp = s_sys_rsp[b*RSP_W+:RSP_W];
          if (s_sys_rsp_valid[b] && (rsp[`TRI_RSP_SRC_LSB+:6] == 6'(`TRI_SRC_DMA0 + c))) begin
            if (outstanding[c][b] == 0) begin
              $error("tri_dma: response for channel %0d from bank %0d without a request", c, b);
            end
            delta = delta - 1;
          end
          outstanding[c][b] <= outstanding[c][b] + delta;
        end
      end
      if (m_quad_valid && m_quad_ready) begin
        for (int l = 0; l < 4; l++) begin
          automatic logic [REQ_W-1:0] req = m_quad_req[l*REQ_W+:REQ_W];
          automatic int b = int'(req[`TRI_REQ_BANK_LSB+:5]);
          automatic int c = int'(req[`TRI_REQ_SRC_LSB+:6] == 6'(`TRI_SRC_DMA1));
          if (m_quad_lane_valid[l]) begin
            outstanding[c][b] <= outstanding[c][b] + 1 -
                int'(s_sys_rsp_valid[b] &&
                     (s_sys_rsp[b*RSP_W+`TRI_RSP_SRC_LSB+:6] == 6'(`TRI_SRC_DMA0 + c)));
          end
        end
      end
    end
  end

  // INTERRUPTS
  assert property (@(posedge clk) disable iff (!rst_n) irq_dma == (|irq_host_dma))
  else $error("tri_dma: irq_dma does not follow the channel interrupt lines");

endmodule

// Staging reservations: beats arrive only into reserved entries. Quad FIFO:
// no overflow, and every built beat is taken once, in order.
module tri_dma_stage_checker #(
    parameter int DEPTH  = 64,
    parameter int ADDR_W = 6
) (
    input logic            clk,
    input logic            rst_n,
    input logic            push,
    input logic            drain,
    input logic [ADDR_W:0] count,
    input logic [ADDR_W:0] reserved,
    input logic            fire_good,
    input logic            out_valid,
    input logic [   174:0] out_beat,
    input logic [     1:0] quad_count,
    input logic            quad_pop,
    input logic [   174:0] quad_head
);

  localparam int QUAD_DEPTH = 3;

  assert property (@(posedge clk) disable iff (!rst_n)
      (quad_count <= 2'(QUAD_DEPTH)) && (3'(quad_count) + 3'(out_valid) <= 3'(QUAD_DEPTH)))
  else $error("tri_dma: quad FIFO holds %0d beats beside %0d built", quad_count, out_valid);

  assert property (@(posedge clk) disable iff (!rst_n) fire_good |=> out_valid)
  else $error("tri_dma: built beat missing from the realignment register");

  assert property (@(posedge clk) disable iff (!rst_n) quad_pop |-> quad_count != 2'd0)
  else $error("tri_dma: quad FIFO popped while empty");

  // Shadow of the FIFO, filled from the realignment register
  logic [174:0] shadow[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      if (int'(quad_count) != shadow.size()) begin
        $error("tri_dma: quad FIFO counts %0d beats, %0d built and not taken", quad_count,
               shadow.size());
      end
      if (quad_pop) begin
        if (shadow.size() == 0) begin
          $error("tri_dma: quad FIFO gives a beat that was never built");
        end else begin
          if (quad_head != shadow[0]) begin
            $error("tri_dma: quad FIFO head differs from the oldest built beat");
          end
          void'(shadow.pop_front());
        end
      end
      if (out_valid) begin
        shadow.push_back(out_beat);
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) (count <= reserved) && (reserved <= DEPTH))
  else $error("tri_dma: staging holds %0d beats with %0d reserved", count, reserved);

  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < reserved)
  else $error("tri_dma: beat pushed without a reserved entry");

  wire unused_drain = drain;

endmodule

bind tri_dma tri_dma_checker u_dma_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .m_ar_valid       (m_ar_valid),
    .m_ar_ready       (m_ar_ready),
    .m_ar_addr        (m_ar_addr),
    .m_ar_len         (m_ar_len),
    .s_r_valid        (s_r_valid),
    .s_r_last         (s_r_last),
    .m_aw_valid       (m_aw_valid),
    .m_aw_ready       (m_aw_ready),
    .m_aw_addr        (m_aw_addr),
    .m_aw_len         (m_aw_len),
    .m_w_valid        (m_w_valid),
    .m_w_ready        (m_w_ready),
    .m_w_last         (m_w_last),
    .s_b_valid        (s_b_valid),
    .m_quad_valid     (m_quad_valid),
    .m_quad_ready     (m_quad_ready),
    .m_quad_tile      (m_quad_tile),
    .m_quad_lane_valid(m_quad_lane_valid),
    .m_quad_req       (m_quad_req),
    .s_sys_rsp_valid  (s_sys_rsp_valid),
    .s_sys_rsp        (s_sys_rsp),
    .irq_host_dma     (irq_host_dma),
    .irq_dma          (irq_dma)
);

bind tri_dma_stage tri_dma_stage_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_stage_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .push    (push),
    .drain   (drain),
    .count     (count_reg),
    .reserved  (reserved_reg),
    .fire_good (fire_good),
    .out_valid (out_valid_reg),
    .out_beat  ({out_tag_reg, out_beat_reg, out_strb_reg, out_data_reg}),
    .quad_count(quad_count_reg),
    .quad_pop  (quad_pop),
    .quad_head (quad_head)
);

// Shared lane credits: the host and the DMA never overdraw a bank's lane entries.
// DMA lane registers: every word taken leaves once, on its own tile's lane, and
// the words of each lane position, so of each bank, leave in the order taken.
module tri_dma_lane_checker #(
    parameter int CREDIT_W = 3
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic [                          CREDIT_W-1:0] credit           [`TRI_NUM_BANKS],
    input logic [                    `TRI_NUM_BANKS-1:0] dma_take,
    input logic                                          host_issue,
    input logic [                                   4:0] host_bank,
    input logic                                          dma_accept,
    input logic [                                   1:0] dma_tile,
    input logic [                                   3:0] dma_lane_valid,
    input logic [                      4*`TRI_REQ_W-1:0] dma_req,
    input logic [                                   1:0] hold_count       [4],
    input logic [   `TRI_NUM_TILES*`TRI_LINK_LANES-1:0] lane_valid,
    input logic [   `TRI_NUM_TILES*`TRI_LINK_LANES-1:0] lane_dma,
    input logic [`TRI_NUM_TILES*`TRI_LINK_LANES*`TRI_REQ_W-1:0] lane_req
);

  localparam int REQ_W = `TRI_REQ_W;

  for (genvar b = 0; b < `TRI_NUM_BANKS; b++) begin : gen_bank
    assert property (@(posedge clk) disable iff (!rst_n)
        credit[b] <= CREDIT_W'(`TRI_QUAD_LANE_DEPTH))
    else $error("tri_sysnode_host: bank %0d holds %0d credits", b, credit[b]);

    assert property (@(posedge clk) disable iff (!rst_n) dma_take[b] |-> credit[b] != '0)
    else $error("tri_sysnode_host: DMA request to bank %0d without a credit", b);

    assert property (@(posedge clk) disable iff (!rst_n)
        !(dma_take[b] && host_issue && (host_bank == 5'(b))))
    else $error("tri_sysnode_host: host and DMA take bank %0d in one cycle", b);
  end

  // Words taken per lane position and not yet on a lane, tile beside request
  logic [REQ_W+1:0] taken[4][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < 4; l++) taken[l].delete();
    end else begin
      // A word taken is in its lane register or on its lane, nowhere else
      for (int l = 0; l < 4; l++) begin
        automatic int on_lane = 0;
        for (int t = 0; t < `TRI_NUM_TILES; t++) begin
          on_lane += int'(lane_valid[t*4+l] && lane_dma[t*4+l]);
        end
        if (on_lane > 1 || hold_count[l] > 2'd2 ||
            taken[l].size() != int'(hold_count[l]) + on_lane) begin
          $error("tri_sysnode_host: lane position %0d has %0d DMA words taken, %0d held, %0d sent",
                 l, taken[l].size(), hold_count[l], on_lane);
        end
      end
      for (int lane = 0; lane < `TRI_NUM_TILES * `TRI_LINK_LANES; lane++) begin
        if (lane_valid[lane] && lane_dma[lane]) begin
          automatic int l = lane % 4;
          automatic logic [REQ_W+1:0] sent = {2'(lane / 4), lane_req[lane*REQ_W+:REQ_W]};
          if (taken[l].size() == 0) begin
            $error("tri_sysnode_host: DMA word on lane %0d that was never taken", lane);
          end else begin
            if (sent != taken[l][0]) begin
              $error("tri_sysnode_host: DMA word on lane %0d out of order or changed", lane);
            end
            void'(taken[l].pop_front());
          end
        end
      end
      if (dma_accept) begin
        for (int l = 0; l < 4; l++) begin
          if (dma_lane_valid[l]) taken[l].push_back({dma_tile, dma_req[l*REQ_W+:REQ_W]});
        end
      end
    end
  end


endmodule

bind tri_sysnode_host tri_dma_lane_checker #(
    .CREDIT_W(CREDIT_W)
) u_lane_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .credit        (credit_reg),
    .dma_take      (dma_take),
    .host_issue    (issue),
    .host_bank     (head_bank),
    .dma_accept    (dma_accept),
    .dma_tile      (s_dma_quad_tile),
    .dma_lane_valid(s_dma_quad_lane_valid),
    .dma_req       (s_dma_quad_req),
    .hold_count    (hold_count_reg),
    .lane_valid    (lane_valid_reg),
    .lane_dma      (lane_dma_reg),
    .lane_req      (m_sys_req)
);

// W beats owed: every beat of an accepted AW, zero-strobe beats included, is
// counted as sent before the channel leaves the transfer. Status: no status
// of a stopped channel and no stop before every built beat has left and every
// write is acknowledged, and a slot gets OK in a run only with all its writes
// acknowledged.
module tri_dma_chan_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       in_xfer,
    input logic [7:0] w_owed,
    input logic       status_issue,
    input logic       stopped,
    input logic       stop_finish,
    input logic       quad_held,
    input logic       beats_held,
    input logic [2:0] slots_held,
    input logic [2:0] slots_idle,
    input logic       acks_idle,
    input logic [1:0] head,
    input logic       head_failed
);

  assert property (@(posedge clk) disable iff (!rst_n) !in_xfer |-> (w_owed == 8'd0))
  else $error("tri_dma_chan: %0d W beats owed outside a transfer", w_owed);

  assert property (@(posedge clk) disable iff (!rst_n)
      (status_issue && stopped) || stop_finish |->
      !quad_held && !beats_held && (&slots_idle) && acks_idle)
  else $error("tri_dma_chan: status or stop with writes in flight (quad %0b, beats %0b, idle %03b)",
              quad_held, beats_held, slots_idle);

  assert property (@(posedge clk) disable iff (!rst_n)
      status_issue && !stopped && !head_failed |-> slots_idle[head] && !slots_held[head])
  else $error("tri_dma_chan: status of slot %0d with writes in flight", head);

endmodule

bind tri_dma_chan tri_dma_chan_checker u_chan_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_xfer     (in_xfer),
    .w_owed      (w_owed_reg),
    .status_issue(status_issue),
    .stopped     (stop_reg),
    .stop_finish (stopped_finish),
    .quad_held   (quad_valid_reg),
    .beats_held  (stage_held),
    .slots_held  (stage_held_slots),
    .slots_idle  (slot_idle),
    .acks_idle   (ack_idle),
    .head        (head),
    .head_failed (slot_failed[head])
);

// Response words: a read lands only in the group it was issued to and never
// over a word that is still waiting.
module tri_dma_rsp_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] read_push,
    input logic [31:0] valid,
    input logic [ 7:0] busy
);

  logic [31:0] busy_words;
  always_comb for (int g = 0; g < 8; g++) busy_words[g*4+:4] = {4{busy[g]}};

  assert property (@(posedge clk) disable iff (!rst_n) (read_push & ~busy_words) == '0)
  else $error("tri_dma_rsp: read response for a group with no read in flight");

  assert property (@(posedge clk) disable iff (!rst_n) (read_push & valid) == '0)
  else $error("tri_dma_rsp: read response over a waiting word");

  assert property (@(posedge clk) disable iff (!rst_n) (valid & ~busy_words) == '0)
  else $error("tri_dma_rsp: valid word in an idle group");

endmodule

bind tri_dma_rsp tri_dma_rsp_checker u_rsp_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .read_push(read_push),
    .valid    (valid_reg),
    .busy     (busy_reg)
);

// Descriptor slots: at most three, each read and checked in ring order.
module tri_dma_desc_checker (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] count,
    input logic [1:0] head,
    input logic [1:0] tail
);

  assert property (@(posedge clk) disable iff (!rst_n) count != 2'd3 || head == tail)
  else $error("tri_dma_desc: three slots used with head %0d and tail %0d", head, tail);

  assert property (@(posedge clk) disable iff (!rst_n) head != 2'd3 && tail != 2'd3)
  else $error("tri_dma_desc: slot pointer out of the ring");

endmodule

bind tri_dma_desc tri_dma_desc_checker u_desc_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .count(count_reg),
    .head (head_reg),
    .tail (tail_reg)
);

// COVER POINTS
module tri_dma_chan_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       finishing,
    input logic [7:0] code,
    input logic       abort_in_xfer,
    input logic       abort_writes_out
);

  localparam logic [7:0] CodeOk = 8'h01;
  localparam logic [7:0] CodeRdSlverr = 8'h02;
  localparam logic [7:0] CodeRdDecerr = 8'h03;
  localparam logic [7:0] CodeWrSlverr = 8'h04;
  localparam logic [7:0] CodeWrDecerr = 8'h05;
  localparam logic [7:0] CodeSpmErr = 8'h06;
  localparam logic [7:0] CodeBadDesc = 8'h07;
  localparam logic [7:0] CodeAborted = 8'h08;

  c_dma_end_ok :
  cover property (@(posedge clk) disable iff (!rst_n) finishing && code == CodeOk);

  c_dma_end_rd_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) finishing && code == CodeRdSlverr);

  c_dma_end_rd_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) finishing && code == CodeRdDecerr);

  c_dma_end_wr_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) finishing && code == CodeWrSlverr);

  c_dma_end_wr_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) finishing && code == CodeWrDecerr);

  c_dma_end_spm_err :
  cover property (@(posedge clk) disable iff (!rst_n) finishing && code == CodeSpmErr);

  c_dma_end_bad_desc :
  cover property (@(posedge clk) disable iff (!rst_n) finishing && code == CodeBadDesc);

  c_dma_end_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) finishing && code == CodeAborted);

  c_dma_abort_in_xfer :
  cover property (@(posedge clk) disable iff (!rst_n) abort_in_xfer);

  c_dma_abort_writes_out :
  cover property (@(posedge clk) disable iff (!rst_n) abort_writes_out);

endmodule

bind tri_dma_chan tri_dma_chan_cover u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .finishing       (status_issue),
    .code            (status_code),
    .abort_in_xfer   (abort && in_xfer),
    .abort_writes_out(abort && !(&slot_idle))
);

// Both channels with a read burst to present, and the quad departure rate
module tri_dma_cover (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] channel_ar_valid,
    input logic       quad_valid,
    input logic       quad_ready
);

  c_dma_both_reading :
  cover property (@(posedge clk) disable iff (!rst_n) channel_ar_valid == 2'b11);

  // Cycles with a quad presented, and those in which it was taken
  longint quads_offered = 0;
  longint quads_taken = 0;

  always @(posedge clk) begin
    if (rst_n && quad_valid) begin
      quads_offered++;
      if (quad_ready) quads_taken++;
    end
  end

  final begin
    if (quads_offered != 0) begin
      $display("DMA quads: %0d taken in %0d cycles with a quad presented, %0.1f%%", quads_taken,
               quads_offered, 100.0 * real'(quads_taken) / real'(quads_offered));
    end
  end

endmodule

bind tri_dma tri_dma_cover u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .channel_ar_valid(ch_ar_valid),
    .quad_valid      (m_quad_valid),
    .quad_ready      (m_quad_ready)
);
