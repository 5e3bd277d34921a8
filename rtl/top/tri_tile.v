// One tile: four cores and vector units, the tile cache and crossbar, eight banks, the debug link.
`include "tri_defs.vh"

module tri_tile #(
    parameter integer        TILE_ID       = 0,
    parameter         [31:0] WINDOW_BASE   = `TRI_WINDOW_BASE_DEFAULT,
    parameter                ENABLE_VECTOR = 1,
    parameter                ENABLE_SECDED = 1,
    parameter                ENABLE_PMP    = 1,
    parameter integer        AGE_LIMIT     = `TRI_AGE_LIMIT_DEFAULT
) (
    input wire clk,
    input wire rst_n,

    // NETWORK
    output wire [                    2*`TRI_CORES_PER_TILE-1:0] m_net_req_valid,
    input  wire [                    2*`TRI_CORES_PER_TILE-1:0] m_net_req_ready,
    output wire [                    4*`TRI_CORES_PER_TILE-1:0] m_net_req_dst,
    output wire [         2*`TRI_CORES_PER_TILE*`TRI_REQ_W-1:0] m_net_req,
    input  wire [           `TRI_NUM_TILES*`TRI_LINK_LANES-1:0] s_net_req_valid,
    input  wire [`TRI_NUM_TILES*`TRI_LINK_LANES*`TRI_REQ_W-1:0] s_net_req,
    output wire [                           `TRI_NUM_TILES-1:0] m_net_credit,
    output wire [                      `TRI_BANKS_PER_TILE-1:0] m_net_rsp_valid,
    output wire [           `TRI_BANKS_PER_TILE*`TRI_RSP_W-1:0] m_net_rsp,
    input  wire [           `TRI_NUM_TILES*`TRI_LINK_LANES-1:0] s_net_rsp_valid,
    input  wire [`TRI_NUM_TILES*`TRI_LINK_LANES*`TRI_RSP_W-1:0] s_net_rsp,
    output wire                                                 m_reg_req_valid,
    input  wire                                                 m_reg_req_ready,
    output wire [                               `TRI_REQ_W-1:0] m_reg_req,
    input  wire                                                 s_reg_rsp_valid,
    input  wire [                               `TRI_RSP_W-1:0] s_reg_rsp,
    input  wire [                          `TRI_LINK_LANES-1:0] s_quad_req_valid,
    input  wire [               `TRI_LINK_LANES*`TRI_REQ_W-1:0] s_quad_req,
    output wire [                      `TRI_BANKS_PER_TILE-1:0] m_quad_credit,

    // HARTS
    input  wire [         `TRI_CORES_PER_TILE*32-1:0] boot_addr,
    input  wire [            `TRI_CORES_PER_TILE-1:0] fetch_enable,
    input  wire [            `TRI_CORES_PER_TILE-1:0] irq_software,
    input  wire [            `TRI_CORES_PER_TILE-1:0] irq_timer,
    input  wire [            `TRI_CORES_PER_TILE-1:0] irq_external,
    input  wire [            `TRI_CORES_PER_TILE-1:0] irq_dma,
    input  wire [            `TRI_CORES_PER_TILE-1:0] event_pulse,
    input  wire [                               63:0] mtime,
    input  wire [ `TRI_NUM_REGIONS*`TRI_REGION_W-1:0] region_cfg,
    output wire [`TRI_CORES_PER_TILE*`TRI_PERF_W-1:0] perf_event,
    output wire [            `TRI_CORES_PER_TILE-1:0] buserr_valid,
    output wire [         `TRI_CORES_PER_TILE*32-1:0] buserr_addr,

    // BANK ERRORS AND INJECTION
    input  wire [           `TRI_BANKS_PER_TILE-1:0] ecc_inject_arm,
    input  wire [                   `TRI_CODE_W-1:0] ecc_inject_mask,
    output wire [           `TRI_BANKS_PER_TILE-1:0] ecc_inject_done,
    output wire [           `TRI_BANKS_PER_TILE-1:0] ecc_corrected,
    output wire [           `TRI_BANKS_PER_TILE-1:0] ecc_uncorrectable,
    output wire [`TRI_BANKS_PER_TILE*`TRI_ROW_W-1:0] ecc_row,

    // INSTRUCTION REFILL
    output wire                         m_refill_req_valid,
    input  wire                         m_refill_req_ready,
    output wire [  `TRI_AXI_ADDR_W-1:0] m_refill_req_addr,
    input  wire                         m_refill_rsp_valid,
    input  wire [`TRI_AXI_M_DATA_W-1:0] m_refill_rsp_data,
    input  wire                         m_refill_rsp_last,
    input  wire                         m_refill_rsp_err,

    // DEBUG LINK FROM THE SYSTEM NODE
    input wire [`TRI_CORES_PER_TILE-1:0] s_dbg_halt_req,
    input wire [`TRI_CORES_PER_TILE-1:0] s_dbg_resume_req,
    input wire [`TRI_CORES_PER_TILE-1:0] s_dbg_reset_halt,
    input wire                           s_dbg_stop,
    input wire                           s_dbg_hart_reset,
    input wire                           s_dbg_cache_inval,
    input wire                           s_dbg_cmd_start,
    input wire                           s_dbg_cmd_abort,
    input wire [                    1:0] s_dbg_cmd_core,
    input wire [                   31:0] s_dbg_cmd_data0,
    input wire [                   31:0] s_dbg_cmd_data1,
    input wire                           s_dbg_fetch_valid,
    input wire [                    1:0] s_dbg_fetch_core,
    input wire                           s_dbg_fetch_err,
    input wire [        `TRI_LINE_W-1:0] s_dbg_fetch_data,

    // DEBUG LINK TO THE SYSTEM NODE
    output wire [`TRI_CORES_PER_TILE-1:0] m_dbg_halted,
    output wire [`TRI_CORES_PER_TILE-1:0] m_dbg_running,
    output wire [`TRI_CORES_PER_TILE-1:0] m_dbg_stopped,
    output wire [`TRI_CORES_PER_TILE-1:0] m_dbg_resume_ack,
    output wire                           m_dbg_fetch_valid,
    output wire [                    1:0] m_dbg_fetch_core,
    output wire [                   26:0] m_dbg_fetch_addr,
    output wire                           m_dbg_done_valid,
    output wire [                    1:0] m_dbg_done_core,
    output wire                           m_dbg_done_exception,
    output wire [                   31:0] m_dbg_done_data0,
    output wire [                   31:0] m_dbg_done_data1
);

  localparam CORES = `TRI_CORES_PER_TILE;
  localparam BANKS = `TRI_BANKS_PER_TILE;
  localparam REQ_W = `TRI_REQ_W;
  localparam RSP_W = `TRI_RSP_W;
  localparam PERF_W = `TRI_PERF_W;
  localparam LINE_W = `TRI_LINE_W;
  localparam [`TRI_TILE_W-1:0] TileId = TILE_ID[`TRI_TILE_W-1:0];

  // EVENT PULSE STAGE
  // The pulses come from the system node across the die, so the tile
  // registers them once before they reach the cores.
  reg [CORES-1:0] event_pulse_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_pulse_reg <= {CORES{1'b0}};
    end else begin
      event_pulse_reg <= event_pulse;
    end
  end

  // DEBUG LINK
  wire                 core_rst_n;
  wire                 cache_inval;
  wire [    CORES-1:0] dbg_halt_req;
  wire [    CORES-1:0] dbg_resume_req;
  wire [    CORES-1:0] dbg_reset_halt;
  wire                 dbg_stop;
  wire [    CORES-1:0] dbg_cmd_start;
  wire [    CORES-1:0] dbg_cmd_abort;
  wire [         31:0] dbg_cmd_data0;
  wire [         31:0] dbg_cmd_data1;
  wire [    CORES-1:0] dbg_fetch_rsp_valid;
  wire                 dbg_fetch_rsp_err;
  wire [   LINE_W-1:0] dbg_fetch_rsp_data;
  wire [    CORES-1:0] dbg_halted;
  wire [    CORES-1:0] dbg_running;
  wire [    CORES-1:0] dbg_stopped;
  wire [    CORES-1:0] dbg_resume_ack;
  wire [    CORES-1:0] dbg_fetch_valid;
  wire [ CORES*27-1:0] dbg_fetch_addr;
  wire [    CORES-1:0] dbg_done_valid;
  wire [    CORES-1:0] dbg_done_exception;
  wire [ CORES*32-1:0] dbg_done_data0;
  wire [ CORES*32-1:0] dbg_done_data1;

  tri_tile_dbg u_dbg (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_dbg_halt_req      (s_dbg_halt_req),
      .s_dbg_resume_req    (s_dbg_resume_req),
      .s_dbg_reset_halt    (s_dbg_reset_halt),
      .s_dbg_stop          (s_dbg_stop),
      .s_dbg_hart_reset    (s_dbg_hart_reset),
      .s_dbg_cache_inval   (s_dbg_cache_inval),
      .s_dbg_cmd_start     (s_dbg_cmd_start),
      .s_dbg_cmd_abort     (s_dbg_cmd_abort),
      .s_dbg_cmd_core      (s_dbg_cmd_core),
      .s_dbg_cmd_data0     (s_dbg_cmd_data0),
      .s_dbg_cmd_data1     (s_dbg_cmd_data1),
      .s_dbg_fetch_valid   (s_dbg_fetch_valid),
      .s_dbg_fetch_core    (s_dbg_fetch_core),
      .s_dbg_fetch_err     (s_dbg_fetch_err),
      .s_dbg_fetch_data    (s_dbg_fetch_data),
      .m_dbg_halted        (m_dbg_halted),
      .m_dbg_running       (m_dbg_running),
      .m_dbg_stopped       (m_dbg_stopped),
      .m_dbg_resume_ack    (m_dbg_resume_ack),
      .m_dbg_fetch_valid   (m_dbg_fetch_valid),
      .m_dbg_fetch_core    (m_dbg_fetch_core),
      .m_dbg_fetch_addr    (m_dbg_fetch_addr),
      .m_dbg_done_valid    (m_dbg_done_valid),
      .m_dbg_done_core     (m_dbg_done_core),
      .m_dbg_done_exception(m_dbg_done_exception),
      .m_dbg_done_data0    (m_dbg_done_data0),
      .m_dbg_done_data1    (m_dbg_done_data1),
      .core_rst_n          (core_rst_n),
      .cache_inval         (cache_inval),
      .core_halt_req       (dbg_halt_req),
      .core_resume_req     (dbg_resume_req),
      .core_reset_halt     (dbg_reset_halt),
      .core_stop           (dbg_stop),
      .core_cmd_start      (dbg_cmd_start),
      .core_cmd_abort      (dbg_cmd_abort),
      .core_cmd_data0      (dbg_cmd_data0),
      .core_cmd_data1      (dbg_cmd_data1),
      .core_fetch_rsp_valid(dbg_fetch_rsp_valid),
      .core_fetch_rsp_err  (dbg_fetch_rsp_err),
      .core_fetch_rsp_data (dbg_fetch_rsp_data),
      .core_halted         (dbg_halted),
      .core_running        (dbg_running),
      .core_stopped        (dbg_stopped),
      .core_resume_ack     (dbg_resume_ack),
      .core_fetch_valid    (dbg_fetch_valid),
      .core_fetch_addr     (dbg_fetch_addr),
      .core_done_valid     (dbg_done_valid),
      .core_done_exception (dbg_done_exception),
      .core_done_data0     (dbg_done_data0),
      .core_done_data1     (dbg_done_data1)
  );

  // CORE TO CACHE AND CROSSBAR
  wire [          CORES-1:0] fetch_req_valid;
  wire [          CORES-1:0] fetch_req_ready;
  wire [       CORES*32-1:0] fetch_req_addr;
  wire [          CORES-1:0] fetch_rsp_valid;
  wire [   CORES*LINE_W-1:0] fetch_rsp_data;
  wire [          CORES-1:0] fetch_rsp_err;
  wire [          CORES-1:0] fence_i;
  wire [          CORES-1:0] cache_fence;
  wire [          CORES-1:0] fetch_miss;

  wire [          CORES-1:0] data_req_valid;
  wire [          CORES-1:0] data_req_ready;
  wire [       CORES*32-1:0] data_req_addr;
  wire [CORES*`TRI_OP_W-1:0] data_req_op;
  wire [        CORES*4-1:0] data_req_be;
  wire [       CORES*32-1:0] data_req_wdata;
  wire [          CORES-1:0] data_req_tag;
  wire [CORES*`TRI_DEST_W-1:0] data_req_dest;
  wire [CORES*`TRI_INDEX_W-1:0] data_req_index;
  wire [       CORES*32-1:0] map_addr;
  wire [CORES*`TRI_DEST_W-1:0] map_dest;
  wire [CORES*`TRI_INDEX_W-1:0] map_index;
  wire [        CORES*2-1:0] data_rsp_valid;
  wire [       CORES*64-1:0] data_rsp_data;
  wire [        CORES*2-1:0] data_rsp_err;

  wire [   CORES*PERF_W-1:0] core_perf_event;

  // VECTOR INTERFACE OF EACH CORE
  wire [          CORES-1:0] vec_req_valid;
  wire [       CORES*32-1:0] vec_req_instr;
  wire [       CORES*32-1:0] vec_req_rs1;
  wire [       CORES*32-1:0] vec_req_rs2;
  wire [       CORES*32-1:0] vec_req_vtype;
  wire [       CORES*32-1:0] vec_req_vl;
  wire [       CORES*32-1:0] vec_req_vstart;
  wire [        CORES*2-1:0] vec_req_vxrm;
  wire [          CORES-1:0] vec_req_checked;
  wire [          CORES-1:0] vec_credit;
  wire [          CORES-1:0] vec_rsp_valid;
  wire [       CORES*32-1:0] vec_rsp_data;
  wire [          CORES-1:0] vec_sat;
  wire [          CORES-1:0] vec_idle;

  // VECTOR LOAD-STORE REPORTS AND CROSSBAR PORTS OF EACH CORE
  wire [                CORES-1:0] vlsu_check_valid;
  wire [                CORES-1:0] vlsu_check_fault;
  wire [                CORES-1:0] vlsu_check_trim;
  wire [                CORES-1:0] vlsu_check_misaligned;
  wire [             CORES*32-1:0] vlsu_check_vstart;
  wire [             CORES*32-1:0] vlsu_check_tval;
  wire [                CORES-1:0] vlsu_done_valid;
  wire [                CORES-1:0] vlsu_range_valid;
  wire [                CORES-1:0] vlsu_range_store;
  wire [                CORES-1:0] vlsu_range_indexed;
  wire [             CORES*32-1:0] vlsu_range_first;
  wire [             CORES*32-1:0] vlsu_range_last;
  wire [                CORES-1:0] vlsu_probe_valid;
  wire [             CORES*30-1:0] vlsu_probe_word;
  wire [                CORES-1:0] vlsu_probe_store;
  wire [                CORES-1:0] vlsu_probe_done;
  wire [                CORES-1:0] vlsu_probe_hit;
  wire [                CORES-1:0] vlsu_buserr_valid;
  wire [             CORES*32-1:0] vlsu_buserr_addr;
  wire [             CORES*64-1:0] core_pmp_cfg;
  wire [            CORES*256-1:0] core_pmp_addr;
  wire [                CORES-1:0] core_pmp_machine;
  wire [                CORES-1:0] vlsu_req_valid;
  wire [                CORES-1:0] vlsu_req_ready;
  wire [    CORES*`TRI_DEST_W-1:0] vlsu_req_dest;
  wire [          CORES*REQ_W-1:0] vlsu_req;
  wire [CORES*`TRI_VLSU_RSP_LANES-1:0] vlsu_rsp_valid;
  wire [`TRI_VLSU_RSP_LANES*RSP_W-1:0] vlsu_rsp;

  // CORES
  genvar c;
  generate
    for (c = 0; c < CORES; c = c + 1) begin : gen_core
      localparam integer HartNum = TILE_ID * CORES + c;
      localparam [`TRI_HART_W-1:0] HartId = HartNum[`TRI_HART_W-1:0];

      tri_core #(
          .WINDOW_BASE  (WINDOW_BASE),
          .ENABLE_PMP   (ENABLE_PMP),
          .ENABLE_VECTOR(ENABLE_VECTOR),
          .ENABLE_VLSU  (ENABLE_VECTOR)
      ) u_core (
          .clk                (clk),
          .rst_n              (core_rst_n),
          .hart_id            (HartId),
          .boot_addr          (boot_addr[c*32+:32]),
          .fetch_enable       (fetch_enable[c]),
          .m_fetch_req_valid  (fetch_req_valid[c]),
          .m_fetch_req_ready  (fetch_req_ready[c]),
          .m_fetch_req_addr   (fetch_req_addr[c*32+:32]),
          .m_fetch_rsp_valid  (fetch_rsp_valid[c]),
          .m_fetch_rsp_data   (fetch_rsp_data[c*LINE_W+:LINE_W]),
          .m_fetch_rsp_err    (fetch_rsp_err[c]),
          .fence_i            (fence_i[c]),
          .m_data_req_valid   (data_req_valid[c]),
          .m_data_req_ready   (data_req_ready[c]),
          .m_data_req_addr    (data_req_addr[c*32+:32]),
          .m_data_req_op      (data_req_op[c*`TRI_OP_W+:`TRI_OP_W]),
          .m_data_req_be      (data_req_be[c*4+:4]),
          .m_data_req_wdata   (data_req_wdata[c*32+:32]),
          .m_data_req_tag     (data_req_tag[c]),
          .m_data_req_dest    (data_req_dest[c*`TRI_DEST_W+:`TRI_DEST_W]),
          .m_data_req_index   (data_req_index[c*`TRI_INDEX_W+:`TRI_INDEX_W]),
          .m_map_addr         (map_addr[c*32+:32]),
          .m_map_dest         (map_dest[c*`TRI_DEST_W+:`TRI_DEST_W]),
          .m_map_index        (map_index[c*`TRI_INDEX_W+:`TRI_INDEX_W]),
          .m_data_rsp_valid   (data_rsp_valid[c*2+:2]),
          .m_data_rsp_data    (data_rsp_data[c*64+:64]),
          .m_data_rsp_err     (data_rsp_err[c*2+:2]),
          .irq_software       (irq_software[c]),
          .irq_timer          (irq_timer[c]),
          .irq_external       (irq_external[c]),
          .irq_dma            (irq_dma[c]),
          .event_pulse        (event_pulse_reg[c]),
          .mtime              (mtime),
          .perf_event         (core_perf_event[c*PERF_W+:PERF_W]),
          .buserr_valid       (buserr_valid[c]),
          .buserr_addr        (buserr_addr[c*32+:32]),
          .m_vec_req_valid    (vec_req_valid[c]),
          .m_vec_req_instr    (vec_req_instr[c*32+:32]),
          .m_vec_req_rs1      (vec_req_rs1[c*32+:32]),
          .m_vec_req_rs2      (vec_req_rs2[c*32+:32]),
          .m_vec_req_vtype    (vec_req_vtype[c*32+:32]),
          .m_vec_req_vl       (vec_req_vl[c*32+:32]),
          .m_vec_req_vstart   (vec_req_vstart[c*32+:32]),
          .m_vec_req_vxrm     (vec_req_vxrm[c*2+:2]),
          .m_vec_req_checked  (vec_req_checked[c]),
          .m_vec_credit       (vec_credit[c]),
          .m_vec_rsp_valid    (vec_rsp_valid[c]),
          .m_vec_rsp_data     (vec_rsp_data[c*32+:32]),
          .m_vec_sat          (vec_sat[c]),
          .m_vec_idle         (vec_idle[c]),
          .m_vec_check_valid  (vlsu_check_valid[c]),
          .m_vec_check_fault  (vlsu_check_fault[c]),
          .m_vec_check_trim   (vlsu_check_trim[c]),
          .m_vec_check_misaligned(vlsu_check_misaligned[c]),
          .m_vec_check_vstart (vlsu_check_vstart[c*32+:32]),
          .m_vec_check_tval   (vlsu_check_tval[c*32+:32]),
          .m_vec_done_valid   (vlsu_done_valid[c]),
          .m_vec_range_valid  (vlsu_range_valid[c]),
          .m_vec_range_store  (vlsu_range_store[c]),
          .m_vec_range_indexed(vlsu_range_indexed[c]),
          .m_vec_range_first  (vlsu_range_first[c*32+:32]),
          .m_vec_range_last   (vlsu_range_last[c*32+:32]),
          .m_vec_probe_valid  (vlsu_probe_valid[c]),
          .m_vec_probe_word   (vlsu_probe_word[c*30+:30]),
          .m_vec_probe_store  (vlsu_probe_store[c]),
          .m_vec_probe_done   (vlsu_probe_done[c]),
          .m_vec_probe_hit    (vlsu_probe_hit[c]),
          .m_vec_buserr_valid (vlsu_buserr_valid[c]),
          .m_vec_buserr_addr  (vlsu_buserr_addr[c*32+:32]),
          .pmp_cfg            (core_pmp_cfg[c*64+:64]),
          .pmp_addr           (core_pmp_addr[c*256+:256]),
          .pmp_machine        (core_pmp_machine[c]),
          .dbg_halt_req       (dbg_halt_req[c]),
          .dbg_resume_req     (dbg_resume_req[c]),
          .dbg_reset_halt     (dbg_reset_halt[c]),
          .dbg_stop           (dbg_stop),
          .dbg_cmd_start      (dbg_cmd_start[c]),
          .dbg_cmd_abort      (dbg_cmd_abort[c]),
          .dbg_cmd_data0      (dbg_cmd_data0),
          .dbg_cmd_data1      (dbg_cmd_data1),
          .dbg_halted         (dbg_halted[c]),
          .dbg_running        (dbg_running[c]),
          .dbg_stopped        (dbg_stopped[c]),
          .dbg_resume_ack     (dbg_resume_ack[c]),
          .dbg_done_valid     (dbg_done_valid[c]),
          .dbg_done_exception (dbg_done_exception[c]),
          .dbg_done_data0     (dbg_done_data0[c*32+:32]),
          .dbg_done_data1     (dbg_done_data1[c*32+:32]),
          .dbg_fetch_valid    (dbg_fetch_valid[c]),
          .dbg_fetch_addr     (dbg_fetch_addr[c*27+:27]),
          .dbg_fetch_rsp_valid(dbg_fetch_rsp_valid[c]),
          .dbg_fetch_rsp_err  (dbg_fetch_rsp_err),
          .dbg_fetch_rsp_data (dbg_fetch_rsp_data)
      );

      // VECTOR UNIT AND LOAD-STORE UNIT
      if (ENABLE_VECTOR != 0) begin : g_vec
        wire         unit_req_valid;
        // The hart keeps at most four vector memory instructions pending, so the unit always
        // has a free entry when tri_vec hands one over (asserted by tri_vlsu_checker).
        /* verilator lint_off UNUSEDSIGNAL */
        wire         unit_req_ready;
        /* verilator lint_on UNUSEDSIGNAL */
        wire [ 31:0] unit_req_instr;
        wire [ 31:0] unit_req_rs1;
        wire [ 31:0] unit_req_rs2;
        wire [ 31:0] unit_req_vtype;
        wire [  7:0] unit_req_vl;
        wire [  7:0] unit_req_vstart;
        wire         unit_req_checked;
        wire         unit_issue;
        wire [  1:0] unit_rd_slot;
        wire [  1:0] unit_wr_slot;
        wire [  1:0] unit_done_slot;
        wire         unit_rd_valid;
        wire         unit_rd_grant;
        wire [  4:0] unit_rd_reg;
        wire         unit_rd_last;
        wire [127:0] unit_rd_data;
        wire         unit_wr_valid;
        wire         unit_wr_grant;
        wire [  4:0] unit_wr_reg;
        wire [127:0] unit_wr_data;
        wire [ 15:0] unit_wr_be;
        wire         unit_wr_last;
        wire         unit_done;

        tri_vec u_vec (
            .clk              (clk),
            .rst_n            (core_rst_n),
            .s_vec_req_valid  (vec_req_valid[c]),
            .s_vec_req_instr  (vec_req_instr[c*32+:32]),
            .s_vec_req_rs1    (vec_req_rs1[c*32+:32]),
            .s_vec_req_rs2    (vec_req_rs2[c*32+:32]),
            .s_vec_req_vtype  (vec_req_vtype[c*32+:32]),
            .s_vec_req_vl     (vec_req_vl[c*32+:32]),
            .s_vec_req_vstart (vec_req_vstart[c*32+:32]),
            .s_vec_req_vxrm   (vec_req_vxrm[c*2+:2]),
            .s_vec_req_checked(vec_req_checked[c]),
            .s_vec_credit     (vec_credit[c]),
            .s_vec_rsp_valid  (vec_rsp_valid[c]),
            .s_vec_rsp_data   (vec_rsp_data[c*32+:32]),
            .s_vec_sat        (vec_sat[c]),
            .s_vec_idle       (vec_idle[c]),
            .m_vlsu_req_valid (unit_req_valid),
            .m_vlsu_req_instr (unit_req_instr),
            .m_vlsu_req_rs1   (unit_req_rs1),
            .m_vlsu_req_rs2   (unit_req_rs2),
            .m_vlsu_req_vtype (unit_req_vtype),
            .m_vlsu_req_vl    (unit_req_vl),
            .m_vlsu_req_vstart(unit_req_vstart),
            .m_vlsu_req_checked(unit_req_checked),
            .m_vlsu_issue     (unit_issue),
            .s_vlsu_rd_slot   (unit_rd_slot),
            .s_vlsu_wr_slot   (unit_wr_slot),
            .s_vlsu_done_slot (unit_done_slot),
            .s_vlsu_rd_valid  (unit_rd_valid),
            .s_vlsu_rd_grant  (unit_rd_grant),
            .s_vlsu_rd_reg    (unit_rd_reg),
            .s_vlsu_rd_last   (unit_rd_last),
            .s_vlsu_rd_data   (unit_rd_data),
            .s_vlsu_wr_valid  (unit_wr_valid),
            .s_vlsu_wr_grant  (unit_wr_grant),
            .s_vlsu_wr_reg    (unit_wr_reg),
            .s_vlsu_wr_data   (unit_wr_data),
            .s_vlsu_wr_be     (unit_wr_be),
            .s_vlsu_wr_last   (unit_wr_last),
            .s_vlsu_done      (unit_done)
        );

        tri_vlsu #(
            .WINDOW_BASE(WINDOW_BASE),
            .ENABLE_PMP (ENABLE_PMP)
        ) u_vlsu (
            .clk              (clk),
            .rst_n            (core_rst_n),
            .hart_id          (HartId),
            .s_req_valid      (unit_req_valid),
            .s_req_ready      (unit_req_ready),
            .s_req_instr      (unit_req_instr),
            .s_req_rs1        (unit_req_rs1),
            .s_req_rs2        (unit_req_rs2),
            .s_req_vtype      (unit_req_vtype),
            .s_req_vl         (unit_req_vl),
            .s_req_vstart     (unit_req_vstart),
            .s_req_checked    (unit_req_checked),
            .s_issue          (unit_issue),
            .m_rd_slot        (unit_rd_slot),
            .m_wr_slot        (unit_wr_slot),
            .m_done_slot      (unit_done_slot),
            .m_rd_valid       (unit_rd_valid),
            .s_rd_grant       (unit_rd_grant),
            .m_rd_reg         (unit_rd_reg),
            .m_rd_last        (unit_rd_last),
            .s_rd_data        (unit_rd_data),
            .m_wr_valid       (unit_wr_valid),
            .s_wr_grant       (unit_wr_grant),
            .m_wr_reg         (unit_wr_reg),
            .m_wr_data        (unit_wr_data),
            .m_wr_be          (unit_wr_be),
            .m_wr_last        (unit_wr_last),
            .m_done           (unit_done),
            .m_check_valid     (vlsu_check_valid[c]),
            .m_check_fault     (vlsu_check_fault[c]),
            .m_check_trim      (vlsu_check_trim[c]),
            .m_check_misaligned(vlsu_check_misaligned[c]),
            .m_check_vstart    (vlsu_check_vstart[c*32+:32]),
            .m_check_tval      (vlsu_check_tval[c*32+:32]),
            .m_done_valid      (vlsu_done_valid[c]),
            .m_range_valid    (vlsu_range_valid[c]),
            .m_range_store    (vlsu_range_store[c]),
            .m_range_indexed  (vlsu_range_indexed[c]),
            .m_range_first    (vlsu_range_first[c*32+:32]),
            .m_range_last     (vlsu_range_last[c*32+:32]),
            .s_probe_valid    (vlsu_probe_valid[c]),
            .s_probe_word     (vlsu_probe_word[c*30+:30]),
            .s_probe_store    (vlsu_probe_store[c]),
            .m_probe_done     (vlsu_probe_done[c]),
            .m_probe_hit      (vlsu_probe_hit[c]),
            .pmp_cfg          (core_pmp_cfg[c*64+:64]),
            .pmp_addr         (core_pmp_addr[c*256+:256]),
            .pmp_machine      (core_pmp_machine[c]),
            .region_cfg       (region_cfg),
            .debug_mode       (dbg_running[c]),
            .m_mem_req_valid  (vlsu_req_valid[c]),
            .m_mem_req_ready  (vlsu_req_ready[c]),
            .m_mem_req_dest   (vlsu_req_dest[c*`TRI_DEST_W+:`TRI_DEST_W]),
            .m_mem_req        (vlsu_req[c*REQ_W+:REQ_W]),
            .s_mem_rsp_valid  (vlsu_rsp_valid[c*`TRI_VLSU_RSP_LANES+:`TRI_VLSU_RSP_LANES]),
            .s_mem_rsp        (vlsu_rsp),
            .buserr_valid     (vlsu_buserr_valid[c]),
            .buserr_addr      (vlsu_buserr_addr[c*32+:32])
        );
      end else begin : g_no_vec
        // Without vector units the core treats vector loads and stores as illegal, so the
        // load-store reports and the crossbar's vector port stay idle.
        assign vec_credit[c]                              = 1'b0;
        assign vec_rsp_valid[c]                           = 1'b0;
        assign vec_rsp_data[c*32+:32]                     = 32'd0;
        assign vec_sat[c]                                 = 1'b0;
        assign vec_idle[c]                                = 1'b1;
        assign vlsu_check_valid[c]                        = 1'b0;
        assign vlsu_check_fault[c]                        = 1'b0;
        assign vlsu_check_trim[c]                         = 1'b0;
        assign vlsu_check_misaligned[c]                   = 1'b0;
        assign vlsu_check_vstart[c*32+:32]                = 32'd0;
        assign vlsu_check_tval[c*32+:32]                  = 32'd0;
        assign vlsu_done_valid[c]                         = 1'b0;
        assign vlsu_range_valid[c]                        = 1'b0;
        assign vlsu_range_store[c]                        = 1'b0;
        assign vlsu_range_indexed[c]                      = 1'b0;
        assign vlsu_range_first[c*32+:32]                 = 32'd0;
        assign vlsu_range_last[c*32+:32]                  = 32'd0;
        assign vlsu_probe_done[c]                         = 1'b0;
        assign vlsu_probe_hit[c]                          = 1'b0;
        assign vlsu_buserr_valid[c]                       = 1'b0;
        assign vlsu_buserr_addr[c*32+:32]                 = 32'd0;
        assign vlsu_req_valid[c]                          = 1'b0;
        assign vlsu_req_dest[c*`TRI_DEST_W+:`TRI_DEST_W]  = {`TRI_DEST_W{1'b0}};
        assign vlsu_req[c*REQ_W+:REQ_W]                   = {REQ_W{1'b0}};

        wire unused_vector = ^{
          vec_req_valid[c],
          vec_req_instr[c*32+:32],
          vec_req_rs1[c*32+:32],
          vec_req_rs2[c*32+:32],
          vec_req_vtype[c*32+:32],
          vec_req_vl[c*32+:32],
          vec_req_vstart[c*32+:32],
          vec_req_vxrm[c*2+:2],
          vec_req_checked[c],
          vlsu_probe_valid[c],
          vlsu_probe_word[c*30+:30],
          vlsu_probe_store[c],
          core_pmp_cfg[c*64+:64],
          core_pmp_addr[c*256+:256],
          core_pmp_machine[c],
          vlsu_req_ready[c],
          vlsu_rsp_valid[c*`TRI_VLSU_RSP_LANES+:`TRI_VLSU_RSP_LANES]
        };
      end

      // DECODE-STAGE MAPPER
      tri_xbar_core_map #(
          .WINDOW_BASE(WINDOW_BASE)
      ) u_core_map (
          .tile_id   (TileId),
          .addr      (map_addr[c*32+:32]),
          .region_cfg(region_cfg),
          .dest      (map_dest[c*`TRI_DEST_W+:`TRI_DEST_W]),
          .index     (map_index[c*`TRI_INDEX_W+:`TRI_INDEX_W])
      );

      // The cache counts fetch misses for its ports
      assign perf_event[c*PERF_W+:PERF_W] = {
        core_perf_event[c*PERF_W+`TRI_PERF_FETCH_MISS+1+:PERF_W-`TRI_PERF_FETCH_MISS-1],
        fetch_miss[c],
        core_perf_event[c*PERF_W+:`TRI_PERF_FETCH_MISS]
      };
    end
  endgenerate

  // The crossbar steers on the mapped index; the word address stays for monitors.
  wire unused_core_outputs = ^{
    data_req_addr,
    core_perf_event[0*PERF_W+`TRI_PERF_FETCH_MISS],
    core_perf_event[1*PERF_W+`TRI_PERF_FETCH_MISS],
    core_perf_event[2*PERF_W+`TRI_PERF_FETCH_MISS],
    core_perf_event[3*PERF_W+`TRI_PERF_FETCH_MISS]
  };

  // TILE CACHE
  // The debug module's invalidation acts as a FENCE.I of every port.
  assign cache_fence = fence_i | {CORES{cache_inval}};

  tri_icache #(
      .WINDOW_BASE(WINDOW_BASE)
  ) u_icache (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_fetch_req_valid (fetch_req_valid),
      .s_fetch_req_ready (fetch_req_ready),
      .s_fetch_req_addr  (fetch_req_addr),
      .s_fetch_rsp_valid (fetch_rsp_valid),
      .s_fetch_rsp_data  (fetch_rsp_data),
      .s_fetch_rsp_err   (fetch_rsp_err),
      .fence_i           (cache_fence),
      .fetch_miss        (fetch_miss),
      .m_refill_req_valid(m_refill_req_valid),
      .m_refill_req_ready(m_refill_req_ready),
      .m_refill_req_addr (m_refill_req_addr),
      .m_refill_rsp_valid(m_refill_rsp_valid),
      .m_refill_rsp_data (m_refill_rsp_data),
      .m_refill_rsp_last (m_refill_rsp_last),
      .m_refill_rsp_err  (m_refill_rsp_err)
  );

  // TILE CROSSBAR
  // The shared vector response lanes have no reader in a build without vector units.
  wire unused_vlsu_rsp = ^vlsu_rsp;

  wire [      BANKS-1:0] bank_req_valid;
  wire [      BANKS-1:0] bank_req_ready;
  wire [BANKS*REQ_W-1:0] bank_req;
  wire [      BANKS-1:0] bank_rsp_valid;
  wire [BANKS*RSP_W-1:0] bank_rsp;

  tri_tilexbar #(
      .TILE_ID  (TILE_ID),
      .AGE_LIMIT(AGE_LIMIT)
  ) u_tilexbar (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_core_req_valid(data_req_valid),
      .s_core_req_ready(data_req_ready),
      .s_core_req_op   (data_req_op),
      .s_core_req_be   (data_req_be),
      .s_core_req_wdata(data_req_wdata),
      .s_core_req_tag  (data_req_tag),
      .s_core_req_debug(dbg_running),
      .s_core_req_dest (data_req_dest),
      .s_core_req_index(data_req_index),
      .s_core_rsp_valid(data_rsp_valid),
      .s_core_rsp_data (data_rsp_data),
      .s_core_rsp_err  (data_rsp_err),
      .m_bank_req_valid(bank_req_valid),
      .m_bank_req_ready(bank_req_ready),
      .m_bank_req      (bank_req),
      .m_bank_rsp_valid(bank_rsp_valid),
      .m_bank_rsp      (bank_rsp),
      .s_vlsu_req_valid(vlsu_req_valid),
      .s_vlsu_req_ready(vlsu_req_ready),
      .s_vlsu_req_dest (vlsu_req_dest),
      .s_vlsu_req      (vlsu_req),
      .s_vlsu_rsp_valid(vlsu_rsp_valid),
      .s_vlsu_rsp      (vlsu_rsp),
      .m_net_req_valid (m_net_req_valid),
      .m_net_req_ready (m_net_req_ready),
      .m_net_req_dst   (m_net_req_dst),
      .m_net_req       (m_net_req),
      .s_net_req_valid (s_net_req_valid),
      .s_net_req       (s_net_req),
      .m_net_credit    (m_net_credit),
      .m_net_rsp_valid (m_net_rsp_valid),
      .m_net_rsp       (m_net_rsp),
      .s_net_rsp_valid (s_net_rsp_valid),
      .s_net_rsp       (s_net_rsp),
      .m_reg_req_valid (m_reg_req_valid),
      .m_reg_req_ready (m_reg_req_ready),
      .m_reg_req       (m_reg_req),
      .s_reg_rsp_valid (s_reg_rsp_valid),
      .s_reg_rsp       (s_reg_rsp),
      .s_quad_req_valid(s_quad_req_valid),
      .s_quad_req      (s_quad_req),
      .m_quad_credit   (m_quad_credit)
  );

  // BANKS
  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : gen_bank
      tri_bank #(
          .ENABLE_SECDED(ENABLE_SECDED)
      ) u_bank (
          .clk              (clk),
          .rst_n            (rst_n),
          .s_req_valid      (bank_req_valid[b]),
          .s_req_ready      (bank_req_ready[b]),
          .s_req            (bank_req[b*REQ_W+:REQ_W]),
          .m_rsp_valid      (bank_rsp_valid[b]),
          .m_rsp            (bank_rsp[b*RSP_W+:RSP_W]),
          .ecc_inject_arm   (ecc_inject_arm[b]),
          .ecc_inject_mask  (ecc_inject_mask),
          .ecc_inject_done  (ecc_inject_done[b]),
          .ecc_corrected    (ecc_corrected[b]),
          .ecc_uncorrectable(ecc_uncorrectable[b]),
          .ecc_row          (ecc_row[b*`TRI_ROW_W+:`TRI_ROW_W])
      );
    end
  endgenerate

endmodule
