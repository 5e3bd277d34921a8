// System node: AXI ports, host and register traffic, tri_ctrl, tri_sync, tri_dma and tri_dbg.
`include "tri_defs.vh"

module tri_sysnode #(
    parameter [31:0] WINDOW_BASE   = `TRI_WINDOW_BASE_DEFAULT,
    parameter        ENABLE_VECTOR = 1,
    parameter        ENABLE_SECDED = 1,
    parameter        ENABLE_PMP    = 1,
    parameter        S_AXI_ID_W    = 4
) (
    input  wire       clk,
    input  wire       rst_n,
    output wire [1:0] irq_host_dma,
    output wire       irq_host_err,

    // AXI MASTER
    output wire [    `TRI_AXI_M_ID_W-1:0] m_axi_awid,
    output wire [    `TRI_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                    7:0] m_axi_awlen,
    output wire [                    2:0] m_axi_awsize,
    output wire [                    1:0] m_axi_awburst,
    output wire                           m_axi_awlock,
    output wire [                    3:0] m_axi_awcache,
    output wire [                    2:0] m_axi_awprot,
    output wire                           m_axi_awvalid,
    input  wire                           m_axi_awready,
    output wire [  `TRI_AXI_M_DATA_W-1:0] m_axi_wdata,
    output wire [`TRI_AXI_M_DATA_W/8-1:0] m_axi_wstrb,
    output wire                           m_axi_wlast,
    output wire                           m_axi_wvalid,
    input  wire                           m_axi_wready,
    input  wire [    `TRI_AXI_M_ID_W-1:0] m_axi_bid,
    input  wire [                    1:0] m_axi_bresp,
    input  wire                           m_axi_bvalid,
    output wire                           m_axi_bready,
    output wire [    `TRI_AXI_M_ID_W-1:0] m_axi_arid,
    output wire [    `TRI_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                    7:0] m_axi_arlen,
    output wire [                    2:0] m_axi_arsize,
    output wire [                    1:0] m_axi_arburst,
    output wire                           m_axi_arlock,
    output wire [                    3:0] m_axi_arcache,
    output wire [                    2:0] m_axi_arprot,
    output wire                           m_axi_arvalid,
    input  wire                           m_axi_arready,
    input  wire [    `TRI_AXI_M_ID_W-1:0] m_axi_rid,
    input  wire [  `TRI_AXI_M_DATA_W-1:0] m_axi_rdata,
    input  wire [                    1:0] m_axi_rresp,
    input  wire                           m_axi_rlast,
    input  wire                           m_axi_rvalid,
    output wire                           m_axi_rready,

    // AXI SLAVE
    input  wire [         S_AXI_ID_W-1:0] s_axi_awid,
    input  wire [    `TRI_AXI_ADDR_W-1:0] s_axi_awaddr,
    input  wire [                    7:0] s_axi_awlen,
    input  wire [                    2:0] s_axi_awsize,
    input  wire [                    1:0] s_axi_awburst,
    input  wire                           s_axi_awlock,
    input  wire [                    3:0] s_axi_awcache,
    input  wire [                    2:0] s_axi_awprot,
    input  wire                           s_axi_awvalid,
    output wire                           s_axi_awready,
    input  wire [  `TRI_AXI_S_DATA_W-1:0] s_axi_wdata,
    input  wire [`TRI_AXI_S_DATA_W/8-1:0] s_axi_wstrb,
    input  wire                           s_axi_wlast,
    input  wire                           s_axi_wvalid,
    output wire                           s_axi_wready,
    output wire [         S_AXI_ID_W-1:0] s_axi_bid,
    output wire [                    1:0] s_axi_bresp,
    output wire                           s_axi_bvalid,
    input  wire                           s_axi_bready,
    input  wire [         S_AXI_ID_W-1:0] s_axi_arid,
    input  wire [    `TRI_AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [                    7:0] s_axi_arlen,
    input  wire [                    2:0] s_axi_arsize,
    input  wire [                    1:0] s_axi_arburst,
    input  wire                           s_axi_arlock,
    input  wire [                    3:0] s_axi_arcache,
    input  wire [                    2:0] s_axi_arprot,
    input  wire                           s_axi_arvalid,
    output wire                           s_axi_arready,
    output wire [         S_AXI_ID_W-1:0] s_axi_rid,
    output wire [  `TRI_AXI_S_DATA_W-1:0] s_axi_rdata,
    output wire [                    1:0] s_axi_rresp,
    output wire                           s_axi_rlast,
    output wire                           s_axi_rvalid,
    input  wire                           s_axi_rready,

    // NETWORK
    output wire [           `TRI_NUM_TILES*`TRI_LINK_LANES-1:0] m_sys_req_valid,
    output wire [`TRI_NUM_TILES*`TRI_LINK_LANES*`TRI_REQ_W-1:0] m_sys_req,
    input  wire [                           `TRI_NUM_BANKS-1:0] s_sys_credit,
    input  wire [                           `TRI_NUM_BANKS-1:0] s_sys_rsp_valid,
    input  wire [                `TRI_NUM_BANKS*`TRI_RSP_W-1:0] s_sys_rsp,
    input  wire [                           `TRI_NUM_TILES-1:0] s_sysreg_req_valid,
    output wire [                           `TRI_NUM_TILES-1:0] s_sysreg_req_ready,
    input  wire [                `TRI_NUM_TILES*`TRI_REQ_W-1:0] s_sysreg_req,
    output wire [                           `TRI_NUM_TILES-1:0] m_sysreg_rsp_valid,
    output wire [                `TRI_NUM_TILES*`TRI_RSP_W-1:0] m_sysreg_rsp,

    // INSTRUCTION REFILLS
    input  wire [                  `TRI_NUM_TILES-1:0] s_refill_req_valid,
    output wire [                  `TRI_NUM_TILES-1:0] s_refill_req_ready,
    input  wire [  `TRI_NUM_TILES*`TRI_AXI_ADDR_W-1:0] s_refill_req_addr,
    output wire [                  `TRI_NUM_TILES-1:0] s_refill_rsp_valid,
    output wire [`TRI_NUM_TILES*`TRI_AXI_M_DATA_W-1:0] s_refill_rsp_data,
    output wire [                  `TRI_NUM_TILES-1:0] s_refill_rsp_last,
    output wire [                  `TRI_NUM_TILES-1:0] s_refill_rsp_err,

    // HARTS
    output wire [             `TRI_NUM_HARTS*32-1:0] boot_addr,
    output wire [                `TRI_NUM_HARTS-1:0] fetch_enable,
    output wire [                `TRI_NUM_HARTS-1:0] irq_software,
    output wire [                `TRI_NUM_HARTS-1:0] irq_timer,
    output wire [                `TRI_NUM_HARTS-1:0] irq_dma,
    output wire [                `TRI_NUM_HARTS-1:0] event_pulse,
    input  wire [    `TRI_NUM_HARTS*`TRI_PERF_W-1:0] perf_event,
    input  wire [                `TRI_NUM_HARTS-1:0] buserr_valid,
    input  wire [             `TRI_NUM_HARTS*32-1:0] buserr_addr,
    output wire [                              63:0] mtime,
    output wire [`TRI_NUM_REGIONS*`TRI_REGION_W-1:0] region_cfg,

    // BANK ERRORS AND INJECTION
    output wire [           `TRI_NUM_BANKS-1:0] ecc_inject_arm,
    output wire [              `TRI_CODE_W-1:0] ecc_inject_mask,
    input  wire [           `TRI_NUM_BANKS-1:0] ecc_inject_done,
    input  wire [           `TRI_NUM_BANKS-1:0] ecc_corrected,
    input  wire [           `TRI_NUM_BANKS-1:0] ecc_uncorrectable,
    input  wire [`TRI_NUM_BANKS*`TRI_ROW_W-1:0] ecc_row,

    // DEBUG LINK TO THE TILES
    output wire [`TRI_NUM_HARTS-1:0] m_dbg_halt_req,
    output wire [`TRI_NUM_HARTS-1:0] m_dbg_resume_req,
    output wire [`TRI_NUM_HARTS-1:0] m_dbg_reset_halt,
    output wire                      m_dbg_stop,
    output wire                      m_dbg_hart_reset,
    output wire                      m_dbg_cache_inval,
    output wire [`TRI_NUM_TILES-1:0] m_dbg_cmd_start,
    output wire [`TRI_NUM_TILES-1:0] m_dbg_cmd_abort,
    output wire [               1:0] m_dbg_cmd_core,
    output wire [              31:0] m_dbg_cmd_data0,
    output wire [              31:0] m_dbg_cmd_data1,
    output wire [`TRI_NUM_TILES-1:0] m_dbg_fetch_valid,
    output wire [               1:0] m_dbg_fetch_core,
    output wire                      m_dbg_fetch_err,
    output wire [   `TRI_LINE_W-1:0] m_dbg_fetch_data,

    // DEBUG LINK FROM THE TILES
    input wire [   `TRI_NUM_HARTS-1:0] s_dbg_halted,
    input wire [   `TRI_NUM_HARTS-1:0] s_dbg_running,
    input wire [   `TRI_NUM_HARTS-1:0] s_dbg_stopped,
    input wire [   `TRI_NUM_HARTS-1:0] s_dbg_resume_ack,
    input wire [   `TRI_NUM_TILES-1:0] s_dbg_fetch_valid,
    input wire [ `TRI_NUM_TILES*2-1:0] s_dbg_fetch_core,
    input wire [`TRI_NUM_TILES*27-1:0] s_dbg_fetch_addr,
    input wire [   `TRI_NUM_TILES-1:0] s_dbg_done_valid,
    input wire [ `TRI_NUM_TILES*2-1:0] s_dbg_done_core,
    input wire [   `TRI_NUM_TILES-1:0] s_dbg_done_exception,
    input wire [`TRI_NUM_TILES*32-1:0] s_dbg_done_data0,
    input wire [`TRI_NUM_TILES*32-1:0] s_dbg_done_data1
);

  // DMA TO AXI MASTER
  wire [  1:0] dma_ar_valid;
  wire [  1:0] dma_ar_ready;
  wire [ 63:0] dma_ar_addr;
  wire [ 15:0] dma_ar_len;
  wire [  1:0] dma_r_valid;
  wire [127:0] dma_r_data;
  wire         dma_r_err;
  wire         dma_r_decerr;
  wire         dma_r_last;
  wire         dma_aw_valid;
  wire         dma_aw_ready;
  wire         dma_aw_channel;
  wire [ 31:0] dma_aw_addr;
  wire [  7:0] dma_aw_len;
  wire         dma_w_valid;
  wire         dma_w_ready;
  wire [127:0] dma_w_data;
  wire [ 15:0] dma_w_strb;
  wire         dma_w_last;
  wire [  1:0] dma_b_valid;
  wire         dma_b_err;
  wire         dma_b_decerr;

  // DEBUG MODULE TO AXI MASTER
  wire         sba_ar_valid;
  wire         sba_ar_ready;
  wire [ 31:0] sba_ar_addr;
  wire [  2:0] sba_ar_size;
  wire         sba_r_valid;
  wire [127:0] sba_r_data;
  wire [  1:0] sba_r_resp;
  wire         sba_aw_valid;
  wire         sba_aw_ready;
  wire [ 31:0] sba_aw_addr;
  wire [  2:0] sba_aw_size;
  wire [127:0] sba_w_data;
  wire [ 15:0] sba_w_strb;
  wire         sba_b_valid;
  wire [  1:0] sba_b_resp;

  // DMA TO QUAD LANES
  wire                                      dma_quad_valid;
  wire                                      dma_quad_ready;
  wire [                   `TRI_TILE_W-1:0] dma_quad_tile;
  wire [               `TRI_LINK_LANES-1:0] dma_quad_lane_valid;
  wire [  `TRI_LINK_LANES*`TRI_REQ_W-1:0] dma_quad_req;

  // HOST WORD STREAM
  wire                         host_req_valid;
  wire                         host_req_ready;
  wire [`TRI_WINDOW_OFS_W-1:0] host_req_addr;
  wire                         host_req_write;
  wire [                  3:0] host_req_be;
  wire [                 31:0] host_req_wdata;
  wire [       `TRI_TAG_W-1:0] host_req_tag;
  wire                         host_rsp_valid;
  wire [       `TRI_TAG_W-1:0] host_rsp_tag;
  wire [                 31:0] host_rsp_data;
  wire                         host_rsp_err;

  tri_axi #(
      .S_AXI_ID_W(S_AXI_ID_W)
  ) u_axi (
      .clk               (clk),
      .rst_n             (rst_n),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .s_axi_awid        (s_axi_awid),
      .s_axi_awaddr      (s_axi_awaddr),
      .s_axi_awlen       (s_axi_awlen),
      .s_axi_awsize      (s_axi_awsize),
      .s_axi_awburst     (s_axi_awburst),
      .s_axi_awlock      (s_axi_awlock),
      .s_axi_awcache     (s_axi_awcache),
      .s_axi_awprot      (s_axi_awprot),
      .s_axi_awvalid     (s_axi_awvalid),
      .s_axi_awready     (s_axi_awready),
      .s_axi_wdata       (s_axi_wdata),
      .s_axi_wstrb       (s_axi_wstrb),
      .s_axi_wlast       (s_axi_wlast),
      .s_axi_wvalid      (s_axi_wvalid),
      .s_axi_wready      (s_axi_wready),
      .s_axi_bid         (s_axi_bid),
      .s_axi_bresp       (s_axi_bresp),
      .s_axi_bvalid      (s_axi_bvalid),
      .s_axi_bready      (s_axi_bready),
      .s_axi_arid        (s_axi_arid),
      .s_axi_araddr      (s_axi_araddr),
      .s_axi_arlen       (s_axi_arlen),
      .s_axi_arsize      (s_axi_arsize),
      .s_axi_arburst     (s_axi_arburst),
      .s_axi_arlock      (s_axi_arlock),
      .s_axi_arcache     (s_axi_arcache),
      .s_axi_arprot      (s_axi_arprot),
      .s_axi_arvalid     (s_axi_arvalid),
      .s_axi_arready     (s_axi_arready),
      .s_axi_rid         (s_axi_rid),
      .s_axi_rdata       (s_axi_rdata),
      .s_axi_rresp       (s_axi_rresp),
      .s_axi_rlast       (s_axi_rlast),
      .s_axi_rvalid      (s_axi_rvalid),
      .s_axi_rready      (s_axi_rready),
      .s_refill_req_valid(s_refill_req_valid),
      .s_refill_req_ready(s_refill_req_ready),
      .s_refill_req_addr (s_refill_req_addr),
      .s_refill_rsp_valid(s_refill_rsp_valid),
      .s_refill_rsp_data (s_refill_rsp_data),
      .s_refill_rsp_last (s_refill_rsp_last),
      .s_refill_rsp_err  (s_refill_rsp_err),
      .s_dma_ar_valid    (dma_ar_valid),
      .s_dma_ar_ready    (dma_ar_ready),
      .s_dma_ar_addr     (dma_ar_addr),
      .s_dma_ar_len      (dma_ar_len),
      .s_dma_r_valid     (dma_r_valid),
      .s_dma_r_data      (dma_r_data),
      .s_dma_r_err       (dma_r_err),
      .s_dma_r_decerr    (dma_r_decerr),
      .s_dma_r_last      (dma_r_last),
      .s_dma_aw_valid    (dma_aw_valid),
      .s_dma_aw_ready    (dma_aw_ready),
      .s_dma_aw_channel  (dma_aw_channel),
      .s_dma_aw_addr     (dma_aw_addr),
      .s_dma_aw_len      (dma_aw_len),
      .s_dma_w_valid     (dma_w_valid),
      .s_dma_w_ready     (dma_w_ready),
      .s_dma_w_data      (dma_w_data),
      .s_dma_w_strb      (dma_w_strb),
      .s_dma_w_last      (dma_w_last),
      .s_dma_b_valid     (dma_b_valid),
      .s_dma_b_err       (dma_b_err),
      .s_dma_b_decerr    (dma_b_decerr),
      .s_sba_ar_valid    (sba_ar_valid),
      .s_sba_ar_ready    (sba_ar_ready),
      .s_sba_ar_addr     (sba_ar_addr),
      .s_sba_ar_size     (sba_ar_size),
      .s_sba_r_valid     (sba_r_valid),
      .s_sba_r_data      (sba_r_data),
      .s_sba_r_resp      (sba_r_resp),
      .s_sba_aw_valid    (sba_aw_valid),
      .s_sba_aw_ready    (sba_aw_ready),
      .s_sba_aw_addr     (sba_aw_addr),
      .s_sba_aw_size     (sba_aw_size),
      .s_sba_w_data      (sba_w_data),
      .s_sba_w_strb      (sba_w_strb),
      .s_sba_b_valid     (sba_b_valid),
      .s_sba_b_resp      (sba_b_resp),
      .m_host_req_valid  (host_req_valid),
      .m_host_req_ready  (host_req_ready),
      .m_host_req_addr   (host_req_addr),
      .m_host_req_write  (host_req_write),
      .m_host_req_be     (host_req_be),
      .m_host_req_wdata  (host_req_wdata),
      .m_host_req_tag    (host_req_tag),
      .m_host_rsp_valid  (host_rsp_valid),
      .m_host_rsp_tag    (host_rsp_tag),
      .m_host_rsp_data   (host_rsp_data),
      .m_host_rsp_err    (host_rsp_err)
  );

  // HOST REQUESTS
  // Two responses per bank keep a sequential host stream at full rate,
  // since consecutive words go to different banks.
  localparam HOST_RSP_DEPTH = 2;

  wire [`TRI_NUM_BANKS-1:0] host_rsp_drained;
  wire                      host_reg_req_valid;
  wire                      host_reg_req_ready;
  wire [    `TRI_REQ_W-1:0] host_reg_req;
  wire                      host_reg_rsp_valid;
  wire [    `TRI_RSP_W-1:0] host_reg_rsp;

  tri_sysnode_host #(
      .RSP_DEPTH(HOST_RSP_DEPTH)
  ) u_host (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_host_req_valid(host_req_valid),
      .s_host_req_ready(host_req_ready),
      .s_host_req_addr (host_req_addr),
      .s_host_req_write(host_req_write),
      .s_host_req_be   (host_req_be),
      .s_host_req_wdata(host_req_wdata),
      .s_host_req_tag  (host_req_tag),
      .region_cfg      (region_cfg),
      .m_sys_req_valid (m_sys_req_valid),
      .m_sys_req       (m_sys_req),
      .s_sys_credit    (s_sys_credit),
      .rsp_drained     (host_rsp_drained),
      .m_reg_req_valid (host_reg_req_valid),
      .m_reg_req_ready (host_reg_req_ready),
      .m_reg_req       (host_reg_req),
      .s_dma_quad_valid     (dma_quad_valid),
      .s_dma_quad_ready     (dma_quad_ready),
      .s_dma_quad_tile      (dma_quad_tile),
      .s_dma_quad_lane_valid(dma_quad_lane_valid),
      .s_dma_quad_req       (dma_quad_req)
  );

  tri_sysnode_hostrsp #(
      .DEPTH(HOST_RSP_DEPTH)
  ) u_hostrsp (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_sys_rsp_valid (s_sys_rsp_valid),
      .s_sys_rsp       (s_sys_rsp),
      .s_reg_rsp_valid (host_reg_rsp_valid),
      .s_reg_rsp       (host_reg_rsp),
      .bank_drained    (host_rsp_drained),
      .s_host_rsp_valid(host_rsp_valid),
      .s_host_rsp_tag  (host_rsp_tag),
      .s_host_rsp_data (host_rsp_data),
      .s_host_rsp_err  (host_rsp_err)
  );

  // REGISTER PORT
  wire                        reg_ctrl_valid;
  wire                        reg_sync_valid;
  wire                        reg_dma_valid;
  wire [                31:0] reg_dma_rdata;
  wire                        reg_dbg_valid;
  wire [                31:0] reg_dbg_rdata;
  wire                        reg_write;
  wire [                 3:0] reg_be;
  wire [                31:0] reg_wdata;
  wire [`TRI_BLOCK_OFS_W-3:0] reg_addr;
  wire [      `TRI_SRC_W-1:0] reg_src;
  wire [                31:0] reg_ctrl_rdata;
  wire [                31:0] reg_sync_rdata;

  tri_sysnode_regbus u_regbus (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_sysreg_req_valid(s_sysreg_req_valid),
      .s_sysreg_req_ready(s_sysreg_req_ready),
      .s_sysreg_req      (s_sysreg_req),
      .m_sysreg_rsp_valid(m_sysreg_rsp_valid),
      .m_sysreg_rsp      (m_sysreg_rsp),
      .s_host_req_valid  (host_reg_req_valid),
      .s_host_req_ready  (host_reg_req_ready),
      .s_host_req        (host_reg_req),
      .m_host_rsp_valid  (host_reg_rsp_valid),
      .m_host_rsp        (host_reg_rsp),
      .m_reg_ctrl_valid  (reg_ctrl_valid),
      .m_reg_sync_valid  (reg_sync_valid),
      .m_reg_dma_valid   (reg_dma_valid),
      .m_reg_dbg_valid   (reg_dbg_valid),
      .m_reg_write       (reg_write),
      .m_reg_be          (reg_be),
      .m_reg_wdata       (reg_wdata),
      .m_reg_addr        (reg_addr),
      .m_reg_src         (reg_src),
      .m_reg_ctrl_rdata  (reg_ctrl_rdata),
      .m_reg_sync_rdata  (reg_sync_rdata),
      .m_reg_dma_rdata   (reg_dma_rdata),
      .m_reg_dbg_rdata   (reg_dbg_rdata)
  );

  tri_ctrl #(
      .ENABLE_VECTOR(ENABLE_VECTOR),
      .ENABLE_SECDED(ENABLE_SECDED),
      .ENABLE_PMP   (ENABLE_PMP)
  ) u_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_reg_valid      (reg_ctrl_valid),
      .s_reg_write      (reg_write),
      .s_reg_be         (reg_be),
      .s_reg_wdata      (reg_wdata),
      .s_reg_addr       (reg_addr),
      .s_reg_rdata      (reg_ctrl_rdata),
      .boot_addr        (boot_addr),
      .fetch_enable     (fetch_enable),
      .region_cfg       (region_cfg),
      .ecc_inject_arm   (ecc_inject_arm),
      .ecc_inject_mask  (ecc_inject_mask),
      .ecc_inject_done  (ecc_inject_done),
      .ecc_corrected    (ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .ecc_row          (ecc_row),
      .perf_event       (perf_event),
      .buserr_valid     (buserr_valid),
      .buserr_addr      (buserr_addr),
      .irq_host_err     (irq_host_err)
  );

  tri_sync u_sync (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_reg_valid (reg_sync_valid),
      .s_reg_write (reg_write),
      .s_reg_be    (reg_be),
      .s_reg_wdata (reg_wdata),
      .s_reg_addr  (reg_addr),
      .s_reg_src   (reg_src),
      .s_reg_rdata (reg_sync_rdata),
      .mtime       (mtime),
      .irq_software(irq_software),
      .irq_timer   (irq_timer),
      .event_pulse (event_pulse)
  );

  // DMA
  wire dma_irq;

  tri_dma #(
      .WINDOW_BASE(WINDOW_BASE)
  ) u_dma (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_reg_valid      (reg_dma_valid),
      .s_reg_write      (reg_write),
      .s_reg_be         (reg_be),
      .s_reg_wdata      (reg_wdata),
      .s_reg_addr       (reg_addr),
      .s_reg_rdata      (reg_dma_rdata),
      .region_cfg       (region_cfg),
      .m_ar_valid       (dma_ar_valid),
      .m_ar_ready       (dma_ar_ready),
      .m_ar_addr        (dma_ar_addr),
      .m_ar_len         (dma_ar_len),
      .s_r_valid        (dma_r_valid),
      .s_r_data         (dma_r_data),
      .s_r_err          (dma_r_err),
      .s_r_decerr       (dma_r_decerr),
      .s_r_last         (dma_r_last),
      .m_aw_valid       (dma_aw_valid),
      .m_aw_ready       (dma_aw_ready),
      .m_aw_channel     (dma_aw_channel),
      .m_aw_addr        (dma_aw_addr),
      .m_aw_len         (dma_aw_len),
      .m_w_valid        (dma_w_valid),
      .m_w_ready        (dma_w_ready),
      .m_w_data         (dma_w_data),
      .m_w_strb         (dma_w_strb),
      .m_w_last         (dma_w_last),
      .s_b_valid        (dma_b_valid),
      .s_b_err          (dma_b_err),
      .s_b_decerr       (dma_b_decerr),
      .m_quad_valid     (dma_quad_valid),
      .m_quad_ready     (dma_quad_ready),
      .m_quad_tile      (dma_quad_tile),
      .m_quad_lane_valid(dma_quad_lane_valid),
      .m_quad_req       (dma_quad_req),
      .s_sys_rsp_valid  (s_sys_rsp_valid),
      .s_sys_rsp        (s_sys_rsp),
      .irq_host_dma     (irq_host_dma),
      .irq_dma          (dma_irq)
  );

  assign irq_dma = {`TRI_NUM_HARTS{dma_irq}};

  // DEBUG MODULE
  tri_dbg #(
      .WINDOW_BASE(WINDOW_BASE)
  ) u_dbg (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_reg_valid         (reg_dbg_valid),
      .s_reg_write         (reg_write),
      .s_reg_be            (reg_be),
      .s_reg_wdata         (reg_wdata),
      .s_reg_addr          (reg_addr),
      .s_reg_rdata         (reg_dbg_rdata),
      .m_dbg_halt_req      (m_dbg_halt_req),
      .m_dbg_resume_req    (m_dbg_resume_req),
      .m_dbg_reset_halt    (m_dbg_reset_halt),
      .m_dbg_stop          (m_dbg_stop),
      .m_dbg_hart_reset    (m_dbg_hart_reset),
      .m_dbg_cache_inval   (m_dbg_cache_inval),
      .m_dbg_cmd_start     (m_dbg_cmd_start),
      .m_dbg_cmd_abort     (m_dbg_cmd_abort),
      .m_dbg_cmd_core      (m_dbg_cmd_core),
      .m_dbg_cmd_data0     (m_dbg_cmd_data0),
      .m_dbg_cmd_data1     (m_dbg_cmd_data1),
      .m_dbg_fetch_valid   (m_dbg_fetch_valid),
      .m_dbg_fetch_core    (m_dbg_fetch_core),
      .m_dbg_fetch_err     (m_dbg_fetch_err),
      .m_dbg_fetch_data    (m_dbg_fetch_data),
      .s_dbg_halted        (s_dbg_halted),
      .s_dbg_running       (s_dbg_running),
      .s_dbg_stopped       (s_dbg_stopped),
      .s_dbg_resume_ack    (s_dbg_resume_ack),
      .s_dbg_fetch_valid   (s_dbg_fetch_valid),
      .s_dbg_fetch_core    (s_dbg_fetch_core),
      .s_dbg_fetch_addr    (s_dbg_fetch_addr),
      .s_dbg_done_valid    (s_dbg_done_valid),
      .s_dbg_done_core     (s_dbg_done_core),
      .s_dbg_done_exception(s_dbg_done_exception),
      .s_dbg_done_data0    (s_dbg_done_data0),
      .s_dbg_done_data1    (s_dbg_done_data1),
      .m_sba_ar_valid      (sba_ar_valid),
      .m_sba_ar_ready      (sba_ar_ready),
      .m_sba_ar_addr       (sba_ar_addr),
      .m_sba_ar_size       (sba_ar_size),
      .s_sba_r_valid       (sba_r_valid),
      .s_sba_r_data        (sba_r_data),
      .s_sba_r_resp        (sba_r_resp),
      .m_sba_aw_valid      (sba_aw_valid),
      .m_sba_aw_ready      (sba_aw_ready),
      .m_sba_aw_addr       (sba_aw_addr),
      .m_sba_aw_size       (sba_aw_size),
      .m_sba_w_data        (sba_w_data),
      .m_sba_w_strb        (sba_w_strb),
      .s_sba_b_valid       (sba_b_valid),
      .s_sba_b_resp        (sba_b_resp)
  );

endmodule
