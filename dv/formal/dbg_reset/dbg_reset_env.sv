// Formal environment of the debug reset: tri_dbg and the four tile ends of the link, with a model of every core's requests.
`include "tri_defs.vh"

module dbg_reset_env (
    input logic clk,
    input logic rst_n,

    // REGISTER PORT AND SYSTEM BUS
    input logic                        s_reg_valid,
    input logic                        s_reg_write,
    input logic [                 3:0] s_reg_be,
    input logic [                31:0] s_reg_wdata,
    input logic [`TRI_BLOCK_OFS_W-3:0] s_reg_addr,
    input logic                        m_sba_ar_ready,
    input logic                        s_sba_r_valid,
    input logic [               127:0] s_sba_r_data,
    input logic [                 1:0] s_sba_r_resp,
    input logic                        m_sba_aw_ready,
    input logic                        s_sba_b_valid,
    input logic [                 1:0] s_sba_b_resp,

    // CORE CHOICES
    input logic [`TRI_NUM_HARTS-1:0] issue,     // a request leaves the core
    input logic [`TRI_NUM_HARTS-1:0] answer,    // the oldest request gets its response
    input logic [`TRI_NUM_HARTS-1:0] take,      // the core stops at an instruction boundary
    input logic [`TRI_NUM_HARTS-1:0] report,    // the core reports stopped
    input logic [`TRI_NUM_HARTS-1:0] halted,
    input logic [`TRI_NUM_HARTS-1:0] running,
    input logic [`TRI_NUM_HARTS-1:0] resume_ack,
    input logic [`TRI_NUM_HARTS-1:0] fetch_valid,
    input logic [`TRI_NUM_HARTS*27-1:0] fetch_addr,
    input logic [`TRI_NUM_HARTS-1:0] done_valid,
    input logic [`TRI_NUM_HARTS-1:0] done_exception,
    input logic [`TRI_NUM_HARTS*32-1:0] done_data0,
    input logic [`TRI_NUM_HARTS*32-1:0] done_data1
);

  localparam int Tiles = `TRI_NUM_TILES;
  localparam int Cores = `TRI_CORES_PER_TILE;
  localparam int Harts = `TRI_NUM_HARTS;
  localparam int LineW = `TRI_LINE_W;

  // RESET FIRST
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb begin
    if (init_reg) assume (!rst_n);
  end

  // DEBUG MODULE
  wire [        Harts-1:0] link_halt_req;
  wire [        Harts-1:0] link_resume_req;
  wire [        Harts-1:0] link_reset_halt;
  wire                     link_stop;
  wire                     link_hart_reset;
  wire                     link_cache_inval;
  wire [        Tiles-1:0] link_cmd_start;
  wire [        Tiles-1:0] link_cmd_abort;
  wire [              1:0] link_cmd_core;
  wire [             31:0] link_cmd_data0;
  wire [             31:0] link_cmd_data1;
  wire [        Tiles-1:0] link_fetch_valid;
  wire [              1:0] link_fetch_core;
  wire                     link_fetch_err;
  wire [        LineW-1:0] link_fetch_data;
  wire [        Harts-1:0] tile_halted;
  wire [        Harts-1:0] tile_running;
  wire [        Harts-1:0] tile_stopped;
  wire [        Harts-1:0] tile_resume_ack;
  wire [        Tiles-1:0] tile_fetch_valid;
  wire [      Tiles*2-1:0] tile_fetch_core;
  wire [     Tiles*27-1:0] tile_fetch_addr;
  wire [        Tiles-1:0] tile_done_valid;
  wire [      Tiles*2-1:0] tile_done_core;
  wire [        Tiles-1:0] tile_done_exception;
  wire [     Tiles*32-1:0] tile_done_data0;
  wire [     Tiles*32-1:0] tile_done_data1;
  wire [             31:0] reg_rdata;
  wire                     sba_ar_valid;
  wire [             31:0] sba_ar_addr;
  wire [              2:0] sba_ar_size;
  wire                     sba_aw_valid;
  wire [             31:0] sba_aw_addr;
  wire [              2:0] sba_aw_size;
  wire [            127:0] sba_w_data;
  wire [             15:0] sba_w_strb;

  tri_dbg u_dbg (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_reg_valid         (s_reg_valid),
      .s_reg_write         (s_reg_write),
      .s_reg_be            (s_reg_be),
      .s_reg_wdata         (s_reg_wdata),
      .s_reg_addr          (s_reg_addr),
      .s_reg_rdata         (reg_rdata),
      .m_dbg_halt_req      (link_halt_req),
      .m_dbg_resume_req    (link_resume_req),
      .m_dbg_reset_halt    (link_reset_halt),
      .m_dbg_stop          (link_stop),
      .m_dbg_hart_reset    (link_hart_reset),
      .m_dbg_cache_inval   (link_cache_inval),
      .m_dbg_cmd_start     (link_cmd_start),
      .m_dbg_cmd_abort     (link_cmd_abort),
      .m_dbg_cmd_core      (link_cmd_core),
      .m_dbg_cmd_data0     (link_cmd_data0),
      .m_dbg_cmd_data1     (link_cmd_data1),
      .m_dbg_fetch_valid   (link_fetch_valid),
      .m_dbg_fetch_core    (link_fetch_core),
      .m_dbg_fetch_err     (link_fetch_err),
      .m_dbg_fetch_data    (link_fetch_data),
      .s_dbg_halted        (tile_halted),
      .s_dbg_running       (tile_running),
      .s_dbg_stopped       (tile_stopped),
      .s_dbg_resume_ack    (tile_resume_ack),
      .s_dbg_fetch_valid   (tile_fetch_valid),
      .s_dbg_fetch_core    (tile_fetch_core),
      .s_dbg_fetch_addr    (tile_fetch_addr),
      .s_dbg_done_valid    (tile_done_valid),
      .s_dbg_done_core     (tile_done_core),
      .s_dbg_done_exception(tile_done_exception),
      .s_dbg_done_data0    (tile_done_data0),
      .s_dbg_done_data1    (tile_done_data1),
      .m_sba_ar_valid      (sba_ar_valid),
      .m_sba_ar_ready      (m_sba_ar_ready),
      .m_sba_ar_addr       (sba_ar_addr),
      .m_sba_ar_size       (sba_ar_size),
      .s_sba_r_valid       (s_sba_r_valid),
      .s_sba_r_data        (s_sba_r_data),
      .s_sba_r_resp        (s_sba_r_resp),
      .m_sba_aw_valid      (sba_aw_valid),
      .m_sba_aw_ready      (m_sba_aw_ready),
      .m_sba_aw_addr       (sba_aw_addr),
      .m_sba_aw_size       (sba_aw_size),
      .m_sba_w_data        (sba_w_data),
      .m_sba_w_strb        (sba_w_strb),
      .s_sba_b_valid       (s_sba_b_valid),
      .s_sba_b_resp        (s_sba_b_resp)
  );

  // TILE ENDS
  wire  [Tiles-1:0] core_rst_n;
  wire  [Tiles-1:0] core_stop;
  logic [Harts-1:0] stopped_reg;

  genvar t;
  generate
    for (t = 0; t < Tiles; t = t + 1) begin : gen_tile
      wire [Cores-1:0] unused_halt_req;
      wire [Cores-1:0] unused_resume_req;
      wire [Cores-1:0] unused_reset_halt;
      wire [Cores-1:0] unused_cmd_start;
      wire [Cores-1:0] unused_cmd_abort;
      wire [Cores-1:0] unused_fetch_rsp_valid;
      wire             unused_cache_inval;
      wire             unused_fetch_rsp_err;
      wire [     31:0] unused_cmd_data0;
      wire [     31:0] unused_cmd_data1;
      wire [LineW-1:0] unused_fetch_rsp_data;

      tri_tile_dbg u_tile_dbg (
          .clk                 (clk),
          .rst_n               (rst_n),
          .s_dbg_halt_req      (link_halt_req[t*Cores+:Cores]),
          .s_dbg_resume_req    (link_resume_req[t*Cores+:Cores]),
          .s_dbg_reset_halt    (link_reset_halt[t*Cores+:Cores]),
          .s_dbg_stop          (link_stop),
          .s_dbg_hart_reset    (link_hart_reset),
          .s_dbg_cache_inval   (link_cache_inval),
          .s_dbg_cmd_start     (link_cmd_start[t]),
          .s_dbg_cmd_abort     (link_cmd_abort[t]),
          .s_dbg_cmd_core      (link_cmd_core),
          .s_dbg_cmd_data0     (link_cmd_data0),
          .s_dbg_cmd_data1     (link_cmd_data1),
          .s_dbg_fetch_valid   (link_fetch_valid[t]),
          .s_dbg_fetch_core    (link_fetch_core),
          .s_dbg_fetch_err     (link_fetch_err),
          .s_dbg_fetch_data    (link_fetch_data),
          .m_dbg_halted        (tile_halted[t*Cores+:Cores]),
          .m_dbg_running       (tile_running[t*Cores+:Cores]),
          .m_dbg_stopped       (tile_stopped[t*Cores+:Cores]),
          .m_dbg_resume_ack    (tile_resume_ack[t*Cores+:Cores]),
          .m_dbg_fetch_valid   (tile_fetch_valid[t]),
          .m_dbg_fetch_core    (tile_fetch_core[t*2+:2]),
          .m_dbg_fetch_addr    (tile_fetch_addr[t*27+:27]),
          .m_dbg_done_valid    (tile_done_valid[t]),
          .m_dbg_done_core     (tile_done_core[t*2+:2]),
          .m_dbg_done_exception(tile_done_exception[t]),
          .m_dbg_done_data0    (tile_done_data0[t*32+:32]),
          .m_dbg_done_data1    (tile_done_data1[t*32+:32]),
          .core_rst_n          (core_rst_n[t]),
          .cache_inval         (unused_cache_inval),
          .core_halt_req       (unused_halt_req),
          .core_resume_req     (unused_resume_req),
          .core_reset_halt     (unused_reset_halt),
          .core_stop           (core_stop[t]),
          .core_cmd_start      (unused_cmd_start),
          .core_cmd_abort      (unused_cmd_abort),
          .core_cmd_data0      (unused_cmd_data0),
          .core_cmd_data1      (unused_cmd_data1),
          .core_fetch_rsp_valid(unused_fetch_rsp_valid),
          .core_fetch_rsp_err  (unused_fetch_rsp_err),
          .core_fetch_rsp_data (unused_fetch_rsp_data),
          .core_halted         (halted[t*Cores+:Cores]),
          .core_running        (running[t*Cores+:Cores]),
          .core_stopped        (stopped_reg[t*Cores+:Cores]),
          .core_resume_ack     (resume_ack[t*Cores+:Cores]),
          .core_fetch_valid    (fetch_valid[t*Cores+:Cores]),
          .core_fetch_addr     (fetch_addr[t*Cores*27+:Cores*27]),
          .core_done_valid     (done_valid[t*Cores+:Cores]),
          .core_done_exception (done_exception[t*Cores+:Cores]),
          .core_done_data0     (done_data0[t*Cores*32+:Cores*32]),
          .core_done_data1     (done_data1[t*Cores*32+:Cores*32])
      );
    end
  endgenerate

  // CORE MODEL
  // Each core counts its outstanding requests, scalar and vector alike. It issues only
  // before it has taken the stop, takes the stop only while the tile presents it, and
  // reports stopped only once it has taken the stop and every response has arrived. Its
  // reset clears the stop and the report but not the count, which the property checks.
  logic [Harts-1:0] stop_seen;
  logic [Harts-1:0] hart_rst_n;
  logic [      1:0] outstanding_reg[Harts];
  logic [Harts-1:0] taken_reg;
  logic [Harts-1:0] drained_reg;  // took the stop with a request outstanding

  always_comb begin
    for (int h = 0; h < Harts; h++) begin
      stop_seen[h]  = core_stop[h/Cores];
      hart_rst_n[h] = core_rst_n[h/Cores];
    end
  end

  always_comb begin
    for (int h = 0; h < Harts; h++) begin
      if (issue[h]) assume (hart_rst_n[h] && !taken_reg[h] && outstanding_reg[h] != 2'd3);
      if (answer[h]) assume (outstanding_reg[h] != 2'd0);
      if (take[h]) assume (hart_rst_n[h] && stop_seen[h]);
      if (report[h]) assume (hart_rst_n[h] && taken_reg[h] && outstanding_reg[h] == 2'd0);
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < Harts; h++) begin
      if (!rst_n) begin
        outstanding_reg[h] <= 2'd0;
        taken_reg[h]       <= 1'b0;
        stopped_reg[h]     <= 1'b0;
        drained_reg[h]     <= 1'b0;
      end else begin
        outstanding_reg[h] <= outstanding_reg[h] + 2'(issue[h]) - 2'(answer[h]);
        if (!hart_rst_n[h]) begin
          taken_reg[h]   <= 1'b0;
          stopped_reg[h] <= 1'b0;
        end else begin
          if (take[h]) taken_reg[h] <= 1'b1;
          if (report[h]) stopped_reg[h] <= 1'b1;
        end
        if (taken_reg[h] && answer[h]) drained_reg[h] <= 1'b1;
        else if (hart_rst_n[h] && !taken_reg[h]) drained_reg[h] <= 1'b0;
      end
    end
  end

  // PROPERTIES
  // A core enters and stays in the debug reset only with no request outstanding.
  always_comb begin
    if (!init_reg && rst_n) begin
      for (int h = 0; h < Harts; h++) begin
        if (!hart_rst_n[h]) assert (outstanding_reg[h] == 2'd0);
      end
    end
  end

  // COVERS
  logic held_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) held_reg <= 1'b0;
    else if (core_rst_n != {Tiles{1'b1}}) held_reg <= 1'b1;
  end

  always_comb begin
    if (!init_reg && rst_n) begin
      cover (!core_rst_n[0] && drained_reg[0]);
      cover (!core_rst_n[3] && drained_reg[15]);
      cover (held_reg && core_rst_n == {Tiles{1'b1}});
    end
  end

endmodule
