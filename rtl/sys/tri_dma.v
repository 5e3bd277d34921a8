// Two-channel descriptor DMA between the AXI master and the scratchpad quad lanes.
`include "tri_defs.vh"

module tri_dma #(
    parameter [31:0] WINDOW_BASE = `TRI_WINDOW_BASE_DEFAULT
) (
    input  wire                                      clk,
    input  wire                                      rst_n,

    // REGISTERS
    input  wire                                      s_reg_valid,
    input  wire                                      s_reg_write,
    input  wire [                               3:0] s_reg_be,
    input  wire [                              31:0] s_reg_wdata,
    input  wire [              `TRI_BLOCK_OFS_W-3:0] s_reg_addr,
    output wire [                              31:0] s_reg_rdata,
    input  wire [`TRI_NUM_REGIONS*`TRI_REGION_W-1:0] region_cfg,

    // AXI READ
    output wire [                               1:0] m_ar_valid,
    input  wire [                               1:0] m_ar_ready,
    output wire [                              63:0] m_ar_addr,
    output wire [                              15:0] m_ar_len,
    input  wire [                               1:0] s_r_valid,
    input  wire [                             127:0] s_r_data,
    input  wire                                      s_r_err,
    input  wire                                      s_r_decerr,
    input  wire                                      s_r_last,

    // AXI WRITE
    output wire                                      m_aw_valid,
    input  wire                                      m_aw_ready,
    output wire                                      m_aw_channel,
    output wire [                              31:0] m_aw_addr,
    output wire [                               7:0] m_aw_len,
    output wire                                      m_w_valid,
    input  wire                                      m_w_ready,
    output wire [                             127:0] m_w_data,
    output wire [                              15:0] m_w_strb,
    output wire                                      m_w_last,
    input  wire [                               1:0] s_b_valid,
    input  wire                                      s_b_err,
    input  wire                                      s_b_decerr,

    // SCRATCHPAD
    output wire                                      m_quad_valid,
    input  wire                                      m_quad_ready,
    output wire [                               1:0] m_quad_tile,
    output wire [                               3:0] m_quad_lane_valid,
    output wire [                  4*`TRI_REQ_W-1:0] m_quad_req,
    input  wire [                `TRI_NUM_BANKS-1:0] s_sys_rsp_valid,
    input  wire [     `TRI_NUM_BANKS*`TRI_RSP_W-1:0] s_sys_rsp,

    // INTERRUPTS
    output wire [                               1:0] irq_host_dma,
    output wire                                      irq_dma
);

  localparam NUM_CHANNELS = 2;
  localparam REQ_W = `TRI_REQ_W;

  // CHANNEL WIRES
  wire [NUM_CHANNELS-1:0] ch_busy;
  wire [NUM_CHANNELS-1:0] ch_aborting;
  wire [            15:0] ch_code;
  wire [            27:0] ch_cur_desc;
  wire [NUM_CHANNELS-1:0] ch_done;
  wire [NUM_CHANNELS-1:0] ch_error;
  wire [NUM_CHANNELS-1:0] ch_start;
  wire [NUM_CHANNELS-1:0] ch_abort;
  wire [            27:0] ch_desc_ptr;

  wire [NUM_CHANNELS-1:0] ch_ar_valid;
  wire [NUM_CHANNELS-1:0] ch_ar_ready;
  wire [NUM_CHANNELS-1:0] ch_ar_hold;
  wire [NUM_CHANNELS-1:0] ch_aw_hold;
  wire [NUM_CHANNELS-1:0] ch_aw_valid;
  wire [NUM_CHANNELS-1:0] ch_aw_ready;
  wire [            63:0] ch_aw_addr;
  wire [            15:0] ch_aw_len;
  wire [NUM_CHANNELS-1:0] ch_w_valid;
  wire [NUM_CHANNELS-1:0] ch_w_ready;
  wire [           255:0] ch_w_data;
  wire [            31:0] ch_w_strb;
  wire [NUM_CHANNELS-1:0] ch_draining;
  wire [NUM_CHANNELS-1:0] ch_quad_valid;
  wire [NUM_CHANNELS-1:0] ch_quad_ready;
  wire [             3:0] ch_quad_tile;
  wire [             7:0] ch_quad_lane_valid;
  wire [     8*REQ_W-1:0] ch_quad_req;

  // REGISTERS AND ARBITRATION
  tri_dma_ctrl u_ctrl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_reg_valid         (s_reg_valid),
      .s_reg_write         (s_reg_write),
      .s_reg_be            (s_reg_be),
      .s_reg_wdata         (s_reg_wdata),
      .s_reg_addr          (s_reg_addr),
      .s_reg_rdata         (s_reg_rdata),
      .irq_host_dma        (irq_host_dma),
      .irq_dma             (irq_dma),
      .ch_start            (ch_start),
      .ch_abort            (ch_abort),
      .ch_desc_ptr         (ch_desc_ptr),
      .ch_busy             (ch_busy),
      .ch_aborting         (ch_aborting),
      .ch_code             (ch_code),
      .ch_cur_desc         (ch_cur_desc),
      .ch_done             (ch_done),
      .ch_error            (ch_error),
      .ch_draining         (ch_draining),
      .s_ch_ar_valid       (ch_ar_valid),
      .s_ch_ar_ready       (ch_ar_ready),
      .ch_ar_hold          (ch_ar_hold),
      .s_ch_aw_valid       (ch_aw_valid),
      .s_ch_aw_ready       (ch_aw_ready),
      .ch_aw_hold          (ch_aw_hold),
      .s_ch_aw_addr        (ch_aw_addr),
      .s_ch_aw_len         (ch_aw_len),
      .s_ch_w_valid        (ch_w_valid),
      .s_ch_w_ready        (ch_w_ready),
      .s_ch_w_data         (ch_w_data),
      .s_ch_w_strb         (ch_w_strb),
      .s_ch_quad_valid     (ch_quad_valid),
      .s_ch_quad_ready     (ch_quad_ready),
      .s_ch_quad_tile      (ch_quad_tile),
      .s_ch_quad_lane_valid(ch_quad_lane_valid),
      .s_ch_quad_req       (ch_quad_req),
      .m_ar_valid          (m_ar_valid),
      .m_ar_ready          (m_ar_ready),
      .s_r_valid           (s_r_valid),
      .s_r_last            (s_r_last),
      .m_aw_valid          (m_aw_valid),
      .m_aw_ready          (m_aw_ready),
      .m_aw_channel        (m_aw_channel),
      .m_aw_addr           (m_aw_addr),
      .m_aw_len            (m_aw_len),
      .m_w_valid           (m_w_valid),
      .m_w_ready           (m_w_ready),
      .m_w_data            (m_w_data),
      .m_w_strb            (m_w_strb),
      .m_w_last            (m_w_last),
      .s_b_valid           (s_b_valid),
      .m_quad_valid        (m_quad_valid),
      .m_quad_ready        (m_quad_ready),
      .m_quad_tile         (m_quad_tile),
      .m_quad_lane_valid   (m_quad_lane_valid),
      .m_quad_req          (m_quad_req)
  );

  // CHANNELS
  genvar c;

  generate
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin : gen_channel
      localparam [`TRI_SRC_W-1:0] SOURCE = (c == 0) ? `TRI_SRC_DMA0 : `TRI_SRC_DMA1;

      tri_dma_chan #(
          .WINDOW_BASE(WINDOW_BASE),
          .SOURCE     (SOURCE)
      ) u_channel (
          .clk              (clk),
          .rst_n            (rst_n),
          .start            (ch_start[c]),
          .abort            (ch_abort[c]),
          .desc_ptr         (ch_desc_ptr[c*14+:14]),
          .busy             (ch_busy[c]),
          .aborting         (ch_aborting[c]),
          .code             (ch_code[c*8+:8]),
          .cur_desc         (ch_cur_desc[c*14+:14]),
          .done_pulse       (ch_done[c]),
          .error_pulse      (ch_error[c]),
          .region_cfg       (region_cfg),
          .m_ar_valid       (ch_ar_valid[c]),
          .m_ar_ready       (ch_ar_ready[c]),
          .ar_hold          (ch_ar_hold[c]),
          .m_ar_addr        (m_ar_addr[c*32+:32]),
          .m_ar_len         (m_ar_len[c*8+:8]),
          .s_r_valid        (s_r_valid[c]),
          .s_r_data         (s_r_data),
          .s_r_err          (s_r_err),
          .s_r_decerr       (s_r_decerr),
          .m_aw_valid       (ch_aw_valid[c]),
          .m_aw_ready       (ch_aw_ready[c]),
          .aw_hold          (ch_aw_hold[c]),
          .m_aw_addr        (ch_aw_addr[c*32+:32]),
          .m_aw_len         (ch_aw_len[c*8+:8]),
          .m_w_valid        (ch_w_valid[c]),
          .m_w_ready        (ch_w_ready[c]),
          .m_w_data         (ch_w_data[c*128+:128]),
          .m_w_strb         (ch_w_strb[c*16+:16]),
          .draining         (ch_draining[c]),
          .s_b_valid        (s_b_valid[c]),
          .s_b_err          (s_b_err),
          .s_b_decerr       (s_b_decerr),
          .m_quad_valid     (ch_quad_valid[c]),
          .m_quad_ready     (ch_quad_ready[c]),
          .m_quad_tile      (ch_quad_tile[c*2+:2]),
          .m_quad_lane_valid(ch_quad_lane_valid[c*4+:4]),
          .m_quad_req       (ch_quad_req[c*4*REQ_W+:4*REQ_W]),
          .s_sys_rsp_valid  (s_sys_rsp_valid),
          .s_sys_rsp        (s_sys_rsp)
      );
    end
  endgenerate

endmodule
