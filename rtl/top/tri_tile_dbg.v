// Tile end of the debug link: one register each way and the fan-out to the cores of the tile.
`include "tri_defs.vh"

module tri_tile_dbg (
    input wire clk,
    input wire rst_n,

    // LINK FROM THE SYSTEM NODE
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

    // LINK TO THE SYSTEM NODE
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
    output wire [                   31:0] m_dbg_done_data1,

    // CORES, VECTOR UNITS AND TILE CACHE
    output wire                              core_rst_n,
    output wire                              cache_inval,
    output wire [   `TRI_CORES_PER_TILE-1:0] core_halt_req,
    output wire [   `TRI_CORES_PER_TILE-1:0] core_resume_req,
    output wire [   `TRI_CORES_PER_TILE-1:0] core_reset_halt,
    output wire                              core_stop,
    output wire [   `TRI_CORES_PER_TILE-1:0] core_cmd_start,
    output wire [   `TRI_CORES_PER_TILE-1:0] core_cmd_abort,
    output wire [                      31:0] core_cmd_data0,
    output wire [                      31:0] core_cmd_data1,
    output wire [   `TRI_CORES_PER_TILE-1:0] core_fetch_rsp_valid,
    output wire                              core_fetch_rsp_err,
    output wire [           `TRI_LINE_W-1:0] core_fetch_rsp_data,
    input  wire [   `TRI_CORES_PER_TILE-1:0] core_halted,
    input  wire [   `TRI_CORES_PER_TILE-1:0] core_running,
    input  wire [   `TRI_CORES_PER_TILE-1:0] core_stopped,
    input  wire [   `TRI_CORES_PER_TILE-1:0] core_resume_ack,
    input  wire [   `TRI_CORES_PER_TILE-1:0] core_fetch_valid,
    input  wire [`TRI_CORES_PER_TILE*27-1:0] core_fetch_addr,
    input  wire [   `TRI_CORES_PER_TILE-1:0] core_done_valid,
    input  wire [   `TRI_CORES_PER_TILE-1:0] core_done_exception,
    input  wire [`TRI_CORES_PER_TILE*32-1:0] core_done_data0,
    input  wire [`TRI_CORES_PER_TILE*32-1:0] core_done_data1
);

  localparam CORES = `TRI_CORES_PER_TILE;
  localparam CORE_W = 2;
  localparam LINE_ADDR_W = 27;
  localparam LINE_W = `TRI_LINE_W;

  // INBOUND REGISTERS
  reg [       CORES-1:0] halt_req_reg;
  reg [       CORES-1:0] resume_req_reg;
  reg [       CORES-1:0] reset_halt_reg;
  reg                    stop_reg;
  reg                    hart_reset_reg;
  reg                    cache_inval_reg;
  reg                    cmd_start_reg;
  reg                    cmd_abort_reg;
  reg [      CORE_W-1:0] cmd_core_reg;
  reg [            31:0] cmd_data0_reg;
  reg [            31:0] cmd_data1_reg;
  reg                    fetch_rsp_valid_reg;
  reg [      CORE_W-1:0] fetch_rsp_core_reg;
  reg                    fetch_rsp_err_reg;
  reg [      LINE_W-1:0] fetch_rsp_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      halt_req_reg        <= {CORES{1'b0}};
      resume_req_reg      <= {CORES{1'b0}};
      reset_halt_reg      <= {CORES{1'b0}};
      stop_reg            <= 1'b0;
      hart_reset_reg      <= 1'b0;
      cache_inval_reg     <= 1'b0;
      cmd_start_reg       <= 1'b0;
      cmd_abort_reg       <= 1'b0;
      cmd_core_reg        <= {CORE_W{1'b0}};
      fetch_rsp_valid_reg <= 1'b0;
      fetch_rsp_core_reg  <= {CORE_W{1'b0}};
    end else begin
      halt_req_reg        <= s_dbg_halt_req;
      resume_req_reg      <= s_dbg_resume_req;
      reset_halt_reg      <= s_dbg_reset_halt;
      stop_reg            <= s_dbg_stop;
      hart_reset_reg      <= s_dbg_hart_reset;
      cache_inval_reg     <= s_dbg_cache_inval;
      cmd_start_reg       <= s_dbg_cmd_start;
      cmd_abort_reg       <= s_dbg_cmd_abort;
      fetch_rsp_valid_reg <= s_dbg_fetch_valid;
      if (s_dbg_cmd_start || s_dbg_cmd_abort) begin
        cmd_core_reg <= s_dbg_cmd_core;
      end
      if (s_dbg_fetch_valid) begin
        fetch_rsp_core_reg <= s_dbg_fetch_core;
      end
    end
  end

  // Payloads are written only under their valid bit
  always @(posedge clk) begin
    if (s_dbg_cmd_start) begin
      cmd_data0_reg <= s_dbg_cmd_data0;
      cmd_data1_reg <= s_dbg_cmd_data1;
    end
    if (s_dbg_fetch_valid) begin
      fetch_rsp_err_reg  <= s_dbg_fetch_err;
      fetch_rsp_data_reg <= s_dbg_fetch_data;
    end
  end

  // FAN-OUT TO THE CORES
  // The cores, their vector units and load-store units leave reset together
  // with the tile, or one cycle after the registered hart reset falls.
  assign core_rst_n          = rst_n && !hart_reset_reg;
  assign cache_inval         = cache_inval_reg;
  assign core_halt_req       = halt_req_reg;
  assign core_resume_req     = resume_req_reg;
  assign core_reset_halt     = reset_halt_reg;
  assign core_stop           = stop_reg;
  assign core_cmd_data0      = cmd_data0_reg;
  assign core_cmd_data1      = cmd_data1_reg;
  assign core_fetch_rsp_err  = fetch_rsp_err_reg;
  assign core_fetch_rsp_data = fetch_rsp_data_reg;

  genvar c;
  generate
    for (c = 0; c < CORES; c = c + 1) begin : gen_core
      assign core_cmd_start[c] = cmd_start_reg && (cmd_core_reg == c);
      assign core_cmd_abort[c] = cmd_abort_reg && (cmd_core_reg == c);
      assign core_fetch_rsp_valid[c] = fetch_rsp_valid_reg && (fetch_rsp_core_reg == c);
    end
  endgenerate

  // FETCH AND DONE MERGE
  // Only the core running a command fetches or reports, so the requests of
  // the four cores are merged by OR.
  reg [     CORE_W-1:0] fetch_core;
  reg [LINE_ADDR_W-1:0] fetch_addr;
  reg [     CORE_W-1:0] done_core;
  reg [           31:0] done_data0;
  reg [           31:0] done_data1;

  wire                  fetch_any = |core_fetch_valid;
  wire                  done_any = |core_done_valid;
  wire                  done_exception = |(core_done_valid & core_done_exception);

  integer i;
  always @* begin
    fetch_core = {CORE_W{1'b0}};
    fetch_addr = {LINE_ADDR_W{1'b0}};
    done_core  = {CORE_W{1'b0}};
    done_data0 = 32'd0;
    done_data1 = 32'd0;
    for (i = 0; i < CORES; i = i + 1) begin
      if (core_fetch_valid[i]) begin
        fetch_core = fetch_core | i[CORE_W-1:0];
        fetch_addr = fetch_addr | core_fetch_addr[i*LINE_ADDR_W+:LINE_ADDR_W];
      end
      if (core_done_valid[i]) begin
        done_core  = done_core | i[CORE_W-1:0];
        done_data0 = done_data0 | core_done_data0[i*32+:32];
        done_data1 = done_data1 | core_done_data1[i*32+:32];
      end
    end
  end

  // OUTBOUND REGISTERS
  reg [      CORES-1:0] halted_reg;
  reg [      CORES-1:0] running_reg;
  reg [      CORES-1:0] stopped_reg;
  reg [      CORES-1:0] resume_ack_reg;
  reg                   fetch_valid_reg;
  reg [     CORE_W-1:0] fetch_core_reg;
  reg [LINE_ADDR_W-1:0] fetch_addr_reg;
  reg                   done_valid_reg;
  reg [     CORE_W-1:0] done_core_reg;
  reg                   done_exception_reg;
  reg [           31:0] done_data0_reg;
  reg [           31:0] done_data1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      halted_reg         <= {CORES{1'b0}};
      running_reg        <= {CORES{1'b0}};
      stopped_reg        <= {CORES{1'b0}};
      resume_ack_reg     <= {CORES{1'b0}};
      fetch_valid_reg    <= 1'b0;
      fetch_core_reg     <= {CORE_W{1'b0}};
      done_valid_reg     <= 1'b0;
      done_core_reg      <= {CORE_W{1'b0}};
      done_exception_reg <= 1'b0;
    end else begin
      halted_reg      <= core_halted;
      running_reg     <= core_running;
      stopped_reg     <= core_stopped;
      resume_ack_reg  <= core_resume_ack;
      fetch_valid_reg <= fetch_any;
      done_valid_reg  <= done_any;
      if (fetch_any) begin
        fetch_core_reg <= fetch_core;
      end
      if (done_any) begin
        done_core_reg      <= done_core;
        done_exception_reg <= done_exception;
      end
    end
  end

  always @(posedge clk) begin
    if (fetch_any) begin
      fetch_addr_reg <= fetch_addr;
    end
    if (done_any) begin
      done_data0_reg <= done_data0;
      done_data1_reg <= done_data1;
    end
  end

  assign m_dbg_halted         = halted_reg;
  assign m_dbg_running        = running_reg;
  assign m_dbg_stopped        = stopped_reg;
  assign m_dbg_resume_ack     = resume_ack_reg;
  assign m_dbg_fetch_valid    = fetch_valid_reg;
  assign m_dbg_fetch_core     = fetch_core_reg;
  assign m_dbg_fetch_addr     = fetch_addr_reg;
  assign m_dbg_done_valid     = done_valid_reg;
  assign m_dbg_done_core      = done_core_reg;
  assign m_dbg_done_exception = done_exception_reg;
  assign m_dbg_done_data0     = done_data0_reg;
  assign m_dbg_done_data1     = done_data1_reg;

endmodule
