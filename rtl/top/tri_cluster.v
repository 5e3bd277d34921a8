// Triangulum-VPC cluster: four tiles, the network and the system node.
`include "tri_defs.vh"

module tri_cluster #(
    parameter [31:0] WINDOW_BASE   = `TRI_WINDOW_BASE_DEFAULT,
    parameter        ENABLE_VECTOR = 1,
    parameter        ENABLE_SECDED = 1,
    parameter        ENABLE_PMP    = 1,
    parameter        S_AXI_ID_W    = 4,
    parameter        AGE_LIMIT     = `TRI_AGE_LIMIT_DEFAULT
) (
    input wire clk,
    input wire rst_n,
    input wire [`TRI_NUM_HARTS-1:0] irq_external,
    output wire [1:0] irq_host_dma,
    output wire irq_host_err,

    // AXI MASTER
    output wire [`TRI_AXI_M_ID_W-1:0] m_axi_awid,
    output wire [`TRI_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [7:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire m_axi_awlock,
    output wire [3:0] m_axi_awcache,
    output wire [2:0] m_axi_awprot,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [`TRI_AXI_M_DATA_W-1:0] m_axi_wdata,
    output wire [`TRI_AXI_M_DATA_W/8-1:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire [`TRI_AXI_M_ID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    output wire [`TRI_AXI_M_ID_W-1:0] m_axi_arid,
    output wire [`TRI_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire m_axi_arlock,
    output wire [3:0] m_axi_arcache,
    output wire [2:0] m_axi_arprot,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [`TRI_AXI_M_ID_W-1:0] m_axi_rid,
    input wire [`TRI_AXI_M_DATA_W-1:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready,

    // AXI SLAVE
    input wire [S_AXI_ID_W-1:0] s_axi_awid,
    input wire [`TRI_AXI_ADDR_W-1:0] s_axi_awaddr,
    input wire [7:0] s_axi_awlen,
    input wire [2:0] s_axi_awsize,
    input wire [1:0] s_axi_awburst,
    input wire s_axi_awlock,
    input wire [3:0] s_axi_awcache,
    input wire [2:0] s_axi_awprot,
    input wire s_axi_awvalid,
    output wire s_axi_awready,
    input wire [`TRI_AXI_S_DATA_W-1:0] s_axi_wdata,
    input wire [`TRI_AXI_S_DATA_W/8-1:0] s_axi_wstrb,
    input wire s_axi_wlast,
    input wire s_axi_wvalid,
    output wire s_axi_wready,
    output wire [S_AXI_ID_W-1:0] s_axi_bid,
    output wire [1:0] s_axi_bresp,
    output wire s_axi_bvalid,
    input wire s_axi_bready,
    input wire [S_AXI_ID_W-1:0] s_axi_arid,
    input wire [`TRI_AXI_ADDR_W-1:0] s_axi_araddr,
    input wire [7:0] s_axi_arlen,
    input wire [2:0] s_axi_arsize,
    input wire [1:0] s_axi_arburst,
    input wire s_axi_arlock,
    input wire [3:0] s_axi_arcache,
    input wire [2:0] s_axi_arprot,
    input wire s_axi_arvalid,
    output wire s_axi_arready,
    output wire [S_AXI_ID_W-1:0] s_axi_rid,
    output wire [`TRI_AXI_S_DATA_W-1:0] s_axi_rdata,
    output wire [1:0] s_axi_rresp,
    output wire s_axi_rlast,
    output wire s_axi_rvalid,
    input wire s_axi_rready
);

  localparam TILES = `TRI_NUM_TILES;
  localparam CORES = `TRI_CORES_PER_TILE;
  localparam BANKS = `TRI_BANKS_PER_TILE;
  localparam HARTS = `TRI_NUM_HARTS;
  localparam LANES = `TRI_LINK_LANES;
  localparam REQ_W = `TRI_REQ_W;
  localparam RSP_W = `TRI_RSP_W;
  localparam PERF_W = `TRI_PERF_W;
  localparam NET_PORTS = 2 * CORES;

  // RESET
  // Every block takes the internal reset, which changes only at clock edges.
  // The port reset closes the AXI handshakes and host interrupts as soon as
  // rst_n falls.
  wire rst_n_sync;
  wire port_rst_n;

  tri_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_n_sync),
      .port_rst_n(port_rst_n)
  );

  // PORT GATING
  wire       node_s_axi_awvalid;
  wire       node_s_axi_awready;
  wire       node_s_axi_wvalid;
  wire       node_s_axi_wready;
  wire       node_s_axi_bvalid;
  wire       node_s_axi_bready;
  wire       node_s_axi_arvalid;
  wire       node_s_axi_arready;
  wire       node_s_axi_rvalid;
  wire       node_s_axi_rready;
  wire       node_m_axi_awvalid;
  wire       node_m_axi_awready;
  wire       node_m_axi_wvalid;
  wire       node_m_axi_wready;
  wire       node_m_axi_bvalid;
  wire       node_m_axi_bready;
  wire       node_m_axi_arvalid;
  wire       node_m_axi_arready;
  wire       node_m_axi_rvalid;
  wire       node_m_axi_rready;
  wire [1:0] node_irq_host_dma;
  wire       node_irq_host_err;

  tri_port_gate u_port_gate (
      .port_rst_n        (port_rst_n),
      .s_axi_awvalid      (s_axi_awvalid),
      .node_s_axi_awvalid (node_s_axi_awvalid),
      .s_axi_awready      (s_axi_awready),
      .node_s_axi_awready (node_s_axi_awready),
      .s_axi_wvalid       (s_axi_wvalid),
      .node_s_axi_wvalid  (node_s_axi_wvalid),
      .s_axi_wready       (s_axi_wready),
      .node_s_axi_wready  (node_s_axi_wready),
      .s_axi_bvalid       (s_axi_bvalid),
      .node_s_axi_bvalid  (node_s_axi_bvalid),
      .s_axi_bready       (s_axi_bready),
      .node_s_axi_bready  (node_s_axi_bready),
      .s_axi_arvalid      (s_axi_arvalid),
      .node_s_axi_arvalid (node_s_axi_arvalid),
      .s_axi_arready      (s_axi_arready),
      .node_s_axi_arready (node_s_axi_arready),
      .s_axi_rvalid       (s_axi_rvalid),
      .node_s_axi_rvalid  (node_s_axi_rvalid),
      .s_axi_rready       (s_axi_rready),
      .node_s_axi_rready  (node_s_axi_rready),
      .m_axi_awvalid      (m_axi_awvalid),
      .node_m_axi_awvalid (node_m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .node_m_axi_awready (node_m_axi_awready),
      .m_axi_wvalid       (m_axi_wvalid),
      .node_m_axi_wvalid  (node_m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .node_m_axi_wready  (node_m_axi_wready),
      .m_axi_bvalid       (m_axi_bvalid),
      .node_m_axi_bvalid  (node_m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .node_m_axi_bready  (node_m_axi_bready),
      .m_axi_arvalid      (m_axi_arvalid),
      .node_m_axi_arvalid (node_m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .node_m_axi_arready (node_m_axi_arready),
      .m_axi_rvalid       (m_axi_rvalid),
      .node_m_axi_rvalid  (node_m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .node_m_axi_rready  (node_m_axi_rready),
      .node_irq_host_dma  (node_irq_host_dma),
      .node_irq_host_err  (node_irq_host_err),
      .irq_host_dma       (irq_host_dma),
      .irq_host_err       (irq_host_err)
  );

  // TILE TO NETWORK
  wire [               TILES*NET_PORTS-1:0] tile_net_req_valid;
  wire [               TILES*NET_PORTS-1:0] tile_net_req_ready;
  wire [             TILES*NET_PORTS*2-1:0] tile_net_req_dst;
  wire [         TILES*NET_PORTS*REQ_W-1:0] tile_net_req;
  wire [             TILES*TILES*LANES-1:0] tile_net_in_valid;
  wire [       TILES*TILES*LANES*REQ_W-1:0] tile_net_in;
  wire [                   TILES*TILES-1:0] tile_net_credit;
  wire [                   TILES*BANKS-1:0] tile_net_rsp_valid;
  wire [             TILES*BANKS*RSP_W-1:0] tile_net_rsp;
  wire [             TILES*TILES*LANES-1:0] tile_net_rsp_in_valid;
  wire [       TILES*TILES*LANES*RSP_W-1:0] tile_net_rsp_in;
  wire [                         TILES-1:0] tile_reg_req_valid;
  wire [                         TILES-1:0] tile_reg_req_ready;
  wire [                   TILES*REQ_W-1:0] tile_reg_req;
  wire [                         TILES-1:0] tile_reg_rsp_valid;
  wire [                   TILES*RSP_W-1:0] tile_reg_rsp;
  wire [                   TILES*LANES-1:0] tile_quad_req_valid;
  wire [             TILES*LANES*REQ_W-1:0] tile_quad_req;
  wire [                   TILES*BANKS-1:0] tile_quad_credit;

  // NETWORK TO SYSTEM NODE
  wire [                   TILES*LANES-1:0] sys_req_valid;
  wire [             TILES*LANES*REQ_W-1:0] sys_req;
  wire [                `TRI_NUM_BANKS-1:0] sys_credit;
  wire [                `TRI_NUM_BANKS-1:0] sys_rsp_valid;
  wire [          `TRI_NUM_BANKS*RSP_W-1:0] sys_rsp;
  wire [                         TILES-1:0] sysreg_req_valid;
  wire [                         TILES-1:0] sysreg_req_ready;
  wire [                   TILES*REQ_W-1:0] sysreg_req;
  wire [                         TILES-1:0] sysreg_rsp_valid;
  wire [                   TILES*RSP_W-1:0] sysreg_rsp;

  // SYSTEM NODE TO TILES
  wire [                      HARTS*32-1:0] boot_addr;
  wire [                         HARTS-1:0] fetch_enable;
  wire [                         HARTS-1:0] irq_software;
  wire [                         HARTS-1:0] irq_timer;
  wire [                         HARTS-1:0] irq_dma;
  wire [                         HARTS-1:0] event_pulse;
  wire [                  HARTS*PERF_W-1:0] perf_event;
  wire [                         HARTS-1:0] buserr_valid;
  wire [                      HARTS*32-1:0] buserr_addr;
  wire [                              63:0] mtime;
  wire [`TRI_NUM_REGIONS*`TRI_REGION_W-1:0] region_cfg;
  wire [                `TRI_NUM_BANKS-1:0] ecc_inject_arm;
  wire [                   `TRI_CODE_W-1:0] ecc_inject_mask;
  wire [                `TRI_NUM_BANKS-1:0] ecc_inject_done;
  wire [                `TRI_NUM_BANKS-1:0] ecc_corrected;
  wire [                `TRI_NUM_BANKS-1:0] ecc_uncorrectable;
  wire [     `TRI_NUM_BANKS*`TRI_ROW_W-1:0] ecc_row;
  wire [                         TILES-1:0] refill_req_valid;
  wire [                         TILES-1:0] refill_req_ready;
  wire [         TILES*`TRI_AXI_ADDR_W-1:0] refill_req_addr;
  wire [                         TILES-1:0] refill_rsp_valid;
  wire [       TILES*`TRI_AXI_M_DATA_W-1:0] refill_rsp_data;
  wire [                         TILES-1:0] refill_rsp_last;
  wire [                         TILES-1:0] refill_rsp_err;

  // DEBUG LINK
  wire [                         HARTS-1:0] dbg_halt_req;
  wire [                         HARTS-1:0] dbg_resume_req;
  wire [                         HARTS-1:0] dbg_reset_halt;
  wire                                      dbg_stop;
  wire                                      dbg_hart_reset;
  wire                                      dbg_cache_inval;
  wire [                         TILES-1:0] dbg_cmd_start;
  wire [                         TILES-1:0] dbg_cmd_abort;
  wire [                               1:0] dbg_cmd_core;
  wire [                              31:0] dbg_cmd_data0;
  wire [                              31:0] dbg_cmd_data1;
  wire [                         TILES-1:0] dbg_fetch_rsp_valid;
  wire [                               1:0] dbg_fetch_rsp_core;
  wire                                      dbg_fetch_rsp_err;
  wire [                   `TRI_LINE_W-1:0] dbg_fetch_rsp_data;
  wire [                         HARTS-1:0] dbg_halted;
  wire [                         HARTS-1:0] dbg_running;
  wire [                         HARTS-1:0] dbg_stopped;
  wire [                         HARTS-1:0] dbg_resume_ack;
  wire [                         TILES-1:0] dbg_fetch_valid;
  wire [                       TILES*2-1:0] dbg_fetch_core;
  wire [                      TILES*27-1:0] dbg_fetch_addr;
  wire [                         TILES-1:0] dbg_done_valid;
  wire [                       TILES*2-1:0] dbg_done_core;
  wire [                         TILES-1:0] dbg_done_exception;
  wire [                      TILES*32-1:0] dbg_done_data0;
  wire [                      TILES*32-1:0] dbg_done_data1;

  // TILES
  genvar t;
  generate
    for (t = 0; t < TILES; t = t + 1) begin : gen_tile
      tri_tile #(
          .TILE_ID      (t),
          .WINDOW_BASE  (WINDOW_BASE),
          .ENABLE_VECTOR(ENABLE_VECTOR),
          .ENABLE_SECDED(ENABLE_SECDED),
          .ENABLE_PMP   (ENABLE_PMP),
          .AGE_LIMIT    (AGE_LIMIT)
      ) u_tile (
          .clk               (clk),
          .rst_n             (rst_n_sync),
          .m_net_req_valid   (tile_net_req_valid[t*NET_PORTS+:NET_PORTS]),
          .m_net_req_ready   (tile_net_req_ready[t*NET_PORTS+:NET_PORTS]),
          .m_net_req_dst     (tile_net_req_dst[t*NET_PORTS*2+:NET_PORTS*2]),
          .m_net_req         (tile_net_req[t*NET_PORTS*REQ_W+:NET_PORTS*REQ_W]),
          .s_net_req_valid   (tile_net_in_valid[t*TILES*LANES+:TILES*LANES]),
          .s_net_req         (tile_net_in[t*TILES*LANES*REQ_W+:TILES*LANES*REQ_W]),
          .m_net_credit      (tile_net_credit[t*TILES+:TILES]),
          .m_net_rsp_valid   (tile_net_rsp_valid[t*BANKS+:BANKS]),
          .m_net_rsp         (tile_net_rsp[t*BANKS*RSP_W+:BANKS*RSP_W]),
          .s_net_rsp_valid   (tile_net_rsp_in_valid[t*TILES*LANES+:TILES*LANES]),
          .s_net_rsp         (tile_net_rsp_in[t*TILES*LANES*RSP_W+:TILES*LANES*RSP_W]),
          .m_reg_req_valid   (tile_reg_req_valid[t]),
          .m_reg_req_ready   (tile_reg_req_ready[t]),
          .m_reg_req         (tile_reg_req[t*REQ_W+:REQ_W]),
          .s_reg_rsp_valid   (tile_reg_rsp_valid[t]),
          .s_reg_rsp         (tile_reg_rsp[t*RSP_W+:RSP_W]),
          .s_quad_req_valid  (tile_quad_req_valid[t*LANES+:LANES]),
          .s_quad_req        (tile_quad_req[t*LANES*REQ_W+:LANES*REQ_W]),
          .m_quad_credit     (tile_quad_credit[t*BANKS+:BANKS]),
          .boot_addr         (boot_addr[t*CORES*32+:CORES*32]),
          .fetch_enable      (fetch_enable[t*CORES+:CORES]),
          .irq_software      (irq_software[t*CORES+:CORES]),
          .irq_timer         (irq_timer[t*CORES+:CORES]),
          .irq_external      (irq_external[t*CORES+:CORES]),
          .irq_dma           (irq_dma[t*CORES+:CORES]),
          .event_pulse       (event_pulse[t*CORES+:CORES]),
          .mtime             (mtime),
          .region_cfg        (region_cfg),
          .perf_event        (perf_event[t*CORES*PERF_W+:CORES*PERF_W]),
          .buserr_valid      (buserr_valid[t*CORES+:CORES]),
          .buserr_addr       (buserr_addr[t*CORES*32+:CORES*32]),
          .ecc_inject_arm    (ecc_inject_arm[t*BANKS+:BANKS]),
          .ecc_inject_mask   (ecc_inject_mask),
          .ecc_inject_done   (ecc_inject_done[t*BANKS+:BANKS]),
          .ecc_corrected     (ecc_corrected[t*BANKS+:BANKS]),
          .ecc_uncorrectable (ecc_uncorrectable[t*BANKS+:BANKS]),
          .ecc_row           (ecc_row[t*BANKS*`TRI_ROW_W+:BANKS*`TRI_ROW_W]),
          .m_refill_req_valid(refill_req_valid[t]),
          .m_refill_req_ready(refill_req_ready[t]),
          .m_refill_req_addr (refill_req_addr[t*`TRI_AXI_ADDR_W+:`TRI_AXI_ADDR_W]),
          .m_refill_rsp_valid(refill_rsp_valid[t]),
          .m_refill_rsp_data (refill_rsp_data[t*`TRI_AXI_M_DATA_W+:`TRI_AXI_M_DATA_W]),
          .m_refill_rsp_last (refill_rsp_last[t]),
          .m_refill_rsp_err  (refill_rsp_err[t]),
          .s_dbg_halt_req    (dbg_halt_req[t*CORES+:CORES]),
          .s_dbg_resume_req  (dbg_resume_req[t*CORES+:CORES]),
          .s_dbg_reset_halt  (dbg_reset_halt[t*CORES+:CORES]),
          .s_dbg_stop        (dbg_stop),
          .s_dbg_hart_reset  (dbg_hart_reset),
          .s_dbg_cache_inval (dbg_cache_inval),
          .s_dbg_cmd_start   (dbg_cmd_start[t]),
          .s_dbg_cmd_abort   (dbg_cmd_abort[t]),
          .s_dbg_cmd_core    (dbg_cmd_core),
          .s_dbg_cmd_data0   (dbg_cmd_data0),
          .s_dbg_cmd_data1   (dbg_cmd_data1),
          .s_dbg_fetch_valid (dbg_fetch_rsp_valid[t]),
          .s_dbg_fetch_core  (dbg_fetch_rsp_core),
          .s_dbg_fetch_err   (dbg_fetch_rsp_err),
          .s_dbg_fetch_data  (dbg_fetch_rsp_data),
          .m_dbg_halted      (dbg_halted[t*CORES+:CORES]),
          .m_dbg_running     (dbg_running[t*CORES+:CORES]),
          .m_dbg_stopped     (dbg_stopped[t*CORES+:CORES]),
          .m_dbg_resume_ack  (dbg_resume_ack[t*CORES+:CORES]),
          .m_dbg_fetch_valid (dbg_fetch_valid[t]),
          .m_dbg_fetch_core  (dbg_fetch_core[t*2+:2]),
          .m_dbg_fetch_addr  (dbg_fetch_addr[t*27+:27]),
          .m_dbg_done_valid  (dbg_done_valid[t]),
          .m_dbg_done_core   (dbg_done_core[t*2+:2]),
          .m_dbg_done_exception(dbg_done_exception[t]),
          .m_dbg_done_data0  (dbg_done_data0[t*32+:32]),
          .m_dbg_done_data1  (dbg_done_data1[t*32+:32])
      );
    end
  endgenerate

  // NETWORK
  tri_net #(
      .AGE_LIMIT(AGE_LIMIT)
  ) u_net (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .s_net_req_valid   (tile_net_req_valid),
      .s_net_req_ready   (tile_net_req_ready),
      .s_net_req_dst     (tile_net_req_dst),
      .s_net_req         (tile_net_req),
      .m_net_req_valid   (tile_net_in_valid),
      .m_net_req         (tile_net_in),
      .s_net_credit      (tile_net_credit),
      .s_net_rsp_valid   (tile_net_rsp_valid),
      .s_net_rsp         (tile_net_rsp),
      .m_net_rsp_valid   (tile_net_rsp_in_valid),
      .m_net_rsp         (tile_net_rsp_in),
      .s_reg_req_valid   (tile_reg_req_valid),
      .s_reg_req_ready   (tile_reg_req_ready),
      .s_reg_req         (tile_reg_req),
      .m_reg_rsp_valid   (tile_reg_rsp_valid),
      .m_reg_rsp         (tile_reg_rsp),
      .m_quad_req_valid  (tile_quad_req_valid),
      .m_quad_req        (tile_quad_req),
      .s_quad_credit     (tile_quad_credit),
      .s_sys_req_valid   (sys_req_valid),
      .s_sys_req         (sys_req),
      .m_sys_credit      (sys_credit),
      .m_sys_rsp_valid   (sys_rsp_valid),
      .m_sys_rsp         (sys_rsp),
      .m_sysreg_req_valid(sysreg_req_valid),
      .m_sysreg_req_ready(sysreg_req_ready),
      .m_sysreg_req      (sysreg_req),
      .s_sysreg_rsp_valid(sysreg_rsp_valid),
      .s_sysreg_rsp      (sysreg_rsp)
  );

  // SYSTEM NODE
  tri_sysnode #(
      .WINDOW_BASE  (WINDOW_BASE),
      .ENABLE_VECTOR(ENABLE_VECTOR),
      .ENABLE_SECDED(ENABLE_SECDED),
      .ENABLE_PMP   (ENABLE_PMP),
      .S_AXI_ID_W   (S_AXI_ID_W)
  ) u_sysnode (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .irq_host_dma      (node_irq_host_dma),
      .irq_host_err      (node_irq_host_err),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awvalid     (node_m_axi_awvalid),
      .m_axi_awready     (node_m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (node_m_axi_wvalid),
      .m_axi_wready      (node_m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (node_m_axi_bvalid),
      .m_axi_bready      (node_m_axi_bready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arvalid     (node_m_axi_arvalid),
      .m_axi_arready     (node_m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (node_m_axi_rvalid),
      .m_axi_rready      (node_m_axi_rready),
      .s_axi_awid        (s_axi_awid),
      .s_axi_awaddr      (s_axi_awaddr),
      .s_axi_awlen       (s_axi_awlen),
      .s_axi_awsize      (s_axi_awsize),
      .s_axi_awburst     (s_axi_awburst),
      .s_axi_awlock      (s_axi_awlock),
      .s_axi_awcache     (s_axi_awcache),
      .s_axi_awprot      (s_axi_awprot),
      .s_axi_awvalid     (node_s_axi_awvalid),
      .s_axi_awready     (node_s_axi_awready),
      .s_axi_wdata       (s_axi_wdata),
      .s_axi_wstrb       (s_axi_wstrb),
      .s_axi_wlast       (s_axi_wlast),
      .s_axi_wvalid      (node_s_axi_wvalid),
      .s_axi_wready      (node_s_axi_wready),
      .s_axi_bid         (s_axi_bid),
      .s_axi_bresp       (s_axi_bresp),
      .s_axi_bvalid      (node_s_axi_bvalid),
      .s_axi_bready      (node_s_axi_bready),
      .s_axi_arid        (s_axi_arid),
      .s_axi_araddr      (s_axi_araddr),
      .s_axi_arlen       (s_axi_arlen),
      .s_axi_arsize      (s_axi_arsize),
      .s_axi_arburst     (s_axi_arburst),
      .s_axi_arlock      (s_axi_arlock),
      .s_axi_arcache     (s_axi_arcache),
      .s_axi_arprot      (s_axi_arprot),
      .s_axi_arvalid     (node_s_axi_arvalid),
      .s_axi_arready     (node_s_axi_arready),
      .s_axi_rid         (s_axi_rid),
      .s_axi_rdata       (s_axi_rdata),
      .s_axi_rresp       (s_axi_rresp),
      .s_axi_rlast       (s_axi_rlast),
      .s_axi_rvalid      (node_s_axi_rvalid),
      .s_axi_rready      (node_s_axi_rready),
      .m_sys_req_valid   (sys_req_valid),
      .m_sys_req         (sys_req),
      .s_sys_credit      (sys_credit),
      .s_sys_rsp_valid   (sys_rsp_valid),
      .s_sys_rsp         (sys_rsp),
      .s_sysreg_req_valid(sysreg_req_valid),
      .s_sysreg_req_ready(sysreg_req_ready),
      .s_sysreg_req      (sysreg_req),
      .m_sysreg_rsp_valid(sysreg_rsp_valid),
      .m_sysreg_rsp      (sysreg_rsp),
      .s_refill_req_valid(refill_req_valid),
      .s_refill_req_ready(refill_req_ready),
      .s_refill_req_addr (refill_req_addr),
      .s_refill_rsp_valid(refill_rsp_valid),
      .s_refill_rsp_data (refill_rsp_data),
      .s_refill_rsp_last (refill_rsp_last),
      .s_refill_rsp_err  (refill_rsp_err),
      .boot_addr         (boot_addr),
      .fetch_enable      (fetch_enable),
      .irq_software      (irq_software),
      .irq_timer         (irq_timer),
      .irq_dma           (irq_dma),
      .event_pulse       (event_pulse),
      .perf_event        (perf_event),
      .buserr_valid      (buserr_valid),
      .buserr_addr       (buserr_addr),
      .mtime             (mtime),
      .region_cfg        (region_cfg),
      .ecc_inject_arm    (ecc_inject_arm),
      .ecc_inject_mask   (ecc_inject_mask),
      .ecc_inject_done   (ecc_inject_done),
      .ecc_corrected     (ecc_corrected),
      .ecc_uncorrectable (ecc_uncorrectable),
      .ecc_row           (ecc_row),
      .m_dbg_halt_req    (dbg_halt_req),
      .m_dbg_resume_req  (dbg_resume_req),
      .m_dbg_reset_halt  (dbg_reset_halt),
      .m_dbg_stop        (dbg_stop),
      .m_dbg_hart_reset  (dbg_hart_reset),
      .m_dbg_cache_inval (dbg_cache_inval),
      .m_dbg_cmd_start   (dbg_cmd_start),
      .m_dbg_cmd_abort   (dbg_cmd_abort),
      .m_dbg_cmd_core    (dbg_cmd_core),
      .m_dbg_cmd_data0   (dbg_cmd_data0),
      .m_dbg_cmd_data1   (dbg_cmd_data1),
      .m_dbg_fetch_valid (dbg_fetch_rsp_valid),
      .m_dbg_fetch_core  (dbg_fetch_rsp_core),
      .m_dbg_fetch_err   (dbg_fetch_rsp_err),
      .m_dbg_fetch_data  (dbg_fetch_rsp_data),
      .s_dbg_halted      (dbg_halted),
      .s_dbg_running     (dbg_running),
      .s_dbg_stopped     (dbg_stopped),
      .s_dbg_resume_ack  (dbg_resume_ack),
      .s_dbg_fetch_valid (dbg_fetch_valid),
      .s_dbg_fetch_core  (dbg_fetch_core),
      .s_dbg_fetch_addr  (dbg_fetch_addr),
      .s_dbg_done_valid  (dbg_done_valid),
      .s_dbg_done_core   (dbg_done_core),
      .s_dbg_done_exception(dbg_done_exception),
      .s_dbg_done_data0  (dbg_done_data0),
      .s_dbg_done_data1  (dbg_done_data1)
  );

endmodule
