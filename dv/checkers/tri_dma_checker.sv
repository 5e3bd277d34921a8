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

// Staging reservations: beats arrive only into reserved entries.
module tri_dma_stage_checker #(
    parameter int DEPTH  = 64,
    parameter int ADDR_W = 6
) (
    input logic            clk,
    input logic            rst_n,
    input logic            push,
    input logic            drain,
    input logic [ADDR_W:0] count,
    input logic [ADDR_W:0] reserved
);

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
    .count   (count_reg),
    .reserved(reserved_reg)
);

// Shared lane credits: the host and the DMA never overdraw a bank's lane entries.
module tri_dma_lane_checker (
    input logic                      clk,
    input logic                      rst_n,
    input logic [               2:0] credit      [`TRI_NUM_BANKS],
    input logic [`TRI_NUM_BANKS-1:0] dma_take,
    input logic                      host_issue,
    input logic [               4:0] host_bank
);

  for (genvar b = 0; b < `TRI_NUM_BANKS; b++) begin : gen_bank
    assert property (@(posedge clk) disable iff (!rst_n) credit[b] <= 3'(`TRI_QUAD_LANE_DEPTH))
    else $error("tri_sysnode_host: bank %0d holds %0d credits", b, credit[b]);

    assert property (@(posedge clk) disable iff (!rst_n) dma_take[b] |-> credit[b] != 3'd0)
    else $error("tri_sysnode_host: DMA request to bank %0d without a credit", b);

    assert property (@(posedge clk) disable iff (!rst_n)
        !(dma_take[b] && host_issue && (host_bank == 5'(b))))
    else $error("tri_sysnode_host: host and DMA take bank %0d in one cycle", b);
  end

endmodule

bind tri_sysnode_host tri_dma_lane_checker u_lane_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .credit    (credit_reg),
    .dma_take  (dma_take),
    .host_issue(issue),
    .host_bank (head_bank)
);

// W beats owed: every beat of an accepted AW, zero-strobe beats included, is
// counted as sent before the channel leaves the transfer.
module tri_dma_chan_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       in_xfer,
    input logic [7:0] w_owed
);

  assert property (@(posedge clk) disable iff (!rst_n) !in_xfer |-> (w_owed == 8'd0))
  else $error("tri_dma_chan: %0d W beats owed outside a transfer", w_owed);

endmodule

bind tri_dma_chan tri_dma_chan_checker u_chan_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .in_xfer(in_xfer),
    .w_owed (w_owed_reg)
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

// Both channels with a read burst to present
module tri_dma_cover (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] channel_ar_valid
);

  c_dma_both_reading :
  cover property (@(posedge clk) disable iff (!rst_n) channel_ar_valid == 2'b11);

endmodule

bind tri_dma tri_dma_cover u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .channel_ar_valid(ch_ar_valid)
);
