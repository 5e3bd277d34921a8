// Tile end of the debug link against its mutant from reset.
`include "tri_defs.vh"
module tri_mutant_miter (
    input logic clk,
    input logic rst_n,
    input logic [`TRI_CORES_PER_TILE-1:0] s_dbg_halt_req,
    input logic [`TRI_CORES_PER_TILE-1:0] s_dbg_resume_req,
    input logic [`TRI_CORES_PER_TILE-1:0] s_dbg_reset_halt,
    input logic s_dbg_stop,
    input logic s_dbg_hart_reset,
    input logic s_dbg_cache_inval,
    input logic s_dbg_cmd_start,
    input logic s_dbg_cmd_abort,
    input logic [                    1:0] s_dbg_cmd_core,
    input logic [                   31:0] s_dbg_cmd_data0,
    input logic [                   31:0] s_dbg_cmd_data1,
    input logic s_dbg_fetch_valid,
    input logic [                    1:0] s_dbg_fetch_core,
    input logic s_dbg_fetch_err,
    input logic [        `TRI_LINE_W-1:0] s_dbg_fetch_data,
    input logic [   `TRI_CORES_PER_TILE-1:0] core_halted,
    input logic [   `TRI_CORES_PER_TILE-1:0] core_running,
    input logic [   `TRI_CORES_PER_TILE-1:0] core_stopped,
    input logic [   `TRI_CORES_PER_TILE-1:0] core_resume_ack,
    input logic [   `TRI_CORES_PER_TILE-1:0] core_fetch_valid,
    input logic [`TRI_CORES_PER_TILE*27-1:0] core_fetch_addr,
    input logic [   `TRI_CORES_PER_TILE-1:0] core_done_valid,
    input logic [   `TRI_CORES_PER_TILE-1:0] core_done_exception,
    input logic [`TRI_CORES_PER_TILE*32-1:0] core_done_data0,
    input logic [`TRI_CORES_PER_TILE*32-1:0] core_done_data1
);

  logic [`TRI_CORES_PER_TILE-1:0] g_m_dbg_halted;
  logic [`TRI_CORES_PER_TILE-1:0] g_m_dbg_running;
  logic [`TRI_CORES_PER_TILE-1:0] g_m_dbg_stopped;
  logic [`TRI_CORES_PER_TILE-1:0] g_m_dbg_resume_ack;
  logic g_m_dbg_fetch_valid;
  logic [                    1:0] g_m_dbg_fetch_core;
  logic [                   26:0] g_m_dbg_fetch_addr;
  logic g_m_dbg_done_valid;
  logic [                    1:0] g_m_dbg_done_core;
  logic g_m_dbg_done_exception;
  logic [                   31:0] g_m_dbg_done_data0;
  logic [                   31:0] g_m_dbg_done_data1;
  logic g_core_rst_n;
  logic g_cache_inval;
  logic [   `TRI_CORES_PER_TILE-1:0] g_core_halt_req;
  logic [   `TRI_CORES_PER_TILE-1:0] g_core_resume_req;
  logic [   `TRI_CORES_PER_TILE-1:0] g_core_reset_halt;
  logic g_core_stop;
  logic [   `TRI_CORES_PER_TILE-1:0] g_core_cmd_start;
  logic [   `TRI_CORES_PER_TILE-1:0] g_core_cmd_abort;
  logic [                      31:0] g_core_cmd_data0;
  logic [                      31:0] g_core_cmd_data1;
  logic [   `TRI_CORES_PER_TILE-1:0] g_core_fetch_rsp_valid;
  logic g_core_fetch_rsp_err;
  logic [           `TRI_LINE_W-1:0] g_core_fetch_rsp_data;
  logic [`TRI_CORES_PER_TILE-1:0] m_m_dbg_halted;
  logic [`TRI_CORES_PER_TILE-1:0] m_m_dbg_running;
  logic [`TRI_CORES_PER_TILE-1:0] m_m_dbg_stopped;
  logic [`TRI_CORES_PER_TILE-1:0] m_m_dbg_resume_ack;
  logic m_m_dbg_fetch_valid;
  logic [                    1:0] m_m_dbg_fetch_core;
  logic [                   26:0] m_m_dbg_fetch_addr;
  logic m_m_dbg_done_valid;
  logic [                    1:0] m_m_dbg_done_core;
  logic m_m_dbg_done_exception;
  logic [                   31:0] m_m_dbg_done_data0;
  logic [                   31:0] m_m_dbg_done_data1;
  logic m_core_rst_n;
  logic m_cache_inval;
  logic [   `TRI_CORES_PER_TILE-1:0] m_core_halt_req;
  logic [   `TRI_CORES_PER_TILE-1:0] m_core_resume_req;
  logic [   `TRI_CORES_PER_TILE-1:0] m_core_reset_halt;
  logic m_core_stop;
  logic [   `TRI_CORES_PER_TILE-1:0] m_core_cmd_start;
  logic [   `TRI_CORES_PER_TILE-1:0] m_core_cmd_abort;
  logic [                      31:0] m_core_cmd_data0;
  logic [                      31:0] m_core_cmd_data1;
  logic [   `TRI_CORES_PER_TILE-1:0] m_core_fetch_rsp_valid;
  logic m_core_fetch_rsp_err;
  logic [           `TRI_LINE_W-1:0] m_core_fetch_rsp_data;

  tri_tile_dbg u_gold (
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
      .m_dbg_halted        (g_m_dbg_halted),
      .m_dbg_running       (g_m_dbg_running),
      .m_dbg_stopped       (g_m_dbg_stopped),
      .m_dbg_resume_ack    (g_m_dbg_resume_ack),
      .m_dbg_fetch_valid   (g_m_dbg_fetch_valid),
      .m_dbg_fetch_core    (g_m_dbg_fetch_core),
      .m_dbg_fetch_addr    (g_m_dbg_fetch_addr),
      .m_dbg_done_valid    (g_m_dbg_done_valid),
      .m_dbg_done_core     (g_m_dbg_done_core),
      .m_dbg_done_exception(g_m_dbg_done_exception),
      .m_dbg_done_data0    (g_m_dbg_done_data0),
      .m_dbg_done_data1    (g_m_dbg_done_data1),
      .core_rst_n          (g_core_rst_n),
      .cache_inval         (g_cache_inval),
      .core_halt_req       (g_core_halt_req),
      .core_resume_req     (g_core_resume_req),
      .core_reset_halt     (g_core_reset_halt),
      .core_stop           (g_core_stop),
      .core_cmd_start      (g_core_cmd_start),
      .core_cmd_abort      (g_core_cmd_abort),
      .core_cmd_data0      (g_core_cmd_data0),
      .core_cmd_data1      (g_core_cmd_data1),
      .core_fetch_rsp_valid(g_core_fetch_rsp_valid),
      .core_fetch_rsp_err  (g_core_fetch_rsp_err),
      .core_fetch_rsp_data (g_core_fetch_rsp_data),
      .core_halted         (core_halted),
      .core_running        (core_running),
      .core_stopped        (core_stopped),
      .core_resume_ack     (core_resume_ack),
      .core_fetch_valid    (core_fetch_valid),
      .core_fetch_addr     (core_fetch_addr),
      .core_done_valid     (core_done_valid),
      .core_done_exception (core_done_exception),
      .core_done_data0     (core_done_data0),
      .core_done_data1     (core_done_data1)
  );

  tri_tile_dbg_mutant u_gate (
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
      .m_dbg_halted        (m_m_dbg_halted),
      .m_dbg_running       (m_m_dbg_running),
      .m_dbg_stopped       (m_m_dbg_stopped),
      .m_dbg_resume_ack    (m_m_dbg_resume_ack),
      .m_dbg_fetch_valid   (m_m_dbg_fetch_valid),
      .m_dbg_fetch_core    (m_m_dbg_fetch_core),
      .m_dbg_fetch_addr    (m_m_dbg_fetch_addr),
      .m_dbg_done_valid    (m_m_dbg_done_valid),
      .m_dbg_done_core     (m_m_dbg_done_core),
      .m_dbg_done_exception(m_m_dbg_done_exception),
      .m_dbg_done_data0    (m_m_dbg_done_data0),
      .m_dbg_done_data1    (m_m_dbg_done_data1),
      .core_rst_n          (m_core_rst_n),
      .cache_inval         (m_cache_inval),
      .core_halt_req       (m_core_halt_req),
      .core_resume_req     (m_core_resume_req),
      .core_reset_halt     (m_core_reset_halt),
      .core_stop           (m_core_stop),
      .core_cmd_start      (m_core_cmd_start),
      .core_cmd_abort      (m_core_cmd_abort),
      .core_cmd_data0      (m_core_cmd_data0),
      .core_cmd_data1      (m_core_cmd_data1),
      .core_fetch_rsp_valid(m_core_fetch_rsp_valid),
      .core_fetch_rsp_err  (m_core_fetch_rsp_err),
      .core_fetch_rsp_data (m_core_fetch_rsp_data),
      .core_halted         (core_halted),
      .core_running        (core_running),
      .core_stopped        (core_stopped),
      .core_resume_ack     (core_resume_ack),
      .core_fetch_valid    (core_fetch_valid),
      .core_fetch_addr     (core_fetch_addr),
      .core_done_valid     (core_done_valid),
      .core_done_exception (core_done_exception),
      .core_done_data0     (core_done_data0),
      .core_done_data1     (core_done_data1)
  );

  logic init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;

  // The payload registers are not reset, and a payload is compared with its valid bit, the
  // only time the cores and tri_dbg read it.
  always @(*) begin
    if (init_reg) assume (!rst_n);
    if (!init_reg) begin
      assert (g_core_rst_n == m_core_rst_n && g_cache_inval == m_cache_inval);
      assert (g_core_halt_req == m_core_halt_req && g_core_resume_req == m_core_resume_req);
      assert (g_core_reset_halt == m_core_reset_halt && g_core_stop == m_core_stop);
      assert (g_core_cmd_start == m_core_cmd_start && g_core_cmd_abort == m_core_cmd_abort);
      assert (g_core_fetch_rsp_valid == m_core_fetch_rsp_valid);
      if (g_core_cmd_start != 0) begin
        assert (g_core_cmd_data0 == m_core_cmd_data0 && g_core_cmd_data1 == m_core_cmd_data1);
      end
      if (g_core_fetch_rsp_valid != 0) begin
        assert (g_core_fetch_rsp_err == m_core_fetch_rsp_err);
        assert (g_core_fetch_rsp_data == m_core_fetch_rsp_data);
      end
      assert (g_m_dbg_halted == m_m_dbg_halted && g_m_dbg_running == m_m_dbg_running);
      assert (g_m_dbg_stopped == m_m_dbg_stopped && g_m_dbg_resume_ack == m_m_dbg_resume_ack);
      assert (g_m_dbg_fetch_valid == m_m_dbg_fetch_valid);
      assert (g_m_dbg_done_valid == m_m_dbg_done_valid);
      if (g_m_dbg_fetch_valid) begin
        assert (g_m_dbg_fetch_core == m_m_dbg_fetch_core);
        assert (g_m_dbg_fetch_addr == m_m_dbg_fetch_addr);
      end
      if (g_m_dbg_done_valid) begin
        assert (g_m_dbg_done_core == m_m_dbg_done_core);
        assert (g_m_dbg_done_exception == m_m_dbg_done_exception);
        assert (g_m_dbg_done_data0 == m_m_dbg_done_data0);
        assert (g_m_dbg_done_data1 == m_m_dbg_done_data1);
      end
    end
  end
endmodule
