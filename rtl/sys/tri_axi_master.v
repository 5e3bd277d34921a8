// System AXI4 master: refills, DMA bursts and system bus accesses, responses routed back by ID.
`include "tri_defs.vh"

module tri_axi_master (
    input wire clk,
    input wire rst_n,

    // WRITE ADDRESS
    output wire [ 3:0] m_axi_awid,
    output wire [31:0] m_axi_awaddr,
    output wire [ 7:0] m_axi_awlen,
    output wire [ 2:0] m_axi_awsize,
    output wire [ 1:0] m_axi_awburst,
    output wire        m_axi_awlock,
    output wire [ 3:0] m_axi_awcache,
    output wire [ 2:0] m_axi_awprot,
    output wire        m_axi_awvalid,
    input  wire        m_axi_awready,

    // WRITE DATA
    output wire [127:0] m_axi_wdata,
    output wire [ 15:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,

    // WRITE RESPONSE
    input  wire [3:0] m_axi_bid,
    input  wire [1:0] m_axi_bresp,
    input  wire       m_axi_bvalid,
    output wire       m_axi_bready,

    // READ ADDRESS
    output wire [ 3:0] m_axi_arid,
    output wire [31:0] m_axi_araddr,
    output wire [ 7:0] m_axi_arlen,
    output wire [ 2:0] m_axi_arsize,
    output wire [ 1:0] m_axi_arburst,
    output wire        m_axi_arlock,
    output wire [ 3:0] m_axi_arcache,
    output wire [ 2:0] m_axi_arprot,
    output wire        m_axi_arvalid,
    input  wire        m_axi_arready,

    // READ DATA
    input  wire [  3:0] m_axi_rid,
    input  wire [127:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,

    // REFILLS
    input  wire [  3:0] s_refill_req_valid,
    output wire [  3:0] s_refill_req_ready,
    input  wire [127:0] s_refill_req_addr,
    output wire [  3:0] s_refill_rsp_valid,
    output wire [511:0] s_refill_rsp_data,
    output wire [  3:0] s_refill_rsp_last,
    output wire [  3:0] s_refill_rsp_err,

    // DMA READS
    input  wire [  1:0] s_dma_ar_valid,
    output wire [  1:0] s_dma_ar_ready,
    input  wire [ 63:0] s_dma_ar_addr,
    input  wire [ 15:0] s_dma_ar_len,
    output wire [  1:0] s_dma_r_valid,
    output wire [127:0] s_dma_r_data,
    output wire         s_dma_r_err,
    output wire         s_dma_r_decerr,
    output wire         s_dma_r_last,

    // DMA WRITES
    input  wire         s_dma_aw_valid,
    output wire         s_dma_aw_ready,
    input  wire         s_dma_aw_channel,
    input  wire [ 31:0] s_dma_aw_addr,
    input  wire [  7:0] s_dma_aw_len,
    input  wire         s_dma_w_valid,
    output wire         s_dma_w_ready,
    input  wire [127:0] s_dma_w_data,
    input  wire [ 15:0] s_dma_w_strb,
    input  wire         s_dma_w_last,
    output wire [  1:0] s_dma_b_valid,
    output wire         s_dma_b_err,
    output wire         s_dma_b_decerr,

    // SYSTEM BUS ACCESS
    input  wire         s_sba_ar_valid,
    output wire         s_sba_ar_ready,
    input  wire [ 31:0] s_sba_ar_addr,
    input  wire [  2:0] s_sba_ar_size,
    output wire         s_sba_r_valid,
    output wire [127:0] s_sba_r_data,
    output wire [  1:0] s_sba_r_resp,
    input  wire         s_sba_aw_valid,
    output wire         s_sba_aw_ready,
    input  wire [ 31:0] s_sba_aw_addr,
    input  wire [  2:0] s_sba_aw_size,
    input  wire [127:0] s_sba_w_data,
    input  wire [ 15:0] s_sba_w_strb,
    output wire         s_sba_b_valid,
    output wire [  1:0] s_sba_b_resp
);

  localparam NUM_TILES = 4;
  localparam NUM_SOURCES = 9;  // ID 0 to 3 tile refills, 4 to 7 DMA channels, 8 system bus
  localparam NUM_CHANNELS = 2;
  localparam ID_W = 4;
  localparam SOURCE_W = ID_W;
  localparam INFLIGHT_W = 2;
  localparam [INFLIGHT_W-1:0] REFILL_LIMIT = 2'd2;
  localparam AR_W = ID_W + 32 + 8 + 3 + 2 + 1 + 4 + 3;
  localparam AW_W = ID_W + 32 + 8 + 3 + 3;
  localparam W_W = 128 + 16 + 1;
  localparam BURSTS_W = 4;

  // Refill attributes: two 16-byte beats, instruction, secure, unprivileged,
  // normal non-cacheable bufferable.
  localparam [7:0] REFILL_LEN = 8'd1;
  localparam [2:0] SIZE_16 = 3'd4;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [3:0] REFILL_CACHE = 4'b0010;
  localparam [2:0] REFILL_PROT = 3'b100;

  // DMA attributes: data, secure, unprivileged, normal non-cacheable bufferable.
  // Channel c reads with ID 4+2c and writes with ID 5+2c.
  localparam [3:0] DMA_CACHE = 4'b0010;
  localparam [2:0] DMA_PROT = 3'b000;
  localparam [1:0] DMA_ID_HIGH = 2'b01;

  // System bus attributes: one beat, data, secure, privileged, and the same
  // cache attribute as the other sources.
  localparam SBA_SOURCE = 8;
  localparam [ID_W-1:0] SBA_ID = `TRI_AXI_ID_SBA;
  localparam [7:0] SBA_LEN = 8'd0;
  localparam [2:0] SBA_PROT = 3'b001;

  // REFILL HOLDING REGISTERS
  reg     [  NUM_TILES-1:0] hold_valid_reg;
  reg     [  NUM_TILES-1:0] hold_valid_next;
  reg     [           31:0] hold_addr_reg   [  0:NUM_TILES-1];
  reg     [ INFLIGHT_W-1:0] inflight_reg    [  0:NUM_TILES-1];  // accepted, last beat not yet back
  reg     [ INFLIGHT_W-1:0] inflight_next   [  0:NUM_TILES-1];

  wire    [  NUM_TILES-1:0] refill_accept;
  wire    [  NUM_TILES-1:0] refill_done;

  // SOURCE ARBITRATION
  wire    [NUM_SOURCES-1:0] source_valid;
  wire    [           31:0] source_addr     [0:NUM_SOURCES-1];
  wire    [            7:0] source_len      [0:NUM_SOURCES-1];
  wire    [            2:0] source_prot     [0:NUM_SOURCES-1];
  wire    [            2:0] source_size;
  wire    [NUM_SOURCES-1:0] source_grant;
  wire    [   SOURCE_W-1:0] source_index;
  wire                      source_any;
  wire                      ar_slice_ready;
  wire                      ar_slice_valid;
  wire    [       AR_W-1:0] ar_slice_out;

  // READ DATA REGISTER
  reg                       r_valid_reg;
  reg     [       ID_W-1:0] r_id_reg;
  reg     [          127:0] r_data_reg;
  reg                       r_err_reg;
  reg                       r_decerr_reg;
  reg                       r_last_reg;

  // WRITE RESPONSE REGISTER
  reg                       b_valid_reg;
  reg     [       ID_W-1:0] b_id_reg;
  reg     [            1:0] b_resp_reg;

  integer                   i;
  genvar tile;

  // REFILL INTAKE
  generate
    for (tile = 0; tile < NUM_TILES; tile = tile + 1) begin : gen_tile
      assign s_refill_req_ready[tile] = rst_n && !hold_valid_reg[tile] &&
                                        (inflight_reg[tile] != REFILL_LIMIT);
      assign refill_accept[tile] = s_refill_req_valid[tile] && s_refill_req_ready[tile];
      assign refill_done[tile] = r_valid_reg && r_last_reg && (r_id_reg == tile);
      assign source_valid[tile] = hold_valid_reg[tile];
      assign source_addr[tile] = hold_addr_reg[tile];
      assign source_len[tile] = REFILL_LEN;
      assign source_prot[tile] = REFILL_PROT;

      assign s_refill_rsp_valid[tile] = rst_n && r_valid_reg && (r_id_reg == tile);
      assign s_refill_rsp_data[tile*128+:128] = r_data_reg;
      assign s_refill_rsp_last[tile] = r_last_reg;
      assign s_refill_rsp_err[tile] = r_err_reg;
    end
  endgenerate

  // DMA READ SLOTS
  // Slots 4 and 6 read for channels 0 and 1, slots 5 and 7 carry their writes
  // and never request AR.
  genvar channel;
  generate
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin : gen_dma_slot
      assign source_valid[NUM_TILES+2*channel] = s_dma_ar_valid[channel];
      assign source_addr[NUM_TILES+2*channel] = s_dma_ar_addr[channel*32+:32];
      assign source_len[NUM_TILES+2*channel] = s_dma_ar_len[channel*8+:8];
      assign source_prot[NUM_TILES+2*channel] = DMA_PROT;
      assign source_valid[NUM_TILES+2*channel+1] = 1'b0;
      assign source_addr[NUM_TILES+2*channel+1] = 32'd0;
      assign source_len[NUM_TILES+2*channel+1] = 8'd0;
      assign source_prot[NUM_TILES+2*channel+1] = DMA_PROT;
      assign s_dma_ar_ready[channel] = source_grant[NUM_TILES+2*channel] && ar_slice_ready;
      assign s_dma_r_valid[channel] = rst_n && r_valid_reg &&
          (r_id_reg == {DMA_ID_HIGH, channel[0], 1'b0});
      assign s_dma_b_valid[channel] = rst_n && b_valid_reg &&
          (b_id_reg == {DMA_ID_HIGH, channel[0], 1'b1});
    end
  endgenerate

  assign s_dma_r_data   = r_data_reg;
  assign s_dma_r_err    = r_err_reg;
  assign s_dma_r_decerr = r_decerr_reg;
  assign s_dma_r_last   = r_last_reg;

  // SYSTEM BUS READ SLOT
  assign source_valid[SBA_SOURCE] = s_sba_ar_valid;
  assign source_addr[SBA_SOURCE] = s_sba_ar_addr;
  assign source_len[SBA_SOURCE] = SBA_LEN;
  assign source_prot[SBA_SOURCE] = SBA_PROT;
  assign source_size = source_grant[SBA_SOURCE] ? s_sba_ar_size : SIZE_16;
  assign s_sba_ar_ready = rst_n && source_grant[SBA_SOURCE] && ar_slice_ready;
  assign s_sba_r_valid = rst_n && r_valid_reg && (r_id_reg == SBA_ID);
  assign s_sba_r_data = r_data_reg;
  assign s_sba_r_resp = {r_err_reg, r_decerr_reg};

  always @* begin
    hold_valid_next = hold_valid_reg;
    for (i = 0; i < NUM_TILES; i = i + 1) begin
      inflight_next[i] = inflight_reg[i];
      if (source_grant[i] && ar_slice_ready) begin
        hold_valid_next[i] = 1'b0;
      end
      if (refill_accept[i]) begin
        hold_valid_next[i] = 1'b1;
      end
      if (refill_accept[i] && !refill_done[i]) begin
        inflight_next[i] = inflight_reg[i] + 1'b1;
      end else if (refill_done[i] && !refill_accept[i]) begin
        inflight_next[i] = inflight_reg[i] - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= {NUM_TILES{1'b0}};
      for (i = 0; i < NUM_TILES; i = i + 1) begin
        inflight_reg[i] <= {INFLIGHT_W{1'b0}};
      end
    end else begin
      hold_valid_reg <= hold_valid_next;
      for (i = 0; i < NUM_TILES; i = i + 1) begin
        inflight_reg[i] <= inflight_next[i];
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < NUM_TILES; i = i + 1) begin
      if (refill_accept[i]) begin
        hold_addr_reg[i] <= s_refill_req_addr[i*32+:32];
      end
    end
  end

  // READ ADDRESS
  tri_axi_rr_arbiter #(
      .NUM    (NUM_SOURCES),
      .INDEX_W(SOURCE_W)
  ) ar_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (source_valid),
      .advance    (ar_slice_ready),
      .grant      (source_grant),
      .grant_index(source_index),
      .grant_valid(source_any)
  );

  tri_axi_skid #(
      .WIDTH(AR_W)
  ) ar_slice (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(source_any),
      .s_ready(ar_slice_ready),
      .s_data({
        source_index,
        source_addr[source_index],
        source_len[source_index],
        source_size,
        BURST_INCR,
        1'b0,
        REFILL_CACHE,
        source_prot[source_index]
      }),
      .m_valid(ar_slice_valid),
      .m_ready(m_axi_arready),
      .m_data(ar_slice_out)
  );

  assign m_axi_arvalid = rst_n && ar_slice_valid;
  assign m_axi_arid    = ar_slice_out[AR_W-1-:ID_W];
  assign m_axi_araddr  = ar_slice_out[21+:32];
  assign m_axi_arlen   = ar_slice_out[13+:8];
  assign m_axi_arsize  = ar_slice_out[10+:3];
  assign m_axi_arburst = ar_slice_out[8+:2];
  assign m_axi_arlock  = ar_slice_out[7];
  assign m_axi_arcache = ar_slice_out[3+:4];
  assign m_axi_arprot  = ar_slice_out[0+:3];

  // READ DATA
  assign m_axi_rready  = rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= m_axi_rvalid;
    end
  end

  always @(posedge clk) begin
    r_id_reg   <= m_axi_rid;
    r_data_reg <= m_axi_rdata;
    r_err_reg  <= m_axi_rresp[1];
    r_decerr_reg <= m_axi_rresp[0];
    r_last_reg <= m_axi_rlast;
  end

  // SYSTEM BUS WRITE HOLD
  // A system bus write is taken with its data in one handshake and waits here
  // until its AW and then its beat have entered the slices. AXI4 has no WID, so
  // the beat enters the W slice only after the last beat of every DMA burst
  // whose AW went ahead of it, and DMA beats wait while it is due.
  reg                 sba_aw_hold_reg;
  reg                 sba_w_hold_reg;
  reg  [        31:0] sba_addr_reg;
  reg  [         2:0] sba_size_reg;
  reg  [       127:0] sba_data_reg;
  reg  [        15:0] sba_strb_reg;
  reg  [BURSTS_W-1:0] dma_bursts_reg;  // DMA AWs taken whose last beat is not yet taken
  reg  [BURSTS_W-1:0] dma_bursts_next;
  reg  [BURSTS_W-1:0] sba_ahead_reg;  // DMA bursts whose beats go before the held beat
  reg  [BURSTS_W-1:0] sba_ahead_next;

  wire                aw_slice_ready;
  wire                w_slice_ready;
  wire                sba_write_take = s_sba_aw_valid && s_sba_aw_ready;
  wire                sba_aw_send = sba_aw_hold_reg && aw_slice_ready;
  wire                sba_w_due = sba_w_hold_reg && !sba_aw_hold_reg &&
                                  (sba_ahead_reg == {BURSTS_W{1'b0}});
  wire                sba_w_send = sba_w_due && w_slice_ready;
  wire                dma_aw_take = s_dma_aw_valid && s_dma_aw_ready;
  wire                dma_last_take = s_dma_w_valid && s_dma_w_ready && s_dma_w_last;

  assign s_sba_aw_ready = rst_n && !sba_aw_hold_reg && !sba_w_hold_reg;

  always @* begin
    dma_bursts_next = dma_bursts_reg + {{(BURSTS_W - 1) {1'b0}}, dma_aw_take} -
                      {{(BURSTS_W - 1) {1'b0}}, dma_last_take};
    sba_ahead_next  = sba_ahead_reg;
    if (sba_aw_send) begin
      sba_ahead_next = dma_bursts_next;
    end else if (dma_last_take && (sba_ahead_reg != {BURSTS_W{1'b0}})) begin
      sba_ahead_next = sba_ahead_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sba_aw_hold_reg <= 1'b0;
      sba_w_hold_reg  <= 1'b0;
      dma_bursts_reg  <= {BURSTS_W{1'b0}};
      sba_ahead_reg   <= {BURSTS_W{1'b0}};
    end else begin
      if (sba_write_take) begin
        sba_aw_hold_reg <= 1'b1;
        sba_w_hold_reg  <= 1'b1;
      end
      if (sba_aw_send) begin
        sba_aw_hold_reg <= 1'b0;
      end
      if (sba_w_send) begin
        sba_w_hold_reg <= 1'b0;
      end
      dma_bursts_reg <= dma_bursts_next;
      sba_ahead_reg  <= sba_ahead_next;
    end
  end

  always @(posedge clk) begin
    if (sba_write_take) begin
      sba_addr_reg <= s_sba_aw_addr;
      sba_size_reg <= s_sba_aw_size;
      sba_data_reg <= s_sba_w_data;
      sba_strb_reg <= s_sba_w_strb;
    end
  end

  // WRITE ADDRESS AND DATA
  // A held system bus AW goes ahead of a waiting DMA AW.
  wire            aw_in_valid = s_dma_aw_valid || sba_aw_hold_reg;
  wire [AW_W-1:0] aw_in_data = sba_aw_hold_reg ?
      {SBA_ID, sba_addr_reg, SBA_LEN, sba_size_reg, SBA_PROT} :
      {DMA_ID_HIGH, s_dma_aw_channel, 1'b1, s_dma_aw_addr, s_dma_aw_len, SIZE_16, DMA_PROT};
  wire            w_in_valid = s_dma_w_valid || sba_w_due;
  wire [ W_W-1:0] w_in_data = sba_w_due ? {sba_data_reg, sba_strb_reg, 1'b1} :
      {s_dma_w_data, s_dma_w_strb, s_dma_w_last};
  wire            aw_slice_valid;
  wire [AW_W-1:0] aw_slice_out;
  wire            w_slice_valid;
  wire [ W_W-1:0] w_slice_out;

  assign s_dma_aw_ready = aw_slice_ready && !sba_aw_hold_reg;
  assign s_dma_w_ready  = w_slice_ready && !sba_w_due;

  tri_axi_skid #(
      .WIDTH(AW_W)
  ) aw_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aw_in_valid),
      .s_ready(aw_slice_ready),
      .s_data (aw_in_data),
      .m_valid(aw_slice_valid),
      .m_ready(m_axi_awready),
      .m_data (aw_slice_out)
  );

  tri_axi_skid #(
      .WIDTH(W_W)
  ) w_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(w_in_valid),
      .s_ready(w_slice_ready),
      .s_data (w_in_data),
      .m_valid(w_slice_valid),
      .m_ready(m_axi_wready),
      .m_data (w_slice_out)
  );

  assign m_axi_awvalid = rst_n && aw_slice_valid;
  assign m_axi_awid    = aw_slice_out[AW_W-1-:ID_W];
  assign m_axi_awaddr  = aw_slice_out[14+:32];
  assign m_axi_awlen   = aw_slice_out[6+:8];
  assign m_axi_awsize  = aw_slice_out[3+:3];
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = DMA_CACHE;
  assign m_axi_awprot  = aw_slice_out[0+:3];
  assign m_axi_wvalid  = rst_n && w_slice_valid;
  assign m_axi_wdata   = w_slice_out[17+:128];
  assign m_axi_wstrb   = w_slice_out[1+:16];
  assign m_axi_wlast   = w_slice_out[0];

  // WRITE RESPONSE
  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= m_axi_bvalid;
    end
  end

  always @(posedge clk) begin
    b_id_reg   <= m_axi_bid;
    b_resp_reg <= m_axi_bresp;
  end

  assign m_axi_bready   = rst_n;
  assign s_dma_b_err    = b_resp_reg[1];
  assign s_dma_b_decerr = b_resp_reg[0];
  assign s_sba_b_valid  = rst_n && b_valid_reg && (b_id_reg == SBA_ID);
  assign s_sba_b_resp   = b_resp_reg;

endmodule
