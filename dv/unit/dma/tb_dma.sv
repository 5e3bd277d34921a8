`include "tri_defs.vh"

module tb_dma;
  import tri_tb_pkg::*;

  localparam int NB = `TRI_NUM_BANKS;
  localparam int REQ_W = `TRI_REQ_W;
  localparam int RSP_W = `TRI_RSP_W;
  localparam int RW = `TRI_REGION_W;
  localparam int LANE_DEPTH = `TRI_QUAD_LANE_DEPTH;
  localparam logic [31:0] SPM_END = WINDOW_BASE + 32'h8_0000;
  localparam logic [31:0] EXT0 = 32'h8000_0000;
  localparam logic [31:0] EXT1 = 32'h9000_0000;
  localparam int CHANNEL_READ_BEATS = 128;  // read beats a channel holds between AR and the scratchpad

  // REGISTER WORD OFFSETS
  localparam int R_DESC_PTR = 0;
  localparam int R_CTRL = 1;
  localparam int R_STATUS = 2;
  localparam int R_CUR_DESC = 3;
  localparam int R_IRQ_EN = 4;
  localparam int R_IRQ_STATUS = 5;
  localparam int CH_WORDS = 16;

  // STATUS CODES
  localparam int C_NONE = 0;
  localparam int C_OK = 1;
  localparam int C_RD_SLVERR = 2;
  localparam int C_RD_DECERR = 3;
  localparam int C_WR_SLVERR = 4;
  localparam int C_WR_DECERR = 5;
  localparam int C_SPM_ERR = 6;
  localparam int C_BAD_DESC = 7;
  localparam int C_ABORTED = 8;
  // Read after the descriptor that failed: ABORTED once started, else untouched
  localparam int C_PENDING = -1;

  // Outcome rule of a descriptor that did not finish OK
  localparam int K_OK = 0;
  localparam int K_READ = 1;  // rows before the failing row complete, later rows untouched
  localparam int K_WRITE = 2;  // rows before the failing row complete, the rest either
  localparam int K_NONE = 3;  // nothing transferred
  localparam int K_EITHER = 4;  // every byte old or new

  tb_rng rng;
  longint unsigned abort_cycle[2] = '{64'hFFFF_FFFF_FFFF, 64'hFFFF_FFFF_FFFF};

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;
  always @(negedge clk) cycle++;

  // DUT PORTS
  logic s_reg_valid = 1'b0;
  logic s_reg_write = 1'b0;
  logic [3:0] s_reg_be = '0;
  logic [31:0] s_reg_wdata = '0;
  logic [9:0] s_reg_addr = '0;
  logic [31:0] s_reg_rdata;
  logic [4*RW-1:0] region_cfg = '0;
  logic [1:0] m_ar_valid;
  logic [1:0] m_ar_ready;
  logic [63:0] m_ar_addr;
  logic [15:0] m_ar_len;
  logic [1:0] s_r_valid = '0;
  logic [127:0] s_r_data = '0;
  logic s_r_err = 1'b0;
  logic s_r_decerr = 1'b0;
  logic s_r_last = 1'b0;
  logic m_aw_valid;
  logic m_aw_ready;
  logic m_aw_channel;
  logic [31:0] m_aw_addr;
  logic [7:0] m_aw_len;
  logic m_w_valid;
  logic m_w_ready;
  logic [127:0] m_w_data;
  logic [15:0] m_w_strb;
  logic m_w_last;
  logic [1:0] s_b_valid = '0;
  logic s_b_err = 1'b0;
  logic s_b_decerr = 1'b0;
  logic m_quad_valid;
  logic m_quad_ready;
  logic [1:0] m_quad_tile;
  logic [3:0] m_quad_lane_valid;
  logic [4*REQ_W-1:0] m_quad_req;
  logic [NB-1:0] s_sys_rsp_valid = '0;
  logic [NB*RSP_W-1:0] s_sys_rsp = '0;
  logic [1:0] irq_host_dma;
  logic irq_dma;

  tri_dma #(
      .WINDOW_BASE(WINDOW_BASE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_reg_valid(s_reg_valid),
      .s_reg_write(s_reg_write),
      .s_reg_be(s_reg_be),
      .s_reg_wdata(s_reg_wdata),
      .s_reg_addr(s_reg_addr),
      .s_reg_rdata(s_reg_rdata),
      .region_cfg(region_cfg),
      .m_ar_valid(m_ar_valid),
      .m_ar_ready(m_ar_ready),
      .m_ar_addr(m_ar_addr),
      .m_ar_len(m_ar_len),
      .s_r_valid(s_r_valid),
      .s_r_data(s_r_data),
      .s_r_err(s_r_err),
      .s_r_decerr(s_r_decerr),
      .s_r_last(s_r_last),
      .m_aw_valid(m_aw_valid),
      .m_aw_ready(m_aw_ready),
      .m_aw_channel(m_aw_channel),
      .m_aw_addr(m_aw_addr),
      .m_aw_len(m_aw_len),
      .m_w_valid(m_w_valid),
      .m_w_ready(m_w_ready),
      .m_w_data(m_w_data),
      .m_w_strb(m_w_strb),
      .m_w_last(m_w_last),
      .s_b_valid(s_b_valid),
      .s_b_err(s_b_err),
      .s_b_decerr(s_b_decerr),
      .m_quad_valid(m_quad_valid),
      .m_quad_ready(m_quad_ready),
      .m_quad_tile(m_quad_tile),
      .m_quad_lane_valid(m_quad_lane_valid),
      .m_quad_req(m_quad_req),
      .s_sys_rsp_valid(s_sys_rsp_valid),
      .s_sys_rsp(s_sys_rsp),
      .irq_host_dma(irq_host_dma),
      .irq_dma(irq_dma)
  );

  // AXI MASTER STAND-IN
  // AR and AW are granted into register slices that keep the AXI rules, one
  // AR per cycle round-robin between the channels. R and B are registered
  // once and never refused, as the AXI master does.
  tri_axi_if #(
      .ID_W  (4),
      .DATA_W(128)
  ) axi (
      .clk(clk)
  );

  tri_axi_mem #(
      .ID_W  (4),
      .DATA_W(128)
  ) mem (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (axi)
  );

  longint unsigned r_err_first;  // first R beat with an error in the case
  logic ar_slice_valid;
  logic ar_slice_channel;
  logic [31:0] ar_slice_addr;
  logic [7:0] ar_slice_len;
  logic ar_first;
  logic ar_pick;
  logic aw_slice_valid;
  logic aw_slice_channel;
  logic [31:0] aw_slice_addr;
  logic [7:0] aw_slice_len;

  wire ar_free = !ar_slice_valid || axi.arready;
  wire aw_free = !aw_slice_valid || axi.awready;

  always @* begin
    ar_pick = m_ar_valid[ar_first] ? ar_first : !ar_first;
    m_ar_ready = (rst_n && ar_free && m_ar_valid[ar_pick]) ? (ar_pick ? 2'b10 : 2'b01) : 2'b00;
  end
  assign m_aw_ready = rst_n && aw_free;

  assign axi.arvalid = ar_slice_valid;
  assign axi.araddr = ar_slice_addr;
  assign axi.arlen = ar_slice_len;
  assign axi.arid = ar_slice_channel ? 4'd6 : 4'd4;
  assign axi.arsize = 3'd4;
  assign axi.arburst = BURST_INCR;
  assign axi.arlock = 1'b0;
  assign axi.arcache = 4'b0010;
  assign axi.arprot = 3'b000;
  assign axi.rready = 1'b1;

  assign axi.awvalid = aw_slice_valid;
  assign axi.awaddr = aw_slice_addr;
  assign axi.awlen = aw_slice_len;
  assign axi.awid = aw_slice_channel ? 4'd7 : 4'd5;
  assign axi.awsize = 3'd4;
  assign axi.awburst = BURST_INCR;
  assign axi.awlock = 1'b0;
  assign axi.awcache = 4'b0010;
  assign axi.awprot = 3'b000;
  assign axi.wvalid = m_w_valid;
  assign axi.wdata = m_w_data;
  assign axi.wstrb = m_w_strb;
  assign axi.wlast = m_w_last;
  assign m_w_ready = axi.wready;
  assign axi.bready = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_slice_valid <= 1'b0;
      aw_slice_valid <= 1'b0;
      ar_first <= 1'b0;
      s_r_valid <= '0;
      s_b_valid <= '0;
    end else begin
      if (ar_free) begin
        ar_slice_valid <= m_ar_ready != 0;
        if (m_ar_ready != 0) begin
          ar_slice_channel <= ar_pick;
          ar_slice_addr <= ar_pick ? m_ar_addr[63:32] : m_ar_addr[31:0];
          ar_slice_len <= ar_pick ? m_ar_len[15:8] : m_ar_len[7:0];
          ar_first <= !ar_pick;
        end
      end
      if (aw_free) begin
        aw_slice_valid <= m_aw_valid;
        aw_slice_channel <= m_aw_channel;
        aw_slice_addr <= m_aw_addr;
        aw_slice_len <= m_aw_len;
      end
      if (axi.rvalid && axi.rresp[1] && r_err_first == 0) r_err_first = cycle;
      s_r_valid <= axi.rvalid ? {axi.rid == 4'd6, axi.rid == 4'd4} : 2'b00;
      s_r_data <= axi.rdata;
      s_r_err <= axi.rresp[1];
      s_r_decerr <= axi.rresp[0];
      s_r_last <= axi.rlast;
      s_b_valid <= axi.bvalid ? {axi.bid == 4'd7, axi.bid == 4'd5} : 2'b00;
      s_b_err <= axi.bresp[1];
      s_b_decerr <= axi.bresp[0];
    end
  end

  // HANDSHAKE RULES OF THE DMA OUTPUTS
  // AR, AW and W keep the AXI rules. Quad requests may change while not granted.
  for (genvar c = 0; c < 2; c++) begin : g_ar_rules
    ar_hold :
    assert property (@(posedge clk) disable iff (!rst_n) m_ar_valid[c] && !m_ar_ready[c] |=>
        m_ar_valid[c] && $stable(m_ar_addr[32*c+:32]) && $stable(m_ar_len[8*c+:8]))
    else tb_error($sformatf("channel %0d AR changed before ready", c));
  end

  aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_aw_valid && !m_aw_ready |=>
      m_aw_valid && $stable({m_aw_channel, m_aw_addr, m_aw_len}))
  else tb_error("AW changed before ready");

  w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_w_valid && !m_w_ready |=>
      m_w_valid && $stable({m_w_data, m_w_strb, m_w_last}))
  else
    tb_error($sformatf(
             "W beat changed before ready: valid %0d strb %h last %0d, was strb %h last %0d (abort at %0d/%0d)",
             m_w_valid,
             m_w_strb,
             m_w_last,
             $past(m_w_strb),
             $past(m_w_last),
             abort_cycle[0],
             abort_cycle[1]
             ));

  // Outputs are checked from the second cycle of a reset on, since the first
  // edge of the reset is the one that clears the flops.
  int reset_edges = 0;
  wire reset_seen = reset_edges != 0;
  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_seen |-> !m_quad_valid && m_ar_valid == 2'b00
      && !m_aw_valid && !m_w_valid && irq_host_dma == 2'b00 && !irq_dma)
  else
    tb_error($sformatf(
             "output high in reset: quad %0d ar %b aw %0d w %0d irq %b %0d",
             m_quad_valid,
             m_ar_valid,
             m_aw_valid,
             m_w_valid,
             irq_host_dma,
             irq_dma
             ));

  // The first cycle of a reset is counted here and judged by its own case
  int first_cycle_high;
  string first_cycle_what;
  always @(posedge clk) begin
    if (!rst_n && !reset_seen && cycle > 2 && (m_quad_valid || m_ar_valid != 0 || m_aw_valid || m_w_valid
        || irq_host_dma != 0 || irq_dma)) begin
      first_cycle_high++;
      first_cycle_what = $sformatf(
          "quad %0d ar %b aw %0d w %0d irq_host_dma %b irq_dma %0d",
          m_quad_valid,
          m_ar_valid,
          m_aw_valid,
          m_w_valid,
          irq_host_dma,
          irq_dma
      );
    end
  end

  // AXI MONITOR
  int rd_bursts[2];
  int rd_beats[2];
  int wr_bursts[2];
  int rd_bursts_max, wr_bursts_max, rd_beats_max;
  int ar_count[2];
  int aw_count[2];
  int zero_strobe_beats;
  longint unsigned ar_presented[2];
  longint unsigned aw_presented;
  bit ar_waiting[2];
  bit aw_waiting;
  bit ext_strobed[logic [31:0]];
  logic [31:0] aw_addr_q[$];
  int aw_len_q[$];
  int aw_beat;
  logic [15:0] w_strb_q[$];

  function automatic void check_burst_shape(string what, logic [31:0] addr, logic [7:0] len);
    if (addr[3:0] != 0) tb_error($sformatf("%s address %h not 16-byte aligned", what, addr));
    if (len > 15) tb_error($sformatf("%s length %0d beats", what, len + 1));
    if (32'(addr[7:0]) + 16 * (32'(len) + 1) > 256)
      tb_error($sformatf("%s at %h with %0d beats crosses 256 bytes", what, addr, len + 1));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < 2; c++) begin
        rd_bursts[c] = 0;
        rd_beats[c] = 0;
        ar_waiting[c] = 0;
        wr_bursts[c] = 0;
      end
      aw_waiting = 0;
      aw_addr_q.delete();
      aw_len_q.delete();
      w_strb_q.delete();
      aw_beat = 0;
    end else begin
      // No AR or AW first presented after the cycle that follows the abort; one
      // more cycle is allowed for the sampling of the abort cycle. A request
      // presented before stays until it is taken.
      for (int c = 0; c < 2; c++) begin
        if (m_ar_valid[c] && !ar_waiting[c]) ar_presented[c] = cycle;
        if (m_ar_valid[c] && m_ar_ready[c] && ar_presented[c] > abort_cycle[c] + 2)
          tb_error($sformatf("channel %0d AR at %h presented after the abort", c,
                             c ? m_ar_addr[63:32] : m_ar_addr[31:0]));
        ar_waiting[c] = m_ar_valid[c] && !m_ar_ready[c];
      end
      if (m_aw_valid && !aw_waiting) aw_presented = cycle;
      if (m_aw_valid && m_aw_ready && aw_presented > abort_cycle[m_aw_channel] + 2)
        tb_error($sformatf("channel %0d AW at %h presented after the abort", m_aw_channel, m_aw_addr));
      aw_waiting = m_aw_valid && !m_aw_ready;
      if (m_ar_valid == 2'b11) tb_error("both channels present AR");

      // AR
      if (axi.arvalid && axi.arready) begin
        int c;
        c = int'(ar_slice_channel);
        check_burst_shape($sformatf("channel %0d AR", c), axi.araddr, axi.arlen);
        rd_bursts[c]++;
        rd_beats[c] += int'(axi.arlen) + 1;
        ar_count[c]++;
        if (rd_bursts[0] + rd_bursts[1] > 16)
          tb_error($sformatf("%0d read bursts in flight", rd_bursts[0] + rd_bursts[1]));
        if (rd_beats[c] > CHANNEL_READ_BEATS) tb_error($sformatf("channel %0d holds %0d read beats", c, rd_beats[c]));
        if (rd_bursts[0] + rd_bursts[1] > rd_bursts_max) rd_bursts_max = rd_bursts[0] + rd_bursts[1];
        if (rd_beats[c] > rd_beats_max) rd_beats_max = rd_beats[c];
      end

      // R
      if (axi.rvalid) begin
        int c;
        c = (axi.rid == 4'd6) ? 1 : 0;
        if (axi.rid != 4'd4 && axi.rid != 4'd6) tb_error($sformatf("R beat with ID %0d", axi.rid));
        rd_beats[c]--;
        if (axi.rlast) rd_bursts[c]--;
      end

      // AW
      if (axi.awvalid && axi.awready) begin
        int c;
        c = int'(aw_slice_channel);
        check_burst_shape($sformatf("channel %0d AW", c), axi.awaddr, axi.awlen);
        wr_bursts[c]++;
        aw_count[c]++;
        for (int a = 0; a < 16 * (int'(axi.awlen) + 1); a++)
        if (ext_owner[c].exists(axi.awaddr + 32'(a))) desc_started[c][ext_owner[c][axi.awaddr+32'(a)]] = 1;
        if (wr_bursts[0] + wr_bursts[1] > 8)
          tb_error($sformatf("%0d write bursts in flight", wr_bursts[0] + wr_bursts[1]));
        if (wr_bursts[0] + wr_bursts[1] > wr_bursts_max) wr_bursts_max = wr_bursts[0] + wr_bursts[1];
        aw_addr_q.push_back(axi.awaddr);
        aw_len_q.push_back(int'(axi.awlen));
      end

      // W, matched with the AWs in order
      if (axi.wvalid && axi.wready) w_strb_q.push_back(axi.wstrb);
      while (aw_addr_q.size() > 0 && w_strb_q.size() > 0) begin
        logic [15:0] strb;
        logic [31:0] a;
        strb = w_strb_q.pop_front();
        a = aw_addr_q[0] + 32'(16 * aw_beat);
        if (strb == 0) zero_strobe_beats++;
        for (int j = 0; j < 16; j++) if (strb[j]) ext_strobed[a+j] = 1;
        aw_beat++;
        if (aw_beat > aw_len_q[0]) begin
          aw_beat = 0;
          void'(aw_addr_q.pop_front());
          void'(aw_len_q.pop_front());
        end
      end

      // B
      if (axi.bvalid) begin
        int c;
        c = (axi.bid == 4'd7) ? 1 : 0;
        if (axi.bid != 4'd5 && axi.bid != 4'd7) tb_error($sformatf("B with ID %0d", axi.bid));
        wr_bursts[c]--;
      end
    end
  end

  // BANK SIDE MODEL
  // Stands in for the host path, tri_net and the banks: credits per bank,
  // lane buffers of the credited depth, a word memory per {row, bank},
  // uncorrectable words, random service and response delay, and host words
  // that share the lanes and credits.
  logic [31:0] spm[int];
  bit poisoned[int];
  logic [REQ_W-1:0] lane_q[NB][$];
  int credit[NB];
  int credit_due[NB][$];
  typedef struct {
    longint unsigned due;
    logic [RSP_W-1:0] rsp;
    bit is_read;
  } bank_rsp_t;
  bank_rsp_t rsp_q[NB][$];
  longint unsigned last_due[NB];
  logic [REQ_W-1:0] arrive_q[$];
  logic [15:0] host_lanes = '0;
  bit spm_written[int];  // byte key index * 4 + byte
  // Descriptor that owns each destination byte, and descriptors with a write
  // presented (started)
  int spm_owner[2][int];  // byte key index * 4 + byte
  int ext_owner[2][logic [31:0]];
  bit desc_started[2][int];
  int lane_pending[2][NB];  // DMA requests without a response, per channel
  int quads_accepted;
  int host_words;
  int rsp_to_dma;

  // Settings of the current case
  int accept_pct = 70;
  int max_delay = 6;
  int credit_delay = 0;
  int host_pct = 10;
  int rsp_min_delay = 1;
  // Response shaping: release due responses only every rsp_batch cycles, and
  // delay lane l by 3 * (3 - l) cycles so a quad's words arrive in reverse
  int rsp_batch = 0;
  bit rsp_reverse = 0;
  int all_tile_cycles = 0;  // cycles with DMA read responses from all four tiles
  logic [3:0] read_tiles;
  // DMA reads and writes seen at the banks, by word index
  longint read_seen[int][$];
  longint write_seen[int][$];
  int status_watch = -1;  // index of a DESC_STATUS word whose write triggers an abort
  // A bank whose credits scalar traffic holds: no DMA word to it is granted
  // before hold_until
  int hold_bank = -1;
  longint unsigned hold_until = 0;
  // Quad departures: cycles with a quad offered and cycles with one granted
  longint unsigned quad_offered[2];
  longint unsigned quad_granted[2];
  longint unsigned quad_first[2];
  longint unsigned quad_last[2];
  event status_write;
  event dma_err_rsp;

  function automatic logic [31:0] mem_default(int index);
    return 32'(index) * 32'h9E37_79B9 ^ 32'h5A5A_0F0F;
  endfunction

  function automatic logic [31:0] spm_word(int index);
    return spm.exists(index) ? spm[index] : mem_default(index);
  endfunction

  function automatic logic [RSP_W-1:0] make_rsp(logic [REQ_W-1:0] req, logic [31:0] data,
                                                logic err);
    logic [RSP_W-1:0] rsp;
    rsp = '0;
    rsp[`TRI_RSP_TAG_LSB+:`TRI_TAG_W] = req[`TRI_REQ_TAG_LSB+:`TRI_TAG_W];
    rsp[`TRI_RSP_SRC_LSB+:`TRI_SRC_W] = req[`TRI_REQ_SRC_LSB+:`TRI_SRC_W];
    rsp[`TRI_RSP_CLS_LSB] = req[`TRI_REQ_CLS_LSB];
    rsp[`TRI_RSP_ERR_LSB] = err;
    rsp[`TRI_RSP_DATA_LSB+:32] = data;
    return rsp;
  endfunction

  // Quad grant: a credit for every bank named and no host word on its lanes
  always @* begin
    m_quad_ready = rst_n;
    for (int l = 0; l < 4; l++) begin
      if (m_quad_lane_valid[l]) begin
        int b;
        b = int'(m_quad_req[l*REQ_W+`TRI_REQ_BANK_LSB+:`TRI_BANK_W]);
        if (credit[b] <= 0 || host_lanes[4*m_quad_tile+l]) m_quad_ready = 1'b0;
        if (b == hold_bank && cycle < hold_until) m_quad_ready = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && m_quad_valid) begin
      int c;
      c = 0;
      for (int l = 0; l < 4; l++)
      if (m_quad_lane_valid[l] && m_quad_req[l*REQ_W+`TRI_REQ_SRC_LSB+:`TRI_SRC_W] == `TRI_SRC_DMA1)
        c = 1;
      quad_offered[c]++;
      if (m_quad_ready) begin
        if (quad_granted[c] == 0) quad_first[c] = cycle;
        quad_granted[c]++;
        quad_last[c] = cycle;
      end
    end
    if (rst_n && m_quad_valid && m_quad_ready) begin
      quads_accepted++;
      if (m_quad_lane_valid == 0) tb_error("quad request with no lane valid");
      for (int l = 0; l < 4; l++) begin
        if (m_quad_lane_valid[l]) begin
          logic [REQ_W-1:0] req;
          logic [4:0] b;
          logic [5:0] src;
          logic [3:0] op;
          logic [3:0] be;
          req = m_quad_req[l*REQ_W+:REQ_W];
          b = req[`TRI_REQ_BANK_LSB+:`TRI_BANK_W];
          src = req[`TRI_REQ_SRC_LSB+:`TRI_SRC_W];
          op = req[`TRI_REQ_OP_LSB+:`TRI_OP_W];
          be = req[`TRI_REQ_BE_LSB+:4];
          if (b[4:3] != m_quad_tile || int'(b[1:0]) != l)
            tb_error($sformatf("bank %0d on lane %0d of tile %0d", b, l, m_quad_tile));
          if (src != `TRI_SRC_DMA0 && src != `TRI_SRC_DMA1)
            tb_error($sformatf("quad word from source %0d", src));
          if (req[`TRI_REQ_CLS_LSB] != `TRI_CLS_BULK) tb_error("quad word in the scalar class");
          if (op != `TRI_OP_READ && op != `TRI_OP_WRITE) tb_error($sformatf("quad word op %0d", op));
          if (op == `TRI_OP_WRITE && be == 0) tb_error("quad write without byte enables");
          if (op == `TRI_OP_WRITE && int'(req[`TRI_REQ_INDEX_LSB+:`TRI_INDEX_W]) == status_watch)
            ->status_write;
          arrive_q.push_back(req);
        end
      end
    end
  end

  always @(negedge clk) begin
    logic [NB-1:0] rsp_valid;
    logic [NB*RSP_W-1:0] rsp;
    rsp_valid = '0;
    rsp = '0;
    if (!rst_n) begin
      for (int b = 0; b < NB; b++) begin
        lane_q[b].delete();
        rsp_q[b].delete();
        credit_due[b].delete();
        credit[b] = LANE_DEPTH;
        last_due[b] = 0;
        lane_pending[0][b] = 0;
        lane_pending[1][b] = 0;
      end
      arrive_q.delete();
      host_lanes = '0;
    end else begin
      // Requests granted at the last edge
      while (arrive_q.size() > 0) begin
        logic [REQ_W-1:0] req;
        int b;
        int c;
        req = arrive_q.pop_front();
        b = int'(req[`TRI_REQ_BANK_LSB+:`TRI_BANK_W]);
        c = (req[`TRI_REQ_SRC_LSB+:`TRI_SRC_W] == `TRI_SRC_DMA1) ? 1 : 0;
        credit[b]--;
        lane_pending[c][b]++;
        if (credit[b] < 0) tb_error($sformatf("bank %0d lane buffer overflow", b));
        if (req[`TRI_REQ_OP_LSB+:`TRI_OP_W] == `TRI_OP_READ)
          read_seen[int'(req[`TRI_REQ_INDEX_LSB+:`TRI_INDEX_W])].push_back(cycle);
        else write_seen[int'(req[`TRI_REQ_INDEX_LSB+:`TRI_INDEX_W])].push_back(cycle);
        if (req[`TRI_REQ_OP_LSB+:`TRI_OP_W] == `TRI_OP_WRITE) begin
          int index;
          index = int'(req[`TRI_REQ_INDEX_LSB+:`TRI_INDEX_W]);
          for (int j = 0; j < 4; j++) begin
            if (req[`TRI_REQ_BE_LSB+j]) begin
              spm_written[4*index+j] = 1;
              if (spm_owner[c].exists(4 * index + j)) desc_started[c][spm_owner[c][4*index+j]] = 1;
            end
          end
        end
        lane_q[b].push_back(req);
      end

      // Host words take a lane and a credit ahead of the DMA
      host_lanes = '0;
      if (rng.percent(host_pct)) begin
        int b;
        b = int'(rng.below(NB));
        if (credit[b] > 0) begin
          logic [REQ_W-1:0] req;
          req = '0;
          req[`TRI_REQ_SRC_LSB+:`TRI_SRC_W] = `TRI_SRC_HOST;
          req[`TRI_REQ_CLS_LSB] = `TRI_CLS_BULK;
          req[`TRI_REQ_TAG_LSB+:`TRI_TAG_W] = 5'(rng.next());
          req[`TRI_REQ_INDEX_LSB+:`TRI_INDEX_W] = {12'(4000 + rng.below(96)), 5'(b)};
          req[`TRI_REQ_OP_LSB+:`TRI_OP_W] = `TRI_OP_READ;
          credit[b]--;
          lane_q[b].push_back(req);
          host_lanes[4*(b>>3)+(b&3)] = 1'b1;
          host_words++;
        end
      end

      // Bank service, in order per bank
      for (int b = 0; b < NB; b++) begin
        if (lane_q[b].size() > 0 && rng.percent(accept_pct)) begin
          logic [REQ_W-1:0] req;
          int index;
          logic [31:0] data;
          logic [3:0] be;
          logic err;
          bank_rsp_t r;
          req = lane_q[b].pop_front();
          credit_due[b].push_back(cycle + credit_delay);
          index = int'(req[`TRI_REQ_INDEX_LSB+:`TRI_INDEX_W]);
          be = req[`TRI_REQ_BE_LSB+:4];
          data = 0;
          err = 0;
          if (req[`TRI_REQ_OP_LSB+:`TRI_OP_W] == `TRI_OP_WRITE) begin
            if (be == 4'hF) begin
              spm[index] = req[`TRI_REQ_DATA_LSB+:32];
              poisoned.delete(index);
            end else if (poisoned.exists(index)) begin
              err = 1;
            end else begin
              logic [31:0] word;
              word = spm_word(index);
              for (int j = 0; j < 4; j++)
              if (be[j]) word[8*j+:8] = req[`TRI_REQ_DATA_LSB+8*j+:8];
              spm[index] = word;
            end
          end else begin
            data = spm_word(index);
            err  = poisoned.exists(index);
          end
          r.due = cycle + rsp_min_delay + rng.below(max_delay + 1);
          if (rsp_reverse) r.due += 3 * (3 - (b & 3));
          if (r.due <= last_due[b]) r.due = last_due[b] + 1;
          last_due[b] = r.due;
          r.rsp = make_rsp(req, data, err);
          r.is_read = (req[`TRI_REQ_OP_LSB+:`TRI_OP_W] == `TRI_OP_READ);
          rsp_q[b].push_back(r);
        end
      end

      // Responses, one per bank and cycle
      read_tiles = '0;
      for (int b = 0; b < NB; b++) begin
        if (rsp_q[b].size() > 0 && rsp_q[b][0].due <= cycle &&
            (rsp_batch == 0 || cycle % rsp_batch == 0)) begin
          bank_rsp_t r;
          logic [5:0] src;
          r = rsp_q[b].pop_front();
          rsp_valid[b] = 1'b1;
          if (r.is_read && r.rsp[`TRI_RSP_SRC_LSB+:`TRI_SRC_W] != `TRI_SRC_HOST) read_tiles[b>>3] = 1'b1;
          rsp[b*RSP_W+:RSP_W] = r.rsp;
          src = r.rsp[`TRI_RSP_SRC_LSB+:`TRI_SRC_W];
          if (src != `TRI_SRC_HOST) begin
            lane_pending[src==`TRI_SRC_DMA1][b]--;
            rsp_to_dma++;
            if (r.rsp[`TRI_RSP_ERR_LSB]) ->dma_err_rsp;
          end
        end
      end

      // Read responses to the DMA from every tile in one cycle
      if (read_tiles == 4'hF) all_tile_cycles++;

      // Credits return one per bank and cycle
      for (int b = 0; b < NB; b++) begin
        if (credit_due[b].size() > 0 && credit_due[b][0] <= cycle) begin
          void'(credit_due[b].pop_front());
          credit[b]++;
        end
      end
    end
    s_sys_rsp_valid = rsp_valid;
    s_sys_rsp = rsp;
  end

  // SCRATCHPAD MAPPING (interface specification)
  function automatic int spm_index(logic [31:0] addr);
    logic [18:0] offset;
    logic [16:0] w;
    logic [4:0] bank;
    offset = 19'(addr - WINDOW_BASE);
    w = offset[18:2];
    bank = w[4:0];
    for (int r = 0; r < 4; r++) begin
      logic [RW-1:0] cfg;
      logic [11:0] base, limit;
      int k;
      cfg = region_cfg[r*RW+:RW];
      limit = cfg[`TRI_REGION_LIMIT_LSB+:12];
      base = cfg[`TRI_REGION_BASE_LSB+:12];
      k = int'(cfg[`TRI_REGION_K_LSB+:4]);
      if (cfg[`TRI_REGION_EN_LSB] && k >= 4 && k <= 14 && offset[18:7] >= base
          && offset[18:7] < limit) begin
        bank = w[4:0] ^ 5'(w >> (k - 2));
        break;
      end
    end
    return int'({w[16:5], bank});
  endfunction

  function automatic logic [7:0] spm_byte(logic [31:0] addr);
    logic [31:0] word;
    word = spm_word(spm_index(addr));
    return word[8*addr[1:0]+:8];
  endfunction

  function automatic void spm_store_byte(logic [31:0] addr, logic [7:0] value);
    int index;
    logic [31:0] word;
    index = spm_index(addr);
    word = spm_word(index);
    word[8*addr[1:0]+:8] = value;
    spm[index] = word;
  endfunction

  function automatic void spm_store_word(logic [31:0] addr, logic [31:0] value);
    spm[spm_index(addr)] = value;
    poisoned.delete(spm_index(addr));
  endfunction

  // REFERENCE MODEL
  // Walks a chain over copies of both memories, from the descriptor rules of
  // the interface specification. Error windows of the memory model and
  // uncorrectable words give the expected codes.
  logic [31:0] model_spm[int];
  bit model_poison[int];
  logic [7:0] model_ext[logic [31:0]];

  typedef struct {
    int chan;
    int desc;
    bit on_spm;
    logic [31:0] addr;
    logic [7:0] old_value;
    logic [7:0] new_value;
    int row;
  } dest_byte_t;

  dest_byte_t dest_bytes[$];
  logic [31:0] chain_ptr[2][$];
  int chain_code[2][$];
  int chain_kind[2][$];
  int chain_fail_row[2][$];
  bit chain_irq[2][$];
  logic [31:0] chain_status_old[2][$];

  function automatic logic [31:0] model_word(int index);
    return model_spm.exists(index) ? model_spm[index] : mem_default(index);
  endfunction

  function automatic logic [7:0] model_spm_byte(logic [31:0] addr);
    logic [31:0] word;
    word = model_word(spm_index(addr));
    return word[8*addr[1:0]+:8];
  endfunction

  function automatic logic [7:0] model_ext_byte(logic [31:0] addr);
    return model_ext.exists(addr) ? model_ext[addr] : 8'h00;
  endfunction

  function automatic void model_snapshot();
    model_spm = spm;
    model_poison = poisoned;
    model_ext = mem.mem;
    dest_bytes.delete();
    spm_written.delete();
    ext_strobed.delete();
    for (int c = 0; c < 2; c++) begin
      spm_owner[c].delete();
      ext_owner[c].delete();
      desc_started[c].delete();
      chain_ptr[c].delete();
      chain_code[c].delete();
      chain_kind[c].delete();
      chain_fail_row[c].delete();
      chain_irq[c].delete();
      chain_status_old[c].delete();
    end
  endfunction

  function automatic logic [1:0] ext_resp(logic [31:0] beat);
    if (beat >= mem.decerr_lo && beat < mem.decerr_hi) return RESP_DECERR;
    if (beat >= mem.slverr_lo && beat < mem.slverr_hi) return RESP_SLVERR;
    return RESP_OKAY;
  endfunction

  function automatic bit spm_range_ok(logic [31:0] start, int row_bytes, int rows, int stride);
    longint first, last;
    first = longint'(start);
    last  = first + longint'(rows - 1) * longint'(stride);
    if (first < longint'(WINDOW_BASE) || first + row_bytes > longint'(SPM_END)) return 0;
    if (last < longint'(WINDOW_BASE) || last + row_bytes > longint'(SPM_END)) return 0;
    return 1;
  endfunction

  function automatic void model_chain(int c, logic [31:0] first_ptr);
    logic [31:0] ptr;
    int guard;
    int pending;  // descriptors read after a transfer error, at most two
    ptr = WINDOW_BASE + first_ptr;
    guard = 0;
    pending = 0;
    forever begin
      logic [31:0] word[8];
      logic [31:0] src, dst, next_word;
      int row_bytes, rows, src_stride, dst_stride;
      bit dir, irq, bad, desc_err;
      int code, kind, fail_row, d;
      d = chain_ptr[c].size();
      desc_err = 0;
      for (int i = 0; i < 8; i++) begin
        word[i] = model_word(spm_index(ptr + 4 * i));
        if (i < 7 && model_poison.exists(spm_index(ptr + 4 * i))) desc_err = 1;
      end
      src = word[0];
      dst = word[1];
      row_bytes = int'(word[2][15:0]);
      rows = int'(word[2][31:16]);
      src_stride = int'($signed(word[3]));
      dst_stride = int'($signed(word[4]));
      dir = word[5][0];
      irq = word[5][1];
      next_word = word[6];
      chain_ptr[c].push_back(ptr - WINDOW_BASE);
      chain_irq[c].push_back(irq);
      chain_status_old[c].push_back(word[7]);
      code = C_OK;
      kind = K_OK;
      fail_row = 0;
      bad = row_bytes == 0 || rows == 0;
      if (next_word[0] && (next_word[31:19] != 0 || next_word[4:1] != 0)) bad = 1;
      if (!bad) begin
        if (dir == 0) bad = !spm_range_ok(dst, row_bytes, rows, dst_stride);
        else bad = !spm_range_ok(src, row_bytes, rows, src_stride);
      end
      if (pending > 0 && (desc_err || bad)) begin
        code = C_PENDING;
        kind = K_NONE;
      end else if (desc_err) begin
        code = C_SPM_ERR;
        kind = K_NONE;
      end else if (bad) begin
        code = C_BAD_DESC;
        kind = K_NONE;
      end else begin
        if (pending > 0) begin
          code = C_PENDING;
          kind = K_NONE;
        end
        // First failing source beat or destination burst, in transfer order
        for (int r = 0; r < rows && code == C_OK; r++) begin
          logic [31:0] s, t;
          s = src + 32'(r * src_stride);
          t = dst + 32'(r * dst_stride);
          if (dir == 0) begin
            for (logic [31:0] beat = s & ~32'hF; beat <= ((s + 32'(row_bytes - 1)) & ~32'hF);
                 beat += 16) begin
              logic [1:0] resp;
              resp = ext_resp(beat);
              if (resp != RESP_OKAY) begin
                code = (resp == RESP_DECERR) ? C_RD_DECERR : C_RD_SLVERR;
                kind = K_READ;
                fail_row = r;
                break;
              end
            end
            // A sub-word write to an uncorrectable word
            if (code == C_OK) begin
              for (logic [31:0] a = t & ~32'h3; a <= ((t + 32'(row_bytes - 1)) & ~32'h3); a += 4) begin
                bit partial;
                partial = (a < t) || (a + 3 > t + 32'(row_bytes - 1));
                if (partial && model_poison.exists(spm_index(a))) begin
                  code = C_SPM_ERR;
                  kind = K_WRITE;
                  fail_row = r;
                  break;
                end
              end
            end
          end else begin
            for (logic [31:0] a = s & ~32'h3; a <= ((s + 32'(row_bytes - 1)) & ~32'h3); a += 4) begin
              if (model_poison.exists(spm_index(a))) begin
                code = C_SPM_ERR;
                kind = K_READ;
                fail_row = r;
                break;
              end
            end
            if (code == C_OK) begin
              for (logic [31:0] beat = t & ~32'hF; beat <= ((t + 32'(row_bytes - 1)) & ~32'hF);
                   beat += 16) begin
                logic [1:0] resp;
                resp = ext_resp(beat);
                if (resp != RESP_OKAY) begin
                  code = (resp == RESP_DECERR) ? C_WR_DECERR : C_WR_SLVERR;
                  kind = K_WRITE;
                  fail_row = r;
                  break;
                end
              end
            end
          end
        end

        // Destination bytes, with the value before the descriptor and after it
        for (int r = 0; r < rows; r++) begin
          logic [31:0] s, t;
          s = src + 32'(r * src_stride);
          t = dst + 32'(r * dst_stride);
          for (int i = 0; i < row_bytes; i++) begin
            dest_byte_t e;
            logic [7:0] value;
            value = (dir == 0) ? model_ext_byte(s + 32'(i)) : model_spm_byte(s + 32'(i));
            e.chan = c;
            e.desc = d;
            e.on_spm = (dir == 0);
            e.addr = t + 32'(i);
            e.old_value = (dir == 0) ? model_spm_byte(t + 32'(i)) : model_ext_byte(t + 32'(i));
            e.new_value = value;
            e.row = r;
            if (e.on_spm) spm_owner[c][4*spm_index(e.addr)+int'(e.addr[1:0])] = d;
            else ext_owner[c][e.addr] = d;
            if (code == C_OK) begin
              if (dir == 0) begin
                int index;
                logic [31:0] w;
                logic [31:0] a;
                a = t + 32'(i);
                index = spm_index(a);
                w = model_word(index);
                w[8*a[1:0]+:8] = value;
                model_spm[index] = w;
              end else begin
                model_ext[t+32'(i)] = value;
              end
            end
            dest_bytes.push_back(e);
          end
        end
      end
      chain_code[c].push_back(code);
      chain_kind[c].push_back(kind);
      chain_fail_row[c].push_back(fail_row);
      if (code != C_PENDING) begin
        model_spm[spm_index(ptr + 32'h1C)] = 32'(code);
        model_poison.delete(spm_index(ptr + 32'h1C));
      end
      guard++;
      // After an error in a transfer the next two descriptors may have been
      // read ahead and started, so they are followed as pending.
      if (code != C_OK) begin
        if (code == C_PENDING || kind == K_READ || kind == K_WRITE) pending++;
        else break;
      end
      if (pending > 2 || !next_word[0] || guard > 64) break;
      ptr = WINDOW_BASE + {13'd0, next_word[18:5], 5'd0};
    end
  endfunction

  // REGISTER PORT
  semaphore reg_lock = new(1);

  task automatic reg_access(bit write, int word, logic [31:0] wdata, logic [3:0] be,
                            output logic [31:0] rdata);
    reg_lock.get(1);
    @(negedge clk);
    s_reg_valid = 1'b1;
    s_reg_write = write;
    s_reg_addr = 10'(word);
    s_reg_wdata = wdata;
    s_reg_be = be;
    #4;
    rdata = s_reg_rdata;
    @(negedge clk);
    s_reg_valid = 1'b0;
    s_reg_write = 1'b0;
    reg_lock.put(1);
  endtask

  task automatic reg_write(int c, int reg_word, logic [31:0] value, logic [3:0] be = 4'hF);
    logic [31:0] unused;
    reg_access(1, CH_WORDS * c + reg_word, value, be, unused);
  endtask

  task automatic reg_read(int c, int reg_word, output logic [31:0] value);
    reg_access(0, CH_WORDS * c + reg_word, 0, 4'hF, value);
  endtask

  task automatic abort(int c);
    reg_lock.get(1);
    @(negedge clk);
    s_reg_valid = 1'b1;
    s_reg_write = 1'b1;
    s_reg_addr = 10'(CH_WORDS * c + R_CTRL);
    s_reg_wdata = 32'h2;
    s_reg_be = 4'hF;
    abort_cycle[c] = cycle;
    @(negedge clk);
    s_reg_valid = 1'b0;
    s_reg_write = 1'b0;
    reg_lock.put(1);
  endtask

  // CASE BOOKKEEPING
  int cases_passed, cases_failed;
  string case_name;
  longint unsigned seed = 1;
  longint unsigned case_start;

  task automatic begin_case(string name);
    case_name = name;
    case_errors = 0;
    case_start = cycle;
    tb_info($sformatf("case %s", name));
  endtask

  task automatic end_case();
    if (case_errors == 0) begin
      cases_passed++;
      $display("CASE %s: PASS (%0d cycles)", case_name, cycle - case_start);
    end else begin
      cases_failed++;
      $display("CASE %s: FAIL (%0d errors)", case_name, case_errors);
    end
  endtask

  task automatic do_reset(int cycles = 6);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // Default settings and clean memories between cases
  task automatic case_setup();
    rsp_batch = 0;
    rsp_reverse = 0;
    all_tile_cycles = 0;
    read_seen.delete();
    write_seen.delete();
    accept_pct = 70;
    max_delay = 6;
    credit_delay = 0;
    host_pct = 10;
    rsp_min_delay = 1;
    status_watch = -1;
    hold_bank = -1;
    hold_until = 0;
    r_err_first = 0;
    for (int c = 0; c < 2; c++) begin
      quad_offered[c] = 0;
      quad_granted[c] = 0;
      quad_first[c] = 0;
      quad_last[c] = 0;
    end
    mem.latency = 120;
    mem.jitter = 8;
    mem.stall = 20;
    mem.slverr_lo = 0;
    mem.slverr_hi = 0;
    mem.decerr_lo = 0;
    mem.decerr_hi = 0;
    region_cfg = '0;
    spm.delete();
    poisoned.delete();
    setup_addr.delete();
    setup_value.delete();
    setup_is_word.delete();
    mem.clear_all();
    spm_written.delete();
    ext_strobed.delete();
    abort_cycle[0] = 64'hFFFF_FFFF_FFFF;
    abort_cycle[1] = 64'hFFFF_FFFF_FFFF;
  endtask

  // DESCRIPTORS AND DATA
  // Setup writes are queued and applied in one place, which keeps the
  // simulation model small.
  logic [31:0] setup_addr[$];
  logic [31:0] setup_value[$];
  bit setup_is_word[$];

  task automatic put_desc(logic [31:0] ptr, logic [31:0] src, logic [31:0] dst, int row_bytes,
                          int rows, int src_stride, int dst_stride, bit dir, bit irq,
                          logic [31:0] next);
    logic [31:0] words[8];
    words[0] = src;
    words[1] = dst;
    words[2] = {16'(rows), 16'(row_bytes)};
    words[3] = 32'(src_stride);
    words[4] = 32'(dst_stride);
    words[5] = (rng.next() & 32'hFFFF_FFFC) | {30'd0, irq, dir};
    words[6] = next;
    words[7] = 32'hEE00_0000 | (rng.next() & 32'hFF);
    for (int i = 0; i < 8; i++) begin
      setup_addr.push_back(WINDOW_BASE + ptr + 32'(4 * i));
      setup_value.push_back(words[i]);
      setup_is_word.push_back(1);
    end
  endtask

  function automatic void apply_setup();
    while (setup_addr.size() > 0) begin
      logic [31:0] a, v;
      a = setup_addr.pop_front();
      v = setup_value.pop_front();
      if (setup_is_word.pop_front()) spm_store_word(a, v);
      else spm_store_byte(a, 8'(v));
    end
  endfunction

  function automatic logic [31:0] link(logic [31:0] ptr);
    return ptr | 32'h1;
  endfunction

  // Random bytes over the source rows, on either side
  task automatic fill_rows(bit on_spm, logic [31:0] start, int row_bytes, int rows, int stride);
    for (int r = 0; r < rows; r++) begin
      logic [31:0] s;
      s = start + 32'(r * stride);
      for (int i = 0; i < row_bytes; i++) begin
        if (on_spm) begin
          setup_addr.push_back(s + 32'(i));
          setup_value.push_back(32'(rng.next()));
          setup_is_word.push_back(0);
        end else begin
          mem.write_byte(s + 32'(i), 8'(rng.next()));
        end
      end
    end
  endtask

  // Start a channel and wait until BUSY falls
  task automatic start(int c, logic [31:0] ptr, logic [1:0] irq_en = 2'b11);
    reg_write(c, R_IRQ_EN, 32'(irq_en));
    reg_write(c, R_IRQ_STATUS, 32'h3);
    reg_write(c, R_DESC_PTR, ptr);
    reg_write(c, R_CTRL, 32'h1);
  endtask

  task automatic wait_idle(int c, longint unsigned limit, output bit done);
    logic [31:0] status;
    longint unsigned begin_cycle;
    bit aborted;
    begin_cycle = cycle;
    done = 0;
    aborted = 0;
    while (cycle - begin_cycle < limit) begin
      repeat (20) @(negedge clk);
      reg_read(c, R_STATUS, status);
      if (abort_cycle[c] != 64'hFFFF_FFFF_FFFF && cycle > abort_cycle[c] + 2 && status[0]
          && !status[1])
        tb_error($sformatf("channel %0d busy without ABORTING after the abort", c));
      if (!status[0]) begin
        done = 1;
        break;
      end
    end
    if (!done) begin
      int pending;
      pending = 0;
      for (int b = 0; b < NB; b++) pending += lane_pending[c][b];
      tb_error($sformatf(
               "channel %0d still busy after %0d cycles: STATUS %h, in flight %0d read and %0d write bursts, %0d read beats, %0d lane words, %0d AXI bursts in the memory, AR %b AW %0d W %0d",
               c,
               limit,
               status,
               rd_bursts[c],
               wr_bursts[c],
               rd_beats[c],
               pending,
               mem.outstanding(),
               m_ar_valid,
               m_aw_valid,
               m_w_valid
               ));
    end
  endtask

  // CHECKS
  // Compares every byte the model knows on both sides, applies the outcome
  // rules of the descriptors that did not finish OK, and checks the channel
  // registers and interrupt lines.
  task automatic check_chain(int c, bit aborted);
    logic [31:0] status, cur, irq_status, irq_en;
    int stop;
    int last;
    int fail;
    int first_aborted;
    int expect_stop;
    bit done_irq;
    reg_read(c, R_STATUS, status);
    reg_read(c, R_CUR_DESC, cur);
    reg_read(c, R_IRQ_STATUS, irq_status);
    reg_read(c, R_IRQ_EN, irq_en);
    last = chain_ptr[c].size() - 1;
    stop = -1;
    foreach (chain_ptr[c][i]) if (chain_ptr[c][i] == cur) stop = i;
    if (status[1:0] != 2'b00) tb_error($sformatf("channel %0d STATUS %h after the chain", c, status));
    if (stop < 0) begin
      tb_error($sformatf("channel %0d CUR_DESC %h names no descriptor of the chain", c, cur));
      return;
    end

    // First descriptor that fails in the model
    fail = -1;
    foreach (chain_code[c][d]) if (fail < 0 && chain_code[c][d] != C_OK) fail = d;

    // Descriptor status words, in chain order. Every started descriptor gets
    // its status: OK up to the failing one, its code there, ABORTED after it.
    // After an abort the written ones read OK up to some descriptor and
    // ABORTED from there on, and only started ones follow the first ABORTED.
    done_irq = 0;
    first_aborted = -1;
    expect_stop = fail < 0 ? last : fail;
    for (int d = 0; d < chain_ptr[c].size(); d++) begin
      logic [31:0] got;
      bit started;
      got = spm_word(spm_index(WINDOW_BASE + chain_ptr[c][d] + 32'h1C));
      started = desc_started[c].exists(d);
      if (aborted) begin
        if (d <= stop) begin
          if (got == 32'(C_ABORTED)) begin
            if (first_aborted < 0) first_aborted = d;
            else if (!started)
              tb_error($sformatf("channel %0d descriptor %0d ABORTED after descriptor %0d without a write",
                                 c, d, first_aborted));
            chain_kind[c][d] = K_EITHER;
          end else if (got == 32'(chain_code[c][d]) && first_aborted < 0) begin
            if (got == 32'(C_OK) && chain_irq[c][d]) done_irq = 1;
          end else begin
            tb_error($sformatf("channel %0d descriptor %0d aborted: DESC_STATUS %h", c, d, got));
          end
        end else begin
          if (got != chain_status_old[c][d])
            tb_error($sformatf("channel %0d descriptor %0d after the abort: DESC_STATUS %h", c, d, got));
          if (started) tb_error($sformatf("channel %0d descriptor %0d started but got no status", c, d));
          chain_kind[c][d] = K_NONE;
        end
      end else begin
        int expect_code;
        expect_code = chain_code[c][d];
        if (expect_code == C_PENDING) begin
          if (started) begin
            expect_code = C_ABORTED;
            chain_kind[c][d] = K_EITHER;
            expect_stop = d;
          end else begin
            chain_kind[c][d] = K_NONE;
            if (got != chain_status_old[c][d])
              tb_error($sformatf("channel %0d descriptor %0d read ahead, not started: DESC_STATUS %h",
                                 c, d, got));
            continue;
          end
        end
        if (got != 32'(expect_code))
          tb_error($sformatf(
                   "channel %0d descriptor %0d at %h: DESC_STATUS %h, expected %h",
                   c,
                   d,
                   chain_ptr[c][d],
                   got,
                   expect_code
                   ));
        if (expect_code == C_OK && chain_irq[c][d]) done_irq = 1;
      end
    end
    if (!aborted && stop != expect_stop)
      tb_error($sformatf("channel %0d CUR_DESC names descriptor %0d, expected %0d", c, stop, expect_stop));

    // Channel registers
    begin
      int final_code;
      final_code = aborted ? C_ABORTED : (fail < 0 ? C_OK : chain_code[c][fail]);
      if (int'(status[15:8]) != final_code)
        tb_error($sformatf("channel %0d STATUS.CODE %0d, expected %0d", c, status[15:8], final_code));
      if (irq_status[0] != done_irq)
        tb_error($sformatf("channel %0d IRQ_STATUS.DONE %0d, expected %0d", c, irq_status[0],
                           done_irq));
      if (irq_status[1] != (final_code != C_OK))
        tb_error($sformatf("channel %0d IRQ_STATUS.ERROR %0d with code %0d", c, irq_status[1],
                           final_code));
      if (irq_host_dma[c] != |(irq_status[1:0] & irq_en[1:0]))
        tb_error($sformatf("irq_host_dma[%0d] %0d with IRQ_STATUS %h and IRQ_EN %h", c,
                           irq_host_dma[c], irq_status, irq_en));
      if (irq_dma != |irq_host_dma) tb_error("irq_dma is not the OR of both lines");
    end

    // Nothing of the channel left in flight
    if (rd_bursts[c] != 0 || wr_bursts[c] != 0)
      tb_error($sformatf("channel %0d idle with %0d read and %0d write bursts in flight", c,
                         rd_bursts[c], wr_bursts[c]));
    for (int b = 0; b < NB; b++)
    if (lane_pending[c][b] != 0)
      tb_error($sformatf("channel %0d idle with %0d requests on bank %0d", c, lane_pending[c][b], b));
  endtask

  // Both memories against the model; bytes under an outcome rule are
  // checked by the rule instead.
  task automatic check_images();
    bit ruled_spm[int];
    bit ruled_ext[logic [31:0]];
    bit dest_spm[int];
    bit dest_ext[logic [31:0]];
    int spm_bad, ext_bad, rule_bad;
    spm_bad = 0;
    ext_bad = 0;
    rule_bad = 0;
    foreach (dest_bytes[i]) begin
      dest_byte_t e;
      e = dest_bytes[i];
      if (e.on_spm) dest_spm[4*spm_index(e.addr)+int'(e.addr[1:0])] = 1;
      else dest_ext[e.addr] = 1;
      if (chain_kind[e.chan][e.desc] != K_OK) begin
        if (e.on_spm) ruled_spm[4*spm_index(e.addr)+int'(e.addr[1:0])] = 1;
        else ruled_ext[e.addr] = 1;
      end
    end
    for (int c = 0; c < 2; c++)
    foreach (chain_ptr[c][d]) begin
      int index;
      index = spm_index(WINDOW_BASE + chain_ptr[c][d] + 32'h1C);
      for (int j = 0; j < 4; j++) begin
        dest_spm[4*index+j] = 1;
        ruled_spm[4*index+j] = 1;
      end
    end

    // Outcome rules
    foreach (dest_bytes[i]) begin
      dest_byte_t e;
      int kind;
      int fail_row;
      logic [7:0] got;
      bit ok;
      e = dest_bytes[i];
      kind = chain_kind[e.chan][e.desc];
      fail_row = chain_fail_row[e.chan][e.desc];
      if (kind == K_OK) continue;
      got = e.on_spm ? spm_byte(e.addr) : mem.read_byte(e.addr);
      case (kind)
        K_READ:
        ok = (e.row < fail_row) ? got == e.new_value :
            (e.row > fail_row) ? got == e.old_value : (got == e.new_value || got == e.old_value);
        K_WRITE: ok = (e.row < fail_row) ? got == e.new_value : (got == e.new_value || got == e.old_value);
        K_NONE: ok = got == e.old_value;
        default: ok = got == e.new_value || got == e.old_value;
      endcase
      if (!ok) begin
        rule_bad++;
        if (rule_bad <= 8)
          tb_error($sformatf(
                   "channel %0d descriptor %0d row %0d %s byte %h: %h, old %h, new %h (rule %0d)",
                   e.chan,
                   e.desc,
                   e.row,
                   e.on_spm ? "scratchpad" : "external",
                   e.addr,
                   got,
                   e.old_value,
                   e.new_value,
                   kind
                   ));
      end
    end

    // Scratchpad words
    foreach (model_spm[index]) begin
      logic [31:0] got, want;
      got  = spm_word(index);
      want = model_spm[index];
      for (int j = 0; j < 4; j++) begin
        if (ruled_spm.exists(4 * index + j)) continue;
        if (got[8*j+:8] !== want[8*j+:8]) begin
          spm_bad++;
          if (spm_bad <= 8)
            tb_error($sformatf(
                     "scratchpad row %0d bank %0d byte %0d: %h, expected %h",
                     index >> 5,
                     index & 31,
                     j,
                     got[8*j+:8],
                     want[8*j+:8]
                     ));
        end
      end
    end
    foreach (spm[index]) begin
      bit ruled;
      ruled = 0;
      for (int j = 0; j < 4; j++) if (ruled_spm.exists(4 * index + j)) ruled = 1;
      if (!ruled && !model_spm.exists(index) && spm[index] !== mem_default(index)) begin
        spm_bad++;
        if (spm_bad <= 8) tb_error($sformatf("scratchpad word %0d written outside the model", index));
      end
    end

    // External bytes
    foreach (model_ext[a]) begin
      if (ruled_ext.exists(a)) continue;
      if (mem.read_byte(a) !== model_ext[a]) begin
        ext_bad++;
        if (ext_bad <= 8)
          tb_error($sformatf("external byte %h: %h, expected %h", a, mem.read_byte(a), model_ext[a]));
      end
    end
    foreach (mem.mem[a]) begin
      if (!model_ext.exists(a) && !ruled_ext.exists(a) && mem.mem[a] !== 8'h00) begin
        ext_bad++;
        if (ext_bad <= 8) tb_error($sformatf("external byte %h written outside the model", a));
      end
    end

    // Enables and strobes only on destination bytes
    foreach (spm_written[k])
    if (!dest_spm.exists(k)) begin
      spm_bad++;
      if (spm_bad <= 8)
        tb_error($sformatf(
                 "byte enable on row %0d bank %0d byte %0d outside the destination",
                 k >> 7,
                 (k >> 2) & 31,
                 k & 3
                 ));
    end
    foreach (ext_strobed[a])
    if (!dest_ext.exists(a)) begin
      ext_bad++;
      if (ext_bad <= 8) tb_error($sformatf("write strobe on external byte %h outside the rows", a));
    end
    tb_info($sformatf("images: %0d destination bytes, %0d scratchpad, %0d external, %0d rule mismatches",
                      dest_bytes.size(), spm_bad, ext_bad, rule_bad));
  endtask

  // Runs the chains given by their first descriptor (-1 for an idle
  // channel), optionally aborting after the given number of cycles.
  // The work runs in one process so that its body is built once.
  logic [31:0] chains_ptr[2];
  int chains_abort[2];
  longint unsigned chains_limit;
  bit chains_busy;
  event chains_go;

  task automatic run_chains(logic [31:0] ptr0, logic [31:0] ptr1, int abort_after0 = -1,
                            int abort_after1 = -1, longint unsigned limit = 400000);
    chains_ptr[0] = ptr0;
    chains_ptr[1] = ptr1;
    chains_abort[0] = abort_after0;
    chains_abort[1] = abort_after1;
    chains_limit = limit;
    chains_busy = 1;
    ->chains_go;
    wait (!chains_busy);
  endtask

  initial begin
    forever begin
      @(chains_go);
      chains_body();
      chains_busy = 0;
    end
  end

  task automatic chains_body();
    logic [31:0] ptr[2];
    int abort_after[2];
    longint unsigned limit;
    bit done[2];
    ptr = chains_ptr;
    abort_after = chains_abort;
    limit = chains_limit;
    apply_setup();
    model_snapshot();
    for (int c = 0; c < 2; c++) if (ptr[c] != 32'hFFFF_FFFF) model_chain(c, ptr[c]);
    for (int c = 0; c < 2; c++) if (ptr[c] != 32'hFFFF_FFFF) start(c, ptr[c]);
    fork
      begin
        if (ptr[0] != 32'hFFFF_FFFF) begin
          if (abort_after[0] >= 0) begin
            tb_info($sformatf("channel 0 abort %0d cycles after the start", abort_after[0]));
            repeat (abort_after[0]) @(negedge clk);
            abort(0);
          end else if (abort_after[0] < -1) begin
            // -2 - n: abort n cycles after the watched status write is granted
            @(status_write);
            repeat (-2 - abort_after[0]) @(negedge clk);
            tb_info($sformatf("channel 0 abort %0d cycles after the status write", -2 - abort_after[0]));
            abort(0);
          end
          wait_idle(0, limit, done[0]);
        end
      end
      begin
        if (ptr[1] != 32'hFFFF_FFFF) begin
          if (abort_after[1] >= 0) begin
            tb_info($sformatf("channel 1 abort %0d cycles after the start", abort_after[1]));
            repeat (abort_after[1]) @(negedge clk);
            abort(1);
          end
          wait_idle(1, limit, done[1]);
        end
      end
    join
    repeat (4) @(negedge clk);
    for (int c = 0; c < 2; c++)
    if (ptr[c] != 32'hFFFF_FFFF && done[c]) check_chain(c, abort_after[c] != -1);

    // A channel that never stopped leaves its memories half written, so the
    // images are compared only after every channel has stopped.
    if ((ptr[0] == 32'hFFFF_FFFF || done[0]) && (ptr[1] == 32'hFFFF_FFFF || done[1])) check_images();
    abort_cycle[0] = 64'hFFFF_FFFF_FFFF;
    abort_cycle[1] = 64'hFFFF_FFFF_FFFF;
  endtask

  // CASES
  localparam logic [31:0] NONE = 32'hFFFF_FFFF;
  localparam logic [31:0] DESC0 = 32'h7_E000;  // descriptor area of channel 0
  localparam logic [31:0] DESC1 = 32'h7_F000;  // and of channel 1

  task automatic case_registers();
    logic [31:0] value;
    for (int c = 0; c < 2; c++) begin
      for (int w = 0; w < 16; w++) begin
        reg_read(c, w, value);
        if (value != 0) tb_error($sformatf("channel %0d word %0d reads %h after reset", c, w, value));
      end
      reg_write(c, R_DESC_PTR, 32'hFFFF_FFFF);
      reg_read(c, R_DESC_PTR, value);
      if (value != 32'h0007_FFE0) tb_error($sformatf("DESC_PTR[%0d] reads %h after all ones", c, value));
      reg_write(c, R_DESC_PTR, 32'h0001_2345, 4'b0001);
      reg_read(c, R_DESC_PTR, value);
      if (value != 32'h0007_FF40) tb_error($sformatf("DESC_PTR[%0d] byte write reads %h", c, value));
      reg_write(c, R_IRQ_EN, 32'hFFFF_FFFF);
      reg_read(c, R_IRQ_EN, value);
      if (value != 32'h3) tb_error($sformatf("IRQ_EN[%0d] reads %h after all ones", c, value));
      reg_read(c, R_CTRL, value);
      if (value != 0) tb_error($sformatf("CTRL[%0d] reads %h", c, value));
      reg_write(c, R_CTRL, 32'h2);
      reg_read(c, R_STATUS, value);
      if (value != 0) tb_error($sformatf("ABORT while idle changed STATUS[%0d] to %h", c, value));
      reg_write(c, R_CTRL, 32'h3);
      repeat (4) @(negedge clk);
      reg_read(c, R_STATUS, value);
      if (value != 0) tb_error($sformatf("START with ABORT while idle changed STATUS[%0d] to %h", c, value));
      for (int w = 6; w < 16; w++) begin
        reg_write(c, w, 32'hFFFF_FFFF);
        reg_read(c, w, value);
        if (value != 0) tb_error($sformatf("reserved word %0d of channel %0d reads %h", w, c, value));
      end
      reg_write(c, R_IRQ_EN, 0);
      reg_write(c, R_DESC_PTR, 0);
    end
    for (int w = 32; w < 1024; w += 37) begin
      reg_access(1, w, 32'hFFFF_FFFF, 4'hF, value);
      reg_access(0, w, 0, 4'hF, value);
      if (value != 0) tb_error($sformatf("reserved block word %0d reads %h", w, value));
    end
    if (irq_host_dma != 0 || irq_dma != 0) tb_error("interrupt high with nothing done");
  endtask

  // Every source and destination alignment over one row, both directions
  task automatic case_alignment(bit dir);
    int n;
    n = 0;
    for (int s_off = 0; s_off < 16; s_off++) begin
      logic [31:0] head;
      head = DESC0;
      for (int d_off = 0; d_off < 16; d_off++) begin
        logic [31:0] ptr, src, dst, ext, sp;
        int len;
        ptr = DESC0 + 32'(32 * d_off);
        len = 1 + int'(rng.below(70));
        if (d_off == 3) len = 1;
        if (d_off == 7) len = 16;
        ext = EXT0 + 32'(4096 * d_off + 256 * s_off) + (dir ? 32'(d_off) : 32'(s_off));
        sp = WINDOW_BASE + 32'(512 * (16 * s_off + d_off)) + (dir ? 32'(s_off) : 32'(d_off));
        src = dir ? sp : ext;
        dst = dir ? ext : sp;
        fill_rows(dir, src, len, 1, 0);
        put_desc(ptr, src, dst, len, 1, 0, 0, dir, d_off == 15, d_off == 15 ? 0 : link(ptr + 32));
        n++;
      end
      run_chains(head, NONE);
      if (case_errors > 0) break;
    end
  endtask

  // Row lengths across 4 KiB pages and 256-byte boundaries
  task automatic case_lengths(bit dir);
    int lens[10] = '{1, 15, 17, 255, 257, 300, 1000, 4095, 4097, 6000};
    for (int i = 0; i < 10; i++) begin
      logic [31:0] ptr, src, dst, ext, sp;
      ptr = DESC0 + 32'(32 * i);
      ext = EXT0 + 32'h1_0000 * i + 32'h1000 - 32'(rng.below(40));
      sp = WINDOW_BASE + 32'h8000 * i + 32'h1000 - 32'(rng.below(40));
      src = dir ? sp : ext;
      dst = dir ? ext : sp;
      fill_rows(dir, src, lens[i], 1, 0);
      put_desc(ptr, src, dst, lens[i], 1, 0, 0, dir, 0, i == 9 ? 0 : link(ptr + 32));
    end
    run_chains(DESC0, NONE);
  endtask

  // 2D with positive, negative, small and zero strides on both sides
  task automatic case_2d(bit dir);
    int sstr[6] = '{512, -384, 100, -37, 0, 4096};
    int dstr[6] = '{-300, 256, -512, 1200, 64, 20};
    int rows[6] = '{7, 9, 5, 6, 4, 3};
    int lens[6] = '{100, 45, 33, 64, 3, 300};
    for (int i = 0; i < 6; i++) begin
      logic [31:0] ptr, src, dst, ext, sp;
      int ss, ds;
      ptr = DESC0 + 32'(32 * i);
      ss = sstr[i];
      ds = dstr[i];
      ext = EXT0 + 32'h1_0000 * i + 32'h8000 + 32'(rng.below(16));
      sp = WINDOW_BASE + 32'h1_0000 * i + 32'h8000 + 32'(rng.below(16));
      src = dir ? sp : ext;
      dst = dir ? ext : sp;
      fill_rows(dir, src, lens[i], rows[i], ss);
      put_desc(ptr, src, dst, lens[i], rows[i], ss, ds, dir, i == 2, i == 5 ? 0 : link(ptr + 32));
    end
    run_chains(DESC0, NONE);
  endtask

  // A 2D region on the scratchpad side changes the bank of each word
  task automatic case_region();
    logic [RW-1:0] cfg;
    cfg = '0;
    cfg[`TRI_REGION_BASE_LSB+:12] = 12'h040;
    cfg[`TRI_REGION_LIMIT_LSB+:12] = 12'h080;
    cfg[`TRI_REGION_K_LSB+:4] = 4'd8;
    cfg[`TRI_REGION_EN_LSB] = 1'b1;
    region_cfg = '0;
    region_cfg[RW-1:0] = cfg;
    fill_rows(0, EXT0, 200, 12, 256);
    put_desc(DESC0, EXT0, WINDOW_BASE + 32'h2003, 200, 12, 256, 256, 0, 0, link(DESC0 + 32));
    put_desc(DESC0 + 32, WINDOW_BASE + 32'h2003, EXT1 + 5, 200, 12, 256, 200, 1, 1, 0);
    run_chains(DESC0, NONE);
  endtask

  // Random chains on both channels at once, in both directions
  task automatic random_chain(int c, int count, int max_len, int max_rows);
    logic [31:0] base_ptr, ext_base, spm_base;
    base_ptr = c ? DESC1 : DESC0;
    ext_base = c ? EXT1 : EXT0;
    spm_base = WINDOW_BASE + (c ? 32'h4_0000 : 32'h0);
    for (int i = 0; i < count; i++) begin
      logic [31:0] ptr, src, dst, ext, sp;
      int len, rows, ss, ds, span;
      bit dir;
      ptr = base_ptr + 32'(32 * i);
      dir = rng.percent(50);
      len = 1 + int'(rng.below(max_len));
      rows = 1 + int'(rng.below(max_rows));
      span = len + int'(rng.below(64));
      ss = rng.percent(30) ? -span : span;
      ds = rng.percent(30) ? -span : span;
      // Each descriptor gets its own 16 KiB on both sides
      ext = ext_base + 32'h4000 * i + 32'h2000 + 32'(rng.below(64));
      sp = spm_base + 32'h4000 * i + 32'h2000 + 32'(rng.below(64));
      if (span * rows > 8000) begin
        rows = 8000 / span;
        if (rows == 0) rows = 1;
      end
      src = dir ? sp : ext;
      dst = dir ? ext : sp;
      fill_rows(dir, src, len, rows, ss);
      put_desc(ptr, src, dst, len, rows, ss, ds, dir, rng.percent(50),
               i == count - 1 ? 0 : link(ptr + 32));
    end
  endtask

  task automatic case_both();
    random_chain(0, 12, 400, 8);
    random_chain(1, 12, 400, 8);
    host_pct = 30;
    run_chains(DESC0, DESC1);
  endtask

  // READ BANDWIDTH
  // The acceptance workload on both channels: blocks of 16 rows of eight
  // 128-byte access units from frames with a 4 KiB pitch, four blocks per
  // channel, with a memory that never stalls R. Beats are counted over the
  // cycles from the first AR handshake to the last R beat.
  localparam int BANDWIDTH_TARGET = 90;
  bit bandwidth_on;
  bit bandwidth_ar_seen;
  longint unsigned bandwidth_first_ar;
  longint unsigned bandwidth_last_r;
  longint unsigned bandwidth_beats;

  always @(posedge clk) begin
    if (rst_n && bandwidth_on) begin
      if (axi.arvalid && axi.arready && !bandwidth_ar_seen) begin
        bandwidth_ar_seen  = 1;
        bandwidth_first_ar = cycle;
      end
      if (axi.rvalid && axi.rready) begin
        bandwidth_beats++;
        bandwidth_last_r = cycle;
      end
    end
  end

  task automatic case_bandwidth();
    localparam int UNIT = 128;
    localparam int PITCH = 32 * UNIT;
    localparam int ROWS = 16;
    localparam int ROW_BYTES = 8 * UNIT;
    localparam int BLOCKS = 4;
    real percent;
    mem.stall = 0;
    for (int c = 0; c < 2; c++) begin
      for (int b = 0; b < BLOCKS; b++) begin
        logic [31:0] ptr, src, dst;
        ptr = (c ? DESC1 : DESC0) + 32'(32 * b);
        src = (c ? EXT1 : EXT0) + 32'(b * ROWS * PITCH);
        dst = WINDOW_BASE + 32'h2_0000 + 32'(c * 32'h1_0000) + 32'(b * ROWS * ROW_BYTES);
        fill_rows(0, src, ROW_BYTES, ROWS, PITCH);
        put_desc(ptr, src, dst, ROW_BYTES, ROWS, PITCH, ROW_BYTES, 0, b == BLOCKS - 1,
                 (b == BLOCKS - 1) ? 0 : link(ptr + 32));
      end
    end
    bandwidth_ar_seen = 0;
    bandwidth_beats = 0;
    bandwidth_on = 1;
    run_chains(DESC0, DESC1);
    bandwidth_on = 0;
    percent = 100.0 * real'(bandwidth_beats) / real'(bandwidth_last_r - bandwidth_first_ar + 1);
    $display("BANDWIDTH DMA read: %0d beats over %0d cycles from the first AR, %0.1f%% (target %0d%%)",
             bandwidth_beats, bandwidth_last_r - bandwidth_first_ar + 1, percent, BANDWIDTH_TARGET);
    if (percent < real'(BANDWIDTH_TARGET))
      tb_error($sformatf("read bandwidth %0.1f%% below %0d%%", percent, BANDWIDTH_TARGET));
    report_quad_rate(0);
    report_quad_rate(1);
  endtask

  // Slow banks, late credits and heavy host use of the lanes
  task automatic case_slow_banks();
    accept_pct = 25;
    max_delay = 20;
    credit_delay = 5;
    host_pct = 40;
    mem.stall = 50;
    random_chain(0, 6, 300, 6);
    random_chain(1, 6, 300, 6);
    run_chains(DESC0, DESC1);
  endtask

  // ERRORS
  // A 2D descriptor with an error in its third row, then a descriptor that
  // must not run.
  task automatic error_pair(bit dir, logic [31:0] src, logic [31:0] dst);
    fill_rows(dir, src, 100, 6, 512);
    put_desc(DESC0, src, dst, 100, 6, 512, 512, dir, 1, link(DESC0 + 32));
    fill_rows(dir, src + 32'h4000, 50, 1, 0);
    put_desc(DESC0 + 32, src + 32'h4000, dst + 32'h4000, 50, 1, 0, 0, dir, 1, 0);
  endtask

  task automatic case_error_read(logic [1:0] resp);
    logic [31:0] src, dst;
    src = EXT0 + 32'h3005;
    dst = WINDOW_BASE + 32'h1_0003;
    error_pair(0, src, dst);
    if (resp == RESP_SLVERR) begin
      mem.slverr_lo = (src + 32'd1024 + 32'd48) & ~32'hF;
      mem.slverr_hi = mem.slverr_lo + 16;
    end else begin
      mem.decerr_lo = (src + 32'd1024 + 32'd48) & ~32'hF;
      mem.decerr_hi = mem.decerr_lo + 16;
    end
    run_chains(DESC0, NONE);
  endtask

  task automatic case_error_write(logic [1:0] resp);
    logic [31:0] src, dst;
    src = WINDOW_BASE + 32'h1_0003;
    dst = EXT0 + 32'h3005;
    error_pair(1, src, dst);
    if (resp == RESP_SLVERR) begin
      mem.slverr_lo = (dst + 32'd1024 + 32'd32) & ~32'hF;
      mem.slverr_hi = mem.slverr_lo + 16;
    end else begin
      mem.decerr_lo = (dst + 32'd1024 + 32'd32) & ~32'hF;
      mem.decerr_hi = mem.decerr_lo + 16;
    end
    run_chains(DESC0, NONE);
  endtask

  // An uncorrectable source word in the scratchpad
  task automatic case_error_spm_read();
    logic [31:0] src;
    src = WINDOW_BASE + 32'h1_0003;
    error_pair(1, src, EXT0 + 32'h3005);
    apply_setup();
    poisoned[spm_index(src + 32'd1024 + 32'd40)] = 1;
    run_chains(DESC0, NONE);
  endtask

  // A sub-word write onto an uncorrectable word at the row's start
  task automatic case_error_spm_write();
    logic [31:0] dst;
    dst = WINDOW_BASE + 32'h1_0003;
    error_pair(0, EXT0 + 32'h3005, dst);
    apply_setup();
    poisoned[spm_index((dst + 32'd1024) & ~32'h3)] = 1;
    run_chains(DESC0, NONE);
  endtask

  // An uncorrectable descriptor word
  task automatic case_error_spm_desc();
    error_pair(0, EXT0 + 32'h3005, WINDOW_BASE + 32'h1_0003);
    put_desc(DESC0 + 64, EXT0, WINDOW_BASE + 32'h2_0000, 40, 1, 0, 0, 0, 0, link(DESC0));
    apply_setup();
    poisoned[spm_index(WINDOW_BASE + DESC0 + 32'h08)] = 1;
    run_chains(DESC0 + 64, NONE);
  endtask

  // Each bad-descriptor rule, each after a good descriptor that must finish
  task automatic case_bad_desc();
    for (int i = 0; i < 8; i++) begin
      logic [31:0] good_src, good_dst, src, dst, next;
      int len, rows, ss, ds;
      bit dir;
      case_setup();
      good_src = EXT0 + 32'h100;
      good_dst = WINDOW_BASE + 32'h100;
      fill_rows(0, good_src, 40, 1, 0);
      put_desc(DESC0, good_src, good_dst, 40, 1, 0, 0, 0, 1, link(DESC0 + 32));
      src = EXT0 + 32'h2000;
      dst = WINDOW_BASE + 32'h2000;
      len = 32;
      rows = 4;
      ss = 64;
      ds = 64;
      dir = 0;
      next = 0;
      case (i)
        0: len = 0;
        1: rows = 0;
        2: next = 32'h0008_0001;  // outside the scratchpad
        3: next = 32'h0000_0043;  // not 32-byte aligned
        4: dst = SPM_END - 32'd100;  // last row past the end
        5: begin
          dst = WINDOW_BASE + 32'd64;  // last row below the start
          ds = -64;
        end
        6: begin
          dir = 1;
          src = WINDOW_BASE + 32'h7_FFF0;
          dst = EXT0 + 32'h2000;
          rows = 1;
          len = 17;  // one byte past the end
        end
        default: begin
          dir = 1;
          src = WINDOW_BASE - 32'd4;  // first row below the window
          dst = EXT0 + 32'h2000;
        end
      endcase
      put_desc(DESC0 + 32, src, dst, len, rows, ss, ds, dir, 1, next);
      run_chains(DESC0, NONE);
    end
    // A good descriptor with the largest legal ranges next to the bad ones
    case_setup();
    fill_rows(0, EXT0, 16, 2, 16);
    put_desc(DESC0, EXT0, SPM_END - 32'd32, 16, 2, 16, 16, 0, 0, 32'h0007_FFE0);
    run_chains(DESC0, NONE);
  endtask

  // CHECK TIME
  // The status write of a descriptor that is not transferred is presented a
  // fixed time after its last descriptor word returns. Responses are counted
  // at the edge that samples them and the status write at the edge that
  // registers it, and the bank model answers in issue order for this case.
  localparam int CHECK_TIME = 24;
  longint unsigned check_edge;
  longint unsigned check_last_rsp;
  longint unsigned check_offer;
  bit check_offered;
  int check_status_index = -1;

  always @(posedge clk) begin
    check_edge++;
    if (rst_n && !check_offered) begin
      for (int b = 0; b < NB; b++)
      if (s_sys_rsp_valid[b] && s_sys_rsp[b*RSP_W+`TRI_RSP_SRC_LSB+:`TRI_SRC_W] == `TRI_SRC_DMA0)
        check_last_rsp = check_edge;
    end
  end

  always @(negedge clk) begin
    if (rst_n && check_status_index >= 0 && !check_offered && m_quad_valid) begin
      for (int l = 0; l < 4; l++) begin
        logic [REQ_W-1:0] req;
        req = m_quad_req[l*REQ_W+:REQ_W];
        if (m_quad_lane_valid[l] && req[`TRI_REQ_OP_LSB+:`TRI_OP_W] == `TRI_OP_WRITE
            && int'(req[`TRI_REQ_INDEX_LSB+:`TRI_INDEX_W]) == check_status_index) begin
          check_offered = 1;
          check_offer = check_edge;
        end
      end
    end
  end

  task automatic case_check_time();
    string what[3] = '{"bad descriptor", "descriptor word error", "abort during the fetch"};
    for (int i = 0; i < 3; i++) begin
      case_setup();
      host_pct = 0;
      accept_pct = 100;
      max_delay = 0;
      fill_rows(0, EXT0 + 32'h100, 40, 1, 0);
      put_desc(DESC0, EXT0 + 32'h100, WINDOW_BASE + 32'h2000, (i == 0) ? 0 : 40, 1, 0, 0, 0, 1, 0);
      apply_setup();
      if (i == 1) poisoned[spm_index(WINDOW_BASE + DESC0 + 32'h08)] = 1;
      check_status_index = spm_index(WINDOW_BASE + DESC0 + 32'h1C);
      check_offered = 0;
      run_chains(DESC0, NONE, (i == 2) ? 0 : -1);
      if (!check_offered)
        tb_error($sformatf("%s: no status write presented", what[i]));
      else if (check_offer - check_last_rsp != longint'(CHECK_TIME))
        tb_error($sformatf("%s: status write presented %0d cycles after the last descriptor word, expected %0d",
                           what[i], check_offer - check_last_rsp, CHECK_TIME));
      check_status_index = -1;
      if (case_errors > 0) break;
    end
  endtask

  // ABORT
  task automatic case_abort(bit dir, int rounds);
    for (int k = 0; k < rounds; k++) begin
      int after;
      case_setup();
      for (int i = 0; i < 4; i++) begin
        logic [31:0] ptr, src, dst, ext, sp;
        ptr = DESC0 + 32'(32 * i);
        ext = EXT0 + 32'h2_0000 * i + 32'(rng.below(16));
        sp = WINDOW_BASE + 32'h1_0000 * i + 32'(rng.below(16));
        src = dir ? sp : ext;
        dst = dir ? ext : sp;
        fill_rows(dir, src, 700, 10, 1024);
        put_desc(ptr, src, dst, 700, 10, 1024, 1024, dir, 1, i == 3 ? 0 : link(ptr + 32));
      end
      after = int'(rng.below(k == 0 ? 60 : 2000));
      run_chains(DESC0, NONE, after);
      // The channel takes a new start after the abort
      if (case_errors == 0) begin
        case_setup();
        fill_rows(0, EXT0 + 32'h44, 90, 3, 128);
        put_desc(DESC0, EXT0 + 32'h44, WINDOW_BASE + 32'h5_0001, 90, 3, 128, 100, 0, 1, 0);
        run_chains(DESC0, NONE);
      end
      if (case_errors > 0) break;
    end
  endtask

  // An abort in the cycles after a status write is granted, for the first
  // descriptor (the chain is not followed) and for the last one
  task automatic case_abort_at_status();
    for (int k = 0; k < 8; k++) begin
      logic [31:0] watched;
      case_setup();
      rsp_min_delay = 12;
      for (int i = 0; i < 2; i++) begin
        logic [31:0] ptr, src;
        ptr = DESC0 + 32'(32 * i);
        src = WINDOW_BASE + 32'h1_0000 * i + 32'h5;
        fill_rows(1, src, 300, 2, 1024);
        put_desc(ptr, src, EXT0 + 32'h1_0000 * i + 32'h3, 300, 2, 1024, 512, 1, 1,
                 i == 1 ? 0 : link(ptr + 32));
      end
      watched = WINDOW_BASE + (k < 4 ? DESC0 + 32 : DESC0) + 32'h1C;
      apply_setup();
      status_watch = spm_index(watched);
      run_chains(DESC0, NONE, -2 - (k % 4));
      if (case_errors > 0) break;
    end
  endtask

  // An abort at each cycle from the error response of an uncorrectable
  // descriptor word to the end of the descriptor. The first error keeps its
  // code, so DESC_STATUS holds SPM_ERR and nothing is transferred.
  task automatic case_abort_desc_err();
    for (int k = 0; k < 48; k++) begin
      logic [31:0] status, irq_status, got;
      bit done;
      case_setup();
      fill_rows(0, EXT0 + 32'h100, 40, 1, 0);
      put_desc(DESC0, EXT0 + 32'h100, WINDOW_BASE + 32'h2000, 40, 1, 0, 0, 0, 1, 0);
      apply_setup();
      poisoned[spm_index(WINDOW_BASE + DESC0 + 32'h0C)] = 1;
      model_snapshot();
      model_chain(0, DESC0);
      fork
        begin
          @(dma_err_rsp);
          repeat (k) @(negedge clk);
          abort(0);
        end
        start(0, DESC0);
      join
      wait_idle(0, 20000, done);
      if (!done) break;
      reg_read(0, R_STATUS, status);
      reg_read(0, R_IRQ_STATUS, irq_status);
      got = spm_word(spm_index(WINDOW_BASE + DESC0 + 32'h1C));
      if (got != 32'(chain_code[0][0]))
        tb_error($sformatf("abort %0d cycles after the descriptor error: DESC_STATUS %h, expected %h",
                           k, got, chain_code[0][0]));
      if (int'(status[15:8]) != C_SPM_ERR && int'(status[15:8]) != C_ABORTED)
        tb_error($sformatf("abort %0d cycles after the descriptor error: STATUS.CODE %0d", k,
                           status[15:8]));
      if (!irq_status[1])
        tb_error($sformatf("abort %0d cycles after the descriptor error: ERROR clear", k));
      check_images();
      abort_cycle[0] = 64'hFFFF_FFFF_FFFF;
      if (case_errors > 0) break;
    end
  endtask

  // Eight abort rounds to external memory from seed 4, in which the eighth
  // abort once left the channel busy and aborting. Zero-strobe W beats were
  // not counted as sent, so a later drain kept a beat that no AW covered.
  localparam longint unsigned ABORT_ROUNDS_SEED = 4;

  task automatic case_abort_rounds();
    tb_rng saved, saved_mem;
    saved = rng;
    saved_mem = mem.rng;

    // Both generators start over inside a reset, as they do for a run of
    // +seed=4 +case=abort_to_ext, so the rounds repeat that run.
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rng = new(ABORT_ROUNDS_SEED);
    mem.rng = new(ABORT_ROUNDS_SEED * 7 + 3);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    case_abort(1, 8);

    rng = saved;
    mem.rng = saved_mem;
  endtask

  // START while busy is ignored
  task automatic case_start_busy();
    logic [31:0] value;
    random_chain(0, 3, 500, 4);
    apply_setup();
    model_snapshot();
    model_chain(0, DESC0);
    start(0, DESC0);
    repeat (30) @(negedge clk);
    reg_read(0, R_STATUS, value);
    if (!value[0]) tb_error("channel 0 not busy 30 cycles after START");
    reg_write(0, R_DESC_PTR, DESC1);
    reg_write(0, R_CTRL, 32'h1);
    reg_read(0, R_CUR_DESC, value);
    if (value == DESC1) tb_error("START while busy restarted the channel");
    begin
      bit done;
      wait_idle(0, 200000, done);
      if (done) check_chain(0, 0);
    end
    check_images();
  endtask

  // Reset in the middle of transfers, then a transfer from the first cycle

  // PREFETCH AND CHAIN ORDER
  // Status word of descriptor ptr, and whether its first word was read
  function automatic logic [31:0] desc_status(logic [31:0] ptr);
    return spm_word(spm_index(WINDOW_BASE + ptr + 32'h1C));
  endfunction

  function automatic bit desc_read(logic [31:0] ptr);
    return read_seen.exists(spm_index(WINDOW_BASE + ptr));
  endfunction

  // Runs the chain of channel 0 and aborts it delay cycles after D2 first
  // writes, if it does
  bit abort_armed;
  bit d2_started;
  always @(negedge clk) d2_started = desc_started[0].exists(1);

  task automatic run_abort_at_d2(int delay);
    bit done;
    apply_setup();
    model_snapshot();
    model_chain(0, DESC0);
    abort_armed = 1;
    start(0, DESC0);
    fork
      begin
        wait (d2_started || !abort_armed);
        repeat (delay) @(negedge clk);
        if (abort_armed) abort(0);
      end
    join_none
    wait_idle(0, 200000, done);
    abort_armed = 0;
    repeat (4) @(negedge clk);
    if (done) begin
      check_chain(0, abort_cycle[0] != 64'hFFFF_FFFF_FFFF);
      check_images();
    end
    abort_cycle[0] = 64'hFFFF_FFFF_FFFF;
  endtask

  // An R error in D1 while D2 and D3 have been read ahead: D1 gets the error
  // and the two others, never started, are left untouched.
  task automatic case_prefetch_read_error();
    for (int i = 0; i < 3; i++) begin
      logic [31:0] ptr;
      ptr = DESC0 + 32'(32 * i);
      fill_rows(0, EXT0 + 32'h1_0000 * i, 700, 10, 1024);
      put_desc(ptr, EXT0 + 32'h1_0000 * i, WINDOW_BASE + 32'h1_0000 * i + 3, 700, 10, 1024, 1024, 0,
               1, i == 2 ? 0 : link(ptr + 32));
    end
    mem.slverr_lo = EXT0 + 32'h2000;
    mem.slverr_hi = mem.slverr_lo + 16;
    run_chains(DESC0, NONE);
    if (!desc_read(DESC0 + 32)) tb_error("D2 was not read ahead during D1");
    if (desc_status(DESC0) != 32'(C_RD_SLVERR)) tb_error("D1 does not hold RD_SLVERR");
  endtask

  // Review row 40: SLVERR on the last B of D1 while D2 writes and D3 has
  // been read ahead. D1 gets WR_SLVERR, D2 ABORTED, D3 nothing. With
  // abort_at_d2 the chain is aborted instead when D2 first writes, and D1
  // then gets OK.
  task automatic case_b_error_window(bit abort_at_d2);
    logic [31:0] d1_dst;
    d1_dst = EXT0 + 32'h3000;
    fill_rows(1, WINDOW_BASE + 32'h1_0000, 64, 1, 0);
    put_desc(DESC0, WINDOW_BASE + 32'h1_0000, d1_dst, 64, 1, 0, 0, 1, 1, link(DESC0 + 32));
    fill_rows(1, WINDOW_BASE + 32'h2_0000, 1000, 8, 1024);
    put_desc(DESC0 + 32, WINDOW_BASE + 32'h2_0000, EXT0 + 32'h1_0000, 1000, 8, 1024, 1024, 1, 1,
             link(DESC0 + 64));
    fill_rows(1, WINDOW_BASE + 32'h3_0000, 200, 2, 256);
    put_desc(DESC0 + 64, WINDOW_BASE + 32'h3_0000, EXT0 + 32'h3_0000, 200, 2, 256, 256, 1, 1, 0);
    mem.stall = 0;
    if (!abort_at_d2) begin
      mem.slverr_lo = d1_dst + 32'd48;
      mem.slverr_hi = mem.slverr_lo + 16;
      run_chains(DESC0, NONE);
    end else begin
      run_abort_at_d2(40);
    end
    if (!desc_started[0].exists(1)) tb_error("D2 wrote nothing before D1's last B");
    if (desc_started[0].exists(2)) tb_error("D3 started");
    if (!desc_read(DESC0 + 64)) tb_error("D3 was not read ahead");
    if (desc_status(DESC0) != 32'(abort_at_d2 ? C_OK : C_WR_SLVERR))
      tb_error($sformatf("D1 DESC_STATUS %h", desc_status(DESC0)));
    if (desc_status(DESC0 + 32) != 32'(C_ABORTED))
      tb_error($sformatf("D2 DESC_STATUS %h", desc_status(DESC0 + 32)));
  endtask

  // Aborts while D2 has been read ahead and waits behind a long D1
  task automatic case_abort_prefetched();
    for (int k = 0; k < 6; k++) begin
      case_setup();
      for (int i = 0; i < 3; i++) begin
        logic [31:0] ptr;
        ptr = DESC0 + 32'(32 * i);
        fill_rows(0, EXT0 + 32'h1_0000 * i, 700, 12, 1024);
        put_desc(ptr, EXT0 + 32'h1_0000 * i, WINDOW_BASE + 32'h1_0000 * i, 700, 12, 1024, 1024, 0,
                 1, i == 2 ? 0 : link(ptr + 32));
      end
      run_chains(DESC0, NONE, 150 + 60 * k);
      if (!desc_read(DESC0 + 32)) tb_error("D2 was not read ahead before the abort");
      if (desc_status(DESC0) != 32'(C_ABORTED))
        tb_error($sformatf("D1 DESC_STATUS %h", desc_status(DESC0)));
      if (case_errors > 0) break;
    end
  endtask

  // Aborts 0 to 11 cycles after D1's status write is presented, while D2
  // runs and D3 may have been read
  task automatic case_abort_status_pending(bit dir);
    for (int k = 0; k < 12; k++) begin
      case_setup();
      for (int i = 0; i < 3; i++) begin
        logic [31:0] ptr, ext, sp;
        ptr = DESC0 + 32'(32 * i);
        ext = EXT0 + 32'h1_0000 * i + 32'(k);
        sp = WINDOW_BASE + 32'h1_0000 * i + 32'(i);
        fill_rows(dir, dir ? sp : ext, i == 0 ? 40 : 600, i == 0 ? 1 : 6, 1024);
        put_desc(ptr, dir ? sp : ext, dir ? ext : sp, i == 0 ? 40 : 600, i == 0 ? 1 : 6, 1024, 1024,
                 dir, 1, i == 2 ? 0 : link(ptr + 32));
      end
      status_watch = spm_index(WINDOW_BASE + DESC0 + 32'h1C);
      run_chains(DESC0, NONE, -2 - k);
      if (desc_status(DESC0) != 32'(C_OK)) tb_error($sformatf("D1 DESC_STATUS %h", desc_status(DESC0)));
      if (case_errors > 0) break;
    end
  endtask

  // Chains of 1-byte descriptors in both directions, mixed, at every offset
  task automatic case_chain_one_byte();
    for (int i = 0; i < 32; i++) begin
      logic [31:0] ptr, ext, sp;
      bit dir;
      dir = (i % 3) == 1;
      ptr = DESC0 + 32'(32 * i);
      ext = EXT0 + 32'(64 * i) + 32'(i % 16);
      sp = WINDOW_BASE + 32'h1_0000 + 32'(64 * i) + 32'((5 * i) % 16);
      fill_rows(dir, dir ? sp : ext, 1, 1, 0);
      put_desc(ptr, dir ? sp : ext, dir ? ext : sp, 1, 1, 0, 0, dir, i == 31,
               i == 31 ? 0 : link(ptr + 32));
    end
    run_chains(DESC0, NONE);
  endtask

  // Chains of maximum-length rows (65535 bytes) back to back
  task automatic case_chain_max_length(bit dir);
    for (int i = 0; i < 3; i++) begin
      logic [31:0] ptr, ext, sp;
      ptr = DESC0 + 32'(32 * i);
      ext = EXT0 + 32'h10_0000 * i + 32'(3 * i);
      sp = WINDOW_BASE + 32'h1_0000 * i + 32'(7 * i);
      fill_rows(dir, dir ? sp : ext, 65535, 1, 0);
      put_desc(ptr, dir ? sp : ext, dir ? ext : sp, 65535, 1, 0, 0, dir, 1,
               i == 2 ? 0 : link(ptr + 32));
    end
    host_pct = 0;
    run_chains(DESC0, NONE, -1, -1, 2000000);
    tb_info($sformatf("three 65535-byte descriptors in %0d cycles", cycle - case_start));
  endtask

  // Review row 39: scratchpad reads whose responses come from all four tiles
  // in one cycle, or with the words of each quad in reverse order
  task automatic case_rsp_shape(bit reverse);
    for (int i = 0; i < 3; i++) begin
      logic [31:0] ptr, sp;
      ptr = DESC0 + 32'(32 * i);
      sp = WINDOW_BASE + 32'h1_0000 * i + 32'(5 * i);
      fill_rows(1, sp, 900, 4, 1024);
      put_desc(ptr, sp, EXT0 + 32'h1_0000 * i + 32'(i), 900, 4, 1024, 1024, 1, 1,
               i == 2 ? 0 : link(ptr + 32));
    end
    accept_pct = 100;
    host_pct = 0;
    if (reverse) rsp_reverse = 1;
    else rsp_batch = 8;
    run_chains(DESC0, NONE);
    if (!reverse && all_tile_cycles == 0) tb_error("no cycle with responses from all four tiles");
    tb_info($sformatf("%0d cycles with read responses from all four tiles", all_tile_cycles));
  endtask

  // Review row 41: D1 copies a fresh D2 over the old one, which must not be
  // read before D1's status write
  task automatic case_self_writing_chain();
    logic [31:0] d2, fresh, words[8];
    d2 = DESC0 + 32;
    fresh = EXT0 + 32'h5000;
    // Old D2 points elsewhere, the fresh one at its own rows
    fill_rows(0, EXT0 + 32'h6000, 80, 2, 128);
    put_desc(d2, EXT0 + 32'h6000, WINDOW_BASE + 32'h2_0000, 80, 2, 128, 128, 0, 1, 0);
    fill_rows(0, EXT0 + 32'h7000, 50, 3, 64);
    words = '{EXT0 + 32'h7000, WINDOW_BASE + 32'h3_0001, {16'd3, 16'd50}, 64, 96, 32'h2, 0, 0};
    for (int i = 0; i < 32; i++) mem.write_byte(fresh + 32'(i), words[i/4][8*(i%4)+:8]);
    put_desc(DESC0, fresh, WINDOW_BASE + d2, 28, 1, 0, 0, 0, 1, link(d2));
    run_chains(DESC0, NONE);
  endtask

  // Review row 41: a ring of two. D1 writes LINK 0 into its own NEXT, so the
  // ring ends after D1's second pass, which must read D1 only after the
  // status write of its first pass.
  task automatic case_ring_of_two();
    logic [31:0] d1, d2, zero;
    longint status_cycle, reread_cycle;
    d1 = DESC0;
    d2 = DESC0 + 32;
    zero = EXT0 + 32'h4000;
    for (int i = 0; i < 4; i++) mem.write_byte(zero + 32'(i), 8'h00);
    put_desc(d1, zero, WINDOW_BASE + d1 + 32'h18, 4, 1, 0, 0, 0, 1, link(d2));
    fill_rows(0, EXT0 + 32'h8000, 300, 2, 512);
    put_desc(d2, EXT0 + 32'h8000, WINDOW_BASE + 32'h2_0000, 300, 2, 512, 512, 0, 1, link(d1));
    run_chains(DESC0, NONE);
    status_cycle = write_seen.exists(spm_index(WINDOW_BASE + d1 + 32'h1C)) ?
        write_seen[spm_index(WINDOW_BASE + d1 + 32'h1C)][0] : -1;
    reread_cycle = (read_seen.exists(spm_index(WINDOW_BASE + d1)) &&
                    read_seen[spm_index(WINDOW_BASE + d1)].size() > 1) ?
        read_seen[spm_index(WINDOW_BASE + d1)][1] : -1;
    if (status_cycle < 0 || reread_cycle < 0) tb_error("D1 was not read twice with a status between");
    else if (reread_cycle <= status_cycle)
      tb_error($sformatf("D1 read again in cycle %0d, its status written in cycle %0d", reread_cycle,
                         status_cycle));
  endtask

  // QUAD RATE
  // Quads of a channel over the cycles from its first granted quad to its last,
  // and the fraction of the cycles with a quad offered in which it was granted
  function automatic real quad_rate(int c);
    return 100.0 * real'(quad_granted[c]) / real'(quad_last[c] - quad_first[c] + 1);
  endfunction

  task automatic report_quad_rate(int c);
    $display("QUADS channel %0d: %0d quads over %0d cycles from the first, %0.1f%%, granted in %0d of %0d cycles with a quad offered",
             c, quad_granted[c], quad_last[c] - quad_first[c] + 1, quad_rate(c), quad_granted[c],
             quad_offered[c]);
  endtask

  // Review row 48: one channel moves aligned rows from a short-latency memory
  // with every lane free, so the read channel could fill a quad every cycle.
  // The quads must leave at that rate.
  localparam int QUAD_RATE_TARGET = 90;

  task automatic case_quad_rate_free_lanes();
    localparam int ROWS = 8;
    localparam int ROW_BYTES = 4096;
    fill_rows(0, EXT0, ROW_BYTES, ROWS, ROW_BYTES);
    put_desc(DESC0, EXT0, WINDOW_BASE + 32'h2_0000, ROW_BYTES, ROWS, ROW_BYTES, ROW_BYTES, 0, 1, 0);
    accept_pct = 100;
    host_pct = 0;
    max_delay = 0;
    mem.latency = 16;
    mem.jitter = 0;
    mem.stall = 0;
    bandwidth_ar_seen = 0;
    bandwidth_beats = 0;
    bandwidth_on = 1;
    run_chains(DESC0, NONE);
    bandwidth_on = 0;
    report_quad_rate(0);
    $display("BANDWIDTH DMA read: %0d beats over %0d cycles from the first AR",
             bandwidth_beats, bandwidth_last_r - bandwidth_first_ar + 1);
    if (quad_granted[0] < ROWS * ROW_BYTES / 16)
      tb_error($sformatf("%0d quads for %0d destination beats", quad_granted[0], ROWS * ROW_BYTES / 16));
    if (quad_rate(0) < real'(QUAD_RATE_TARGET))
      tb_error($sformatf("quads left in %0.1f%% of the cycles, below %0d%%", quad_rate(0),
                         QUAD_RATE_TARGET));
  endtask

  // Review row 47: the last quad of D1 waits for bank 30, whose credits
  // scalar traffic holds, while D2, read ahead, fails. With read_error D2's
  // first read burst returns SLVERR, otherwise D2 fails its check (ROWS 0).
  // D1 must end OK, D2 with its own code, and D3 is never touched.
  localparam int HELD_BANK = 30;  // outside the descriptors

  task automatic case_prefetch_error_tail(bit read_error);
    logic [31:0] d1_dst, held_word, d2_src;
    int held_index;
    longint unsigned held_grant;
    d1_dst = WINDOW_BASE + 32'h1_0040;
    held_word = d1_dst + 32'(4 * (HELD_BANK - 16));
    held_index = spm_index(held_word);
    d2_src = EXT0 + 32'h2000;
    fill_rows(0, EXT0 + 32'h100, 64, 1, 0);
    put_desc(DESC0, EXT0 + 32'h100, d1_dst, 64, 1, 0, 0, 0, 1, link(DESC0 + 32));
    fill_rows(0, d2_src, 200, 2, 256);
    put_desc(DESC0 + 32, d2_src, WINDOW_BASE + 32'h2_0000, 200, read_error ? 2 : 0, 256, 256, 0, 1,
             link(DESC0 + 64));
    fill_rows(0, EXT0 + 32'h3000, 100, 1, 0);
    put_desc(DESC0 + 64, EXT0 + 32'h3000, WINDOW_BASE + 32'h3_0000, 100, 1, 0, 0, 0, 1, 0);
    if (read_error) begin
      mem.slverr_lo = d2_src;
      mem.slverr_hi = d2_src + 16;
    end
    mem.stall = 0;
    host_pct = 0;
    hold_bank = HELD_BANK;
    hold_until = cycle + 1500;
    run_chains(DESC0, NONE);
    held_grant = write_seen.exists(held_index) ? write_seen[held_index][0] : 0;
    if (held_grant == 0) tb_error("D1's word on the held bank was never written");
    if (read_error) begin
      if (r_err_first == 0 || r_err_first > held_grant)
        tb_error($sformatf("D2's read error at cycle %0d, D1's held word granted at %0d", r_err_first,
                           held_grant));
    end else begin
      int d2_index;
      d2_index = spm_index(WINDOW_BASE + DESC0 + 32 + 32'h8);
      if (!read_seen.exists(d2_index) || read_seen[d2_index][0] > held_grant)
        tb_error("D2 was not read before D1's held word was granted");
    end
    if (desc_status(DESC0) != 32'(C_OK)) tb_error($sformatf("D1 DESC_STATUS %h", desc_status(DESC0)));
    if (desc_status(DESC0 + 32) != 32'(read_error ? C_RD_SLVERR : C_BAD_DESC))
      tb_error($sformatf("D2 DESC_STATUS %h", desc_status(DESC0 + 32)));
    if (desc_started[0].exists(2)) tb_error("D3 started");
  endtask

  // Review row 49: D1 copies a fresh D3 from external memory over the old
  // one, and D2 is short, so D3 would be read ahead while D1's data is still
  // on its way. D3 must be read after D1's status write and move its own rows.
  task automatic case_chain_writes_d3();
    logic [31:0] d3, fresh, words[8];
    int d1_status, d3_first;
    longint status_cycle, read_cycle;
    d3 = DESC0 + 64;
    fresh = EXT0 + 32'h5000;
    fill_rows(0, EXT0 + 32'h6000, 80, 2, 128);
    put_desc(d3, EXT0 + 32'h6000, WINDOW_BASE + 32'h2_0000, 80, 2, 128, 128, 0, 1, 0);
    fill_rows(0, EXT0 + 32'h7000, 50, 3, 64);
    words = '{EXT0 + 32'h7000, WINDOW_BASE + 32'h3_0001, {16'd3, 16'd50}, 64, 96, 32'h2, 0, 0};
    for (int i = 0; i < 32; i++) mem.write_byte(fresh + 32'(i), words[i/4][8*(i%4)+:8]);
    put_desc(DESC0, fresh, WINDOW_BASE + d3, 28, 1, 0, 0, 0, 1, link(DESC0 + 32));
    fill_rows(1, WINDOW_BASE + 32'h1_0000, 40, 1, 0);
    put_desc(DESC0 + 32, WINDOW_BASE + 32'h1_0000, EXT0 + 32'h8000, 40, 1, 0, 0, 1, 1, link(d3));
    run_chains(DESC0, NONE);
    d1_status = spm_index(WINDOW_BASE + DESC0 + 32'h1C);
    d3_first = spm_index(WINDOW_BASE + d3);
    status_cycle = write_seen.exists(d1_status) ? write_seen[d1_status][0] : -1;
    read_cycle = read_seen.exists(d3_first) ? read_seen[d3_first][0] : -1;
    if (status_cycle < 0 || read_cycle < 0) tb_error("D1's status write or D3's read not seen");
    else if (read_cycle <= status_cycle)
      tb_error($sformatf("D3 read in cycle %0d, D1's status written in cycle %0d", read_cycle,
                         status_cycle));
  endtask

  // REGISTER-FILE MODEL
  // A read of an entry never written, or written in the same cycle, is X
  logic rf_we = 1'b0;
  logic [5:0] rf_waddr = '0;
  logic [63:0] rf_wdata = '0;
  logic rf_re = 1'b0;
  logic [5:0] rf_raddr = '0;
  logic [63:0] rf_rdata;

  tri_rf_64x64 u_rf_probe (
      .clk         (clk),
      .write_enable(rf_we),
      .write_addr  (rf_waddr),
      .write_data  (rf_wdata),
      .read_enable (rf_re),
      .read_addr   (rf_raddr),
      .read_data   (rf_rdata)
  );

  task automatic rf_cycle(bit we, int waddr, logic [63:0] wdata, bit re, int raddr);
    @(negedge clk);
    rf_we = we;
    rf_waddr = 6'(waddr);
    rf_wdata = wdata;
    rf_re = re;
    rf_raddr = 6'(raddr);
    @(negedge clk);
    rf_we = 0;
    rf_re = 0;
  endtask

  task automatic case_rf_unknown_read();
    rf_cycle(0, 0, 0, 1, 17);
    if (!u_rf_probe.u_macro.unknown_read_reg) tb_error("read of an unwritten entry is not unknown");
    rf_cycle(1, 17, 64'h0123_4567_89AB_CDEF, 1, 17);
    if (!u_rf_probe.u_macro.unknown_read_reg) tb_error("read of an entry written in the same cycle is not unknown");
    rf_cycle(0, 0, 0, 1, 17);
    if (u_rf_probe.u_macro.unknown_read_reg || rf_rdata !== 64'h0123_4567_89AB_CDEF)
      tb_error($sformatf("written entry reads %h", rf_rdata));
    rf_cycle(0, 0, 0, 1, 18);
    if (!u_rf_probe.u_macro.unknown_read_reg) tb_error("read of entry 18 is not unknown");
  endtask

  task automatic case_reset();
    logic [31:0] value;
    random_chain(0, 4, 500, 6);
    random_chain(1, 4, 500, 6);
    apply_setup();
    start(0, DESC0);
    start(1, DESC1);
    repeat (200 + int'(rng.below(300))) @(negedge clk);
    do_reset(3);
    for (int c = 0; c < 2; c++)
    for (int w = 0; w < 6; w++) begin
      reg_read(c, w, value);
      if (value != 0) tb_error($sformatf("channel %0d word %0d reads %h after reset", c, w, value));
    end
    case_setup();
    random_chain(0, 3, 200, 4);
    random_chain(1, 3, 200, 4);
    run_chains(DESC0, DESC1);
  endtask

  // WATCHDOG
  longint unsigned timeout = 20000000;
  initial begin
    void'($value$plusargs("timeout=%d", timeout));
    wait (cycle >= timeout);
    tb_error($sformatf("watchdog: %0d cycles", timeout));
    end_case();
    $display("dma: %0d passed, %0d failed", cases_passed, cases_failed + 1);
    $fatal(1, "watchdog");
  end

  // CASE LIST
  string CASE_NAMES[$] = {
      "registers",
      "align_to_spm",
      "align_to_ext",
      "lengths_to_spm",
      "lengths_to_ext",
      "stride_2d_to_spm",
      "stride_2d_to_ext",
      "region",
      "both_channels",
      "slow_banks",
      "bandwidth",
      "rd_slverr",
      "rd_decerr",
      "wr_slverr",
      "wr_decerr",
      "spm_err_read",
      "spm_err_write",
      "spm_err_desc",
      "bad_desc",
      "check_time",
      "abort_to_spm",
      "abort_to_ext",
      "abort_at_status",
      "abort_desc_err",
      "start_busy",
      "reset_mid_transfer",
      "abort_rounds_to_ext",
      "prefetch_rd_error",
      "b_error_window",
      "abort_in_b_window",
      "abort_prefetched",
      "abort_status_pending_to_spm",
      "abort_status_pending_to_ext",
      "chain_one_byte",
      "chain_max_to_spm",
      "chain_max_to_ext",
      "rsp_all_tiles",
      "rsp_reverse_words",
      "self_writing_chain",
      "ring_of_two",
      "quad_rate_free_lanes",
      "prefetch_rd_error_tail",
      "prefetch_bad_desc_tail",
      "chain_writes_d3",
      "rf_unknown_read",
      "reset_first_cycle"
  };

  string only = "";
  int ran_cases = 0;
  int abort_rounds = 6;
  int random_rounds = 1;

  task automatic run(string name);
    if (only != "" && only != name) return;
    ran_cases++;
    case_setup();
    begin_case(name);
    do_reset();
    case (name)
      "registers": case_registers();
      "align_to_spm": case_alignment(0);
      "align_to_ext": case_alignment(1);
      "lengths_to_spm": case_lengths(0);
      "lengths_to_ext": case_lengths(1);
      "stride_2d_to_spm": case_2d(0);
      "stride_2d_to_ext": case_2d(1);
      "region": case_region();
      "both_channels": for (int i = 0; i < random_rounds; i++) begin
        case_setup();
        case_both();
      end
      "slow_banks": case_slow_banks();
      "bandwidth": case_bandwidth();
      "rd_slverr": case_error_read(RESP_SLVERR);
      "rd_decerr": case_error_read(RESP_DECERR);
      "wr_slverr": case_error_write(RESP_SLVERR);
      "wr_decerr": case_error_write(RESP_DECERR);
      "spm_err_read": case_error_spm_read();
      "spm_err_write": case_error_spm_write();
      "spm_err_desc": case_error_spm_desc();
      "bad_desc": case_bad_desc();
      "check_time": case_check_time();
      "abort_to_spm": case_abort(0, abort_rounds);
      "abort_to_ext": case_abort(1, abort_rounds);
      "abort_at_status": case_abort_at_status();
      "abort_desc_err": case_abort_desc_err();
      "start_busy": case_start_busy();
      "reset_mid_transfer": case_reset();
      "abort_rounds_to_ext": case_abort_rounds();
      "prefetch_rd_error": case_prefetch_read_error();
      "b_error_window": case_b_error_window(0);
      "abort_in_b_window": case_b_error_window(1);
      "abort_prefetched": case_abort_prefetched();
      "abort_status_pending_to_spm": case_abort_status_pending(0);
      "abort_status_pending_to_ext": case_abort_status_pending(1);
      "chain_one_byte": case_chain_one_byte();
      "chain_max_to_spm": case_chain_max_length(0);
      "chain_max_to_ext": case_chain_max_length(1);
      "rsp_all_tiles": case_rsp_shape(0);
      "rsp_reverse_words": case_rsp_shape(1);
      "self_writing_chain": case_self_writing_chain();
      "ring_of_two": case_ring_of_two();
      "quad_rate_free_lanes": case_quad_rate_free_lanes();
      "prefetch_rd_error_tail": case_prefetch_error_tail(1);
      "prefetch_bad_desc_tail": case_prefetch_error_tail(0);
      "chain_writes_d3": case_chain_writes_d3();
      "rf_unknown_read": case_rf_unknown_read();
      "reset_first_cycle":
      if (first_cycle_high != 0)
        tb_error($sformatf(
                 "%0d resets with an output high in their first cycle, last: %s",
                 first_cycle_high,
                 first_cycle_what
                 ));
      default: tb_error($sformatf("unknown case %s", name));
    endcase
    end_case();
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("case=%s", only));
    void'($value$plusargs("abort_rounds=%d", abort_rounds));
    void'($value$plusargs("random_rounds=%d", random_rounds));
    rng = new(seed);
    foreach (CASE_NAMES[i]) run(CASE_NAMES[i]);
    if (ran_cases == 0) begin
      $display("tb_dma: no test matches %s", only);
      cases_failed++;
    end
    tb_info($sformatf("read bursts in flight at most %0d, write bursts %0d, read beats per channel %0d",
                      rd_bursts_max, wr_bursts_max, rd_beats_max));
    $display("dma: %0d passed, %0d failed", cases_passed, cases_failed);
    if (cases_failed == 0) $finish;
    else $fatal(1, "dma unit failures");
  end

endmodule
