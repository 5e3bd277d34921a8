// Formal environment of tri_dbg: one abstract command in flight, and busy falls exactly once per command.
`include "tri_defs.vh"

module dbg_cmd_env (
    input logic                        clk,
    input logic                        rst_n,
    input logic [`TRI_NUM_TILES-1:0]   m_dbg_cmd_start,
    input logic [`TRI_NUM_TILES-1:0]   m_dbg_cmd_abort,
    input logic [                1:0]  m_dbg_cmd_core,
    input logic [`TRI_NUM_TILES-1:0]   s_dbg_done_valid,
    input logic [`TRI_NUM_TILES*2-1:0] s_dbg_done_core,
    input logic                        accept,
    input logic                        autoexec,
    input logic                        finish,
    input logic                        cancel,
    input logic                        stop_request,
    input logic                        busy_reg,
    input logic                        launch_reg,
    input logic                        running_reg,
    input logic [                3:0]  hart_reg,
    input logic [`TRI_NUM_TILES-1:0]   start_reg,
    input logic [                1:0]  core_reg
);

  localparam int Tiles = `TRI_NUM_TILES;

  // RESET FIRST
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb begin
    if (init_reg) assume (!rst_n);
  end

  // REFERENCE
  // A command is open from its acceptance to its end: the program's end reported by its
  // hart, the hart stopped by a debug reset, or a cancel before the start went out.
  wire [1:0] tile = hart_reg[3:2];
  wire [1:0] core = hart_reg[1:0];
  wire       command_end = finish || cancel;

  logic [1:0] open_count_reg;
  logic       started_reg;
  logic       program_reg;
  logic       done_arrived_reg;
  logic [1:0] reported_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_count_reg   <= 2'd0;
      started_reg      <= 1'b0;
      program_reg      <= 1'b0;
      done_arrived_reg <= 1'b0;
      reported_reg     <= 2'd0;
    end else begin
      open_count_reg <= open_count_reg + 2'(accept) - 2'(command_end);
      if (accept) started_reg <= 1'b0;
      else if (m_dbg_cmd_start != '0) started_reg <= 1'b1;
      if (command_end) program_reg <= 1'b0;
      else if (m_dbg_cmd_start != '0) program_reg <= 1'b1;
      done_arrived_reg <= s_dbg_done_valid[tile] && (s_dbg_done_core[tile*2+:2] == core);
      if (finish && program_reg && done_arrived_reg && reported_reg != 2'd3) begin
        reported_reg <= reported_reg + 2'd1;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (!init_reg && rst_n) begin
      // one command in flight
      assert (open_count_reg <= 2'd1);
      assert (!accept || !busy_reg);
      // busy covers exactly the open command, so it rises at acceptance and falls once, at the end
      assert (busy_reg == (open_count_reg == 2'd1));
      assert (!command_end || busy_reg);
      assert (!(accept && command_end));
      // the start goes out once, to the command's hart
      assert (m_dbg_cmd_start == '0 || (busy_reg && !started_reg &&
              m_dbg_cmd_start == (Tiles'(1) << tile) && m_dbg_cmd_core == core));
      assert (m_dbg_cmd_abort == '0 || (program_reg &&
              m_dbg_cmd_abort == (Tiles'(1) << tile) && m_dbg_cmd_core == core));
      // the hart's report ends the command
      assert (!(program_reg && running_reg && done_arrived_reg) || finish);
    end
  end

  // INDUCTION INVARIANTS
  always_comb begin
    if (!init_reg && rst_n) begin
      assert (!launch_reg || (busy_reg && !running_reg && !started_reg && !program_reg &&
              start_reg == '0));
      assert (!running_reg || (busy_reg && core_reg == core));
      assert (!running_reg || started_reg || start_reg != '0);
      assert (start_reg == '0 || (running_reg && !started_reg));
      assert (program_reg == (running_reg && start_reg == '0));
      assert (!program_reg || started_reg);
      assert (!(busy_reg && !launch_reg && !running_reg));
    end
  end

  // COVERS
  always_comb begin
    if (!init_reg && rst_n) begin
      cover (finish && program_reg && done_arrived_reg && !stop_request);
      cover (reported_reg == 2'd2);
      cover (m_dbg_cmd_abort != '0);
      cover (cancel && stop_request);
      cover (finish && stop_request);
      cover (accept && autoexec);
    end
  end

endmodule

bind tri_dbg dbg_cmd_env u_dbg_cmd_env (
    .clk             (clk),
    .rst_n           (rst_n),
    .m_dbg_cmd_start (m_dbg_cmd_start),
    .m_dbg_cmd_abort (m_dbg_cmd_abort),
    .m_dbg_cmd_core  (m_dbg_cmd_core),
    .s_dbg_done_valid(s_dbg_done_valid),
    .s_dbg_done_core (s_dbg_done_core),
    .accept          (u_cmd.accept),
    .autoexec        (u_cmd.autoexec),
    .finish          (u_cmd.finish),
    .cancel          (u_cmd.cancel),
    .stop_request    (stop_request),
    .busy_reg        (u_cmd.busy_reg),
    .launch_reg      (u_cmd.launch_reg),
    .running_reg     (u_cmd.running_reg),
    .hart_reg        (u_cmd.hart_reg),
    .start_reg       (u_cmd.start_reg),
    .core_reg        (u_cmd.core_reg)
);
