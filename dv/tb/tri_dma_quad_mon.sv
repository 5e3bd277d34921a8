// Follows every quad of both DMA channels from its lane grant to its last bank response, bound to tri_dma.
`include "tri_defs.vh"
module tri_dma_quad_mon (
    input logic clk,
    input logic rst_n,
    input logic m_quad_valid,
    input logic m_quad_ready,
    input logic [3:0] m_quad_lane_valid,
    input logic [4*`TRI_REQ_W-1:0] m_quad_req,
    input logic [`TRI_NUM_BANKS-1:0] s_sys_rsp_valid,
    input logic [`TRI_NUM_BANKS*`TRI_RSP_W-1:0] s_sys_rsp
);
  import tri_tb_pkg::*;

  localparam int REQ_W = `TRI_REQ_W;
  localparam int RSP_W = `TRI_RSP_W;
  localparam int BANKS = `TRI_NUM_BANKS;
  localparam int BANKS_PER_TILE = BANKS / 4;

  // A bank answers the requests of one source in issue order, so each bank
  // keeps the quad number and lane of its owed responses per channel.
  typedef struct {
    int quad;
    int lane;
  } owed_t;

  owed_t owed[2][BANKS][$];
  longint unsigned arrival[2][int][4];
  int lanes_left[2][int];
  bit lane_used[2][int][4];
  bit quad_read[2][int];
  longint unsigned granted[2][int];
  int quad_count[2];

  function automatic void finish_quad(int c, int q);
    bit reverse;
    bit disordered;
    int used;
    int previous;
    reverse = 1;
    disordered = 0;
    used = 0;
    previous = -1;
    for (int l = 0; l < 4; l++) begin
      if (!lane_used[c][q][l]) continue;
      used++;
      if (previous >= 0) begin
        if (arrival[c][q][l] >= arrival[c][q][previous]) reverse = 0;
        if (arrival[c][q][l] < arrival[c][q][previous]) disordered = 1;
      end
      previous = l;
    end
    if (quad_read[c][q]) begin
      dma_quad_reads[c]++;
      if (disordered) dma_quad_disordered[c]++;
      if (reverse && used == 4) dma_quad_reversed[c]++;
    end
    arrival[c].delete(q);
    lanes_left[c].delete(q);
    lane_used[c].delete(q);
    quad_read[c].delete(q);
    granted[c].delete(q);
  endfunction

  function automatic void count_latency(int c, int tile, int lane, int latency);
    if (dma_word_latency_count[c][tile][lane] == 0 || latency < dma_word_latency_min[c][tile][lane])
      dma_word_latency_min[c][tile][lane] = latency;
    if (latency > dma_word_latency_max[c][tile][lane])
      dma_word_latency_max[c][tile][lane] = latency;
    dma_word_latency_sum[c][tile][lane] += longint'(latency);
    dma_word_latency_count[c][tile][lane]++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < 2; c++) begin
        for (int b = 0; b < BANKS; b++) owed[c][b].delete();
        arrival[c].delete();
        lanes_left[c].delete();
        lane_used[c].delete();
        quad_read[c].delete();
        granted[c].delete();
        dma_words_owed[c] = 0;
      end
      dma_quad_waiting_channel = -1;
    end else begin
      // RESPONSES
      bit tile_read[2][4];
      for (int c = 0; c < 2; c++) for (int t = 0; t < 4; t++) tile_read[c][t] = 0;
      for (int b = 0; b < BANKS; b++) begin
        automatic logic [RSP_W-1:0] rsp = s_sys_rsp[b*RSP_W+:RSP_W];
        automatic int src = int'(rsp[`TRI_RSP_SRC_LSB+:6]);
        if (s_sys_rsp_valid[b] && (src == `TRI_SRC_DMA0 || src == `TRI_SRC_DMA1)) begin
          automatic int c = src - `TRI_SRC_DMA0;
          if (owed[c][b].size() == 0) begin
            tb_error($sformatf("DMA channel %0d: response from bank %0d with none owed", c, b));
          end else begin
            automatic owed_t o = owed[c][b].pop_front();
            arrival[c][o.quad][o.lane] = cycle;
            dma_words_owed[c]--;
            dma_last_rsp[c] = cycle;
            if (quad_read[c][o.quad]) begin
              tile_read[c][b/BANKS_PER_TILE] = 1;
              count_latency(c, b / BANKS_PER_TILE, o.lane, int'(cycle - granted[c][o.quad]));
            end
            lanes_left[c][o.quad]--;
            if (lanes_left[c][o.quad] == 0) finish_quad(c, o.quad);
          end
        end
      end
      for (int c = 0; c < 2; c++)
      if (tile_read[c][0] && tile_read[c][1] && tile_read[c][2] && tile_read[c][3])
        dma_four_tile_cycles[c]++;

      // DEPARTURES
      dma_quad_waiting_channel = -1;
      if (m_quad_valid) begin
        automatic int c = 0;
        for (int l = 0; l < 4; l++)
        if (m_quad_lane_valid[l]
            && int'(m_quad_req[l*REQ_W+`TRI_REQ_SRC_LSB+:6]) == `TRI_SRC_DMA1)
          c = 1;
        dma_quad_waiting_cycles++;
        if (m_quad_ready) begin
          dma_quad_departures++;
          dma_last_grant[c] = cycle;
        end else begin
          dma_quad_waiting_channel = c;
        end
      end

      // GRANTED QUADS
      if (m_quad_valid && m_quad_ready) begin
        automatic int c = -1;
        automatic int q;
        automatic int lanes = 0;
        for (int l = 0; l < 4; l++) begin
          automatic logic [REQ_W-1:0] req = m_quad_req[l*REQ_W+:REQ_W];
          if (m_quad_lane_valid[l]) c = int'(req[`TRI_REQ_SRC_LSB+:6]) - `TRI_SRC_DMA0;
        end
        if (c == 0 || c == 1) begin
          q = quad_count[c]++;
          for (int l = 0; l < 4; l++) begin
            automatic logic [REQ_W-1:0] req = m_quad_req[l*REQ_W+:REQ_W];
            owed_t o;
            lane_used[c][q][l] = m_quad_lane_valid[l];
            if (!m_quad_lane_valid[l]) continue;
            o.quad = q;
            o.lane = l;
            owed[c][int'(req[`TRI_REQ_BANK_LSB+:5])].push_back(o);
            dma_words_owed[c]++;
            quad_read[c][q] = (req[`TRI_REQ_OP_LSB+:`TRI_OP_W] == `TRI_OP_READ);
            if (quad_read[c][q])
              dma_word_read_cycle[c][(int'(req[`TRI_REQ_BANK_LSB+:5]) << 16)
                                     | int'(req[`TRI_REQ_BANK_LSB+5+:12])] = cycle;
            lanes++;
          end
          lanes_left[c][q] = lanes;
          granted[c][q] = cycle;
          if (quad_read[c].exists(q) && quad_read[c][q]) begin
            if (dma_read_first_grant[c] == 0) dma_read_first_grant[c] = cycle;
            dma_read_last_grant[c] = cycle;
          end
        end
      end
    end
  end
endmodule
