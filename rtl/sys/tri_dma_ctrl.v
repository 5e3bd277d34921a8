// DMA control: channel registers, interrupts and the arbitration of both channels onto AXI.
`include "tri_defs.vh"

module tri_dma_ctrl (
    input  wire                          clk,
    input  wire                          rst_n,

    // REGISTERS
    input  wire                          s_reg_valid,
    input  wire                          s_reg_write,
    input  wire [                   3:0] s_reg_be,
    input  wire [                  31:0] s_reg_wdata,
    input  wire [  `TRI_BLOCK_OFS_W-3:0] s_reg_addr,
    output reg  [                  31:0] s_reg_rdata,

    // INTERRUPTS
    output wire [                   1:0] irq_host_dma,
    output wire                          irq_dma,

    // CHANNEL CONTROL
    output wire [                   1:0] ch_start,
    output wire [                   1:0] ch_abort,
    output wire [                  27:0] ch_desc_ptr,
    input  wire [                   1:0] ch_busy,
    input  wire [                   1:0] ch_aborting,
    input  wire [                  15:0] ch_code,
    input  wire [                  27:0] ch_cur_desc,
    input  wire [                   1:0] ch_done,
    input  wire [                   1:0] ch_error,
    input  wire [                   1:0] ch_draining,

    // CHANNEL READ ADDRESS
    input  wire [                   1:0] s_ch_ar_valid,
    output wire [                   1:0] s_ch_ar_ready,
    output wire [                   1:0] ch_ar_hold,

    // CHANNEL WRITE
    input  wire [                   1:0] s_ch_aw_valid,
    output wire [                   1:0] s_ch_aw_ready,
    output wire [                   1:0] ch_aw_hold,
    input  wire [                  63:0] s_ch_aw_addr,
    input  wire [                  15:0] s_ch_aw_len,
    input  wire [                   1:0] s_ch_w_valid,
    output wire [                   1:0] s_ch_w_ready,
    input  wire [                 255:0] s_ch_w_data,
    input  wire [                  31:0] s_ch_w_strb,

    // CHANNEL SCRATCHPAD
    input  wire [                   1:0] s_ch_quad_valid,
    output wire [                   1:0] s_ch_quad_ready,
    input  wire [                   3:0] s_ch_quad_tile,
    input  wire [                   7:0] s_ch_quad_lane_valid,
    input  wire [      8*`TRI_REQ_W-1:0] s_ch_quad_req,

    // AXI READ
    output wire [                   1:0] m_ar_valid,
    input  wire [                   1:0] m_ar_ready,
    input  wire [                   1:0] s_r_valid,
    input  wire                          s_r_last,

    // AXI WRITE
    output wire                          m_aw_valid,
    input  wire                          m_aw_ready,
    output wire                          m_aw_channel,
    output wire [                  31:0] m_aw_addr,
    output wire [                   7:0] m_aw_len,
    output wire                          m_w_valid,
    input  wire                          m_w_ready,
    output wire [                 127:0] m_w_data,
    output wire [                  15:0] m_w_strb,
    output wire                          m_w_last,
    input  wire [                   1:0] s_b_valid,

    // SCRATCHPAD
    output wire                          m_quad_valid,
    input  wire                          m_quad_ready,
    output wire [                   1:0] m_quad_tile,
    output wire [                   3:0] m_quad_lane_valid,
    output wire [      4*`TRI_REQ_W-1:0] m_quad_req
);

  localparam NUM_CHANNELS = 2;
  localparam REQ_W = `TRI_REQ_W;
  localparam [4:0] READ_BURST_LIMIT = 5'd16;
  localparam [3:0] WRITE_BURST_LIMIT = 4'd8;
  localparam ORDER_DEPTH = 8;

  // REGISTER OFFSETS (word index inside a channel's 0x40 bytes)
  localparam [3:0] REG_DESC_PTR = 4'd0;
  localparam [3:0] REG_CTRL = 4'd1;
  localparam [3:0] REG_STATUS = 4'd2;
  localparam [3:0] REG_CUR_DESC = 4'd3;
  localparam [3:0] REG_IRQ_EN = 4'd4;
  localparam [3:0] REG_IRQ_STATUS = 4'd5;
  localparam CTRL_START = 0;
  localparam CTRL_ABORT = 1;

  // REGISTER FILE
  reg  [            13:0] desc_ptr_reg    [0:NUM_CHANNELS-1];
  reg  [             1:0] irq_en_reg      [0:NUM_CHANNELS-1];
  reg  [             1:0] irq_status_reg  [0:NUM_CHANNELS-1];
  reg  [NUM_CHANNELS-1:0] irq_host_reg;
  reg                     irq_dma_reg;

  wire                    reg_in_block = (s_reg_addr[`TRI_BLOCK_OFS_W-3:5] == 0);
  wire                    reg_channel = s_reg_addr[4];
  wire [             3:0] reg_index = s_reg_addr[3:0];
  wire                    reg_write = s_reg_valid && s_reg_write && reg_in_block;

  genvar c;
  generate
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin : gen_regs
      wire selected = reg_write && (reg_channel == c);
      wire ctrl_write = selected && (reg_index == REG_CTRL) && s_reg_be[0];
      assign ch_start[c] = ctrl_write && s_reg_wdata[CTRL_START] && !s_reg_wdata[CTRL_ABORT];
      assign ch_abort[c] = ctrl_write && s_reg_wdata[CTRL_ABORT];
      assign ch_desc_ptr[c*14+:14] = desc_ptr_reg[c];

      wire [1:0] irq_clear = (selected && (reg_index == REG_IRQ_STATUS) && s_reg_be[0]) ?
                             s_reg_wdata[1:0] : 2'b00;
      wire [1:0] irq_set = {ch_error[c], ch_done[c]};

      always @(posedge clk) begin
        if (!rst_n) begin
          desc_ptr_reg[c]   <= 14'd0;
          irq_en_reg[c]     <= 2'd0;
          irq_status_reg[c] <= 2'd0;
        end else begin
          if (selected && (reg_index == REG_DESC_PTR)) begin
            if (s_reg_be[0]) desc_ptr_reg[c][2:0] <= s_reg_wdata[7:5];
            if (s_reg_be[1]) desc_ptr_reg[c][10:3] <= s_reg_wdata[15:8];
            if (s_reg_be[2]) desc_ptr_reg[c][13:11] <= s_reg_wdata[18:16];
          end
          if (selected && (reg_index == REG_IRQ_EN) && s_reg_be[0]) begin
            irq_en_reg[c] <= s_reg_wdata[1:0];
          end
          irq_status_reg[c] <= (irq_status_reg[c] & ~irq_clear) | irq_set;
        end
      end
    end
  endgenerate

  // REGISTER READ
  always @(*) begin
    s_reg_rdata = 32'd0;
    if (reg_in_block) begin
      case (reg_index)
        REG_DESC_PTR: s_reg_rdata = {13'd0, desc_ptr_reg[reg_channel], 5'd0};
        REG_STATUS:
        s_reg_rdata = {
          16'd0,
          ch_code[reg_channel*8+:8],
          6'd0,
          ch_aborting[reg_channel],
          ch_busy[reg_channel]
        };
        REG_CUR_DESC: s_reg_rdata = {13'd0, ch_cur_desc[reg_channel*14+:14], 5'd0};
        REG_IRQ_EN: s_reg_rdata = {30'd0, irq_en_reg[reg_channel]};
        REG_IRQ_STATUS: s_reg_rdata = {30'd0, irq_status_reg[reg_channel]};
        default: s_reg_rdata = 32'd0;
      endcase
    end
  end

  // INTERRUPTS
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_host_reg <= {NUM_CHANNELS{1'b0}};
      irq_dma_reg  <= 1'b0;
    end else begin
      irq_host_reg[0] <= |(irq_status_reg[0] & irq_en_reg[0]);
      irq_host_reg[1] <= |(irq_status_reg[1] & irq_en_reg[1]);
      irq_dma_reg     <= |(irq_status_reg[0] & irq_en_reg[0]) |
                         (|(irq_status_reg[1] & irq_en_reg[1]));
    end
  end

  assign irq_host_dma = irq_host_reg & {NUM_CHANNELS{rst_n}};
  assign irq_dma      = irq_dma_reg && rst_n;

  // READ BURST LIMIT
  // One channel at a time presents AR, and it keeps presenting until the
  // burst is accepted, so a presented AR never changes or falls. The master
  // takes at most one AR and returns at most one R beat per cycle.
  reg  [4:0] reads_out_reg;
  reg        ar_pick_reg;
  reg        ar_lock_reg;
  wire       read_room = (reads_out_reg != READ_BURST_LIMIT);
  wire       ar_pick = ar_lock_reg ? ar_pick_reg :
                       ((s_ch_ar_valid == 2'b11) ? !ar_pick_reg : s_ch_ar_valid[1]);
  wire       ar_present = rst_n && read_room && s_ch_ar_valid[ar_pick];
  wire       ar_taken = ar_present && m_ar_ready[ar_pick];
  wire       read_done = (|s_r_valid) && s_r_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_out_reg <= 5'd0;
      ar_pick_reg   <= 1'b1;
      ar_lock_reg   <= 1'b0;
    end else begin
      reads_out_reg <= reads_out_reg + {4'd0, ar_taken} - {4'd0, read_done};
      ar_lock_reg   <= ar_present && !ar_taken;
      if (ar_present) begin
        ar_pick_reg <= ar_pick;
      end
    end
  end

  assign m_ar_valid    = {ar_pick, !ar_pick} & {NUM_CHANNELS{ar_present}};
  assign s_ch_ar_ready = {ar_pick, !ar_pick} & {NUM_CHANNELS{ar_taken}};
  assign ch_ar_hold    = {ar_pick_reg, !ar_pick_reg} & {NUM_CHANNELS{ar_lock_reg}};

  // QUAD ARBITRATION
  reg  quad_last_reg;  // channel granted last
  wire quad_pick = (s_ch_quad_valid == 2'b11) ? !quad_last_reg : s_ch_quad_valid[1];
  wire quad_taken = m_quad_valid && m_quad_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      quad_last_reg <= 1'b1;
    end else if (quad_taken) begin
      quad_last_reg <= quad_pick;
    end
  end

  assign m_quad_valid      = rst_n && (|s_ch_quad_valid);
  assign m_quad_tile       = s_ch_quad_tile[quad_pick*2+:2];
  assign m_quad_lane_valid = s_ch_quad_lane_valid[quad_pick*4+:4];
  assign m_quad_req        = s_ch_quad_req[quad_pick*4*REQ_W+:4*REQ_W];
  assign s_ch_quad_ready   = {quad_pick, !quad_pick} & {NUM_CHANNELS{m_quad_ready}};

  // WRITE BURST ORDER
  reg  [8:0] order_reg       [0:ORDER_DEPTH-1];  // channel and AWLEN[3:0]
  reg  [2:0] order_head_reg;
  reg  [2:0] order_tail_reg;
  reg  [3:0] order_count_reg;
  reg  [3:0] writes_out_reg;
  reg  [3:0] beat_reg;
  reg        aw_last_reg;

  // A presented AW keeps its channel until it is accepted
  reg        aw_lock_reg;
  wire       write_room = (writes_out_reg != WRITE_BURST_LIMIT) &&
                          (order_count_reg != WRITE_BURST_LIMIT);
  wire       aw_pick = aw_lock_reg ? aw_last_reg :
                       ((s_ch_aw_valid == 2'b11) ? !aw_last_reg : s_ch_aw_valid[1]);
  wire       aw_taken = m_aw_valid && m_aw_ready;

  assign m_aw_valid    = rst_n && write_room && s_ch_aw_valid[aw_pick];
  assign m_aw_channel  = aw_pick;
  assign m_aw_addr     = s_ch_aw_addr[aw_pick*32+:32];
  assign m_aw_len      = s_ch_aw_len[aw_pick*8+:8];
  assign s_ch_aw_ready = {aw_pick, !aw_pick} & {NUM_CHANNELS{aw_taken}};
  assign ch_aw_hold    = {aw_last_reg, !aw_last_reg} & {NUM_CHANNELS{aw_lock_reg}};

  // W SEQUENCER
  // Beats follow AW order. A draining channel's beats go out at once with
  // zero strobes, and its ready still pulses so that it counts them as sent.
  wire [8:0] order_head = order_reg[order_head_reg];
  wire       head_channel = order_head[8];
  wire [3:0] head_len = order_head[3:0];
  wire       order_valid = (order_count_reg != 4'd0);
  wire       head_draining = ch_draining[head_channel];
  wire       w_taken = m_w_valid && m_w_ready;
  wire       w_last = (beat_reg == head_len);

  assign m_w_valid    = rst_n && order_valid && (head_draining || s_ch_w_valid[head_channel]);
  assign m_w_data     = head_draining ? 128'd0 : s_ch_w_data[head_channel*128+:128];
  assign m_w_strb     = head_draining ? 16'd0 : s_ch_w_strb[head_channel*16+:16];
  assign m_w_last     = w_last;
  assign s_ch_w_ready = {head_channel, !head_channel} & {NUM_CHANNELS{order_valid && m_w_ready}};

  wire b_taken = |s_b_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      order_head_reg  <= 3'd0;
      order_tail_reg  <= 3'd0;
      order_count_reg <= 4'd0;
      writes_out_reg  <= 4'd0;
      beat_reg        <= 4'd0;
      aw_last_reg     <= 1'b1;
      aw_lock_reg     <= 1'b0;
    end else begin
      aw_lock_reg <= m_aw_valid && !m_aw_ready;
      if (m_aw_valid) begin
        aw_last_reg <= aw_pick;
      end
      order_count_reg <= order_count_reg + {3'd0, aw_taken} - {3'd0, w_taken && w_last};
      writes_out_reg  <= writes_out_reg + {3'd0, aw_taken} - {3'd0, b_taken};
      if (aw_taken) begin
        order_tail_reg <= order_tail_reg + 3'd1;
      end
      if (w_taken) begin
        if (w_last) begin
          order_head_reg <= order_head_reg + 3'd1;
          beat_reg       <= 4'd0;
        end else begin
          beat_reg <= beat_reg + 4'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (aw_taken) begin
      order_reg[order_tail_reg] <= {aw_pick, 4'd0, m_aw_len[3:0]};
    end
  end

  wire unused_bits = |{order_head[7:4], m_aw_len[7:4], s_reg_be[3]};

endmodule
