// Abstract commands of the debug module: one in flight, and busy falls exactly once per command.
`include "tri_defs.vh"

module tri_dbg_props (
    input logic                        clk,
    input logic                        rst_n,
    input logic [  `TRI_NUM_TILES-1:0] m_dbg_cmd_start,
    input logic [  `TRI_NUM_TILES-1:0] m_dbg_cmd_abort,
    input logic [                 1:0] m_dbg_cmd_core,
    input logic [  `TRI_NUM_TILES-1:0] s_dbg_done_valid,
    input logic [`TRI_NUM_TILES*2-1:0] s_dbg_done_core,
    input logic                        accept,
    input logic                        finish,
    input logic                        cancel,
    input logic                        busy,
    input logic                        running,
    input logic [                 3:0] hart
);

  localparam int Tiles = `TRI_NUM_TILES;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire [1:0] tile = hart[3:2];
  wire [1:0] core = hart[1:0];
  wire       command_end = finish || cancel;

  // COMMAND REFERENCE
  // A command is open from its acceptance to its end, and its program from the start on the
  // link to that end.
  logic open_reg;
  logic started_reg;
  logic program_reg;
  logic done_arrived_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg         <= 1'b0;
      started_reg      <= 1'b0;
      program_reg      <= 1'b0;
      done_arrived_reg <= 1'b0;
    end else begin
      if (accept) open_reg <= 1'b1;
      else if (command_end) open_reg <= 1'b0;
      if (accept) started_reg <= 1'b0;
      else if (m_dbg_cmd_start != '0) started_reg <= 1'b1;
      if (command_end) program_reg <= 1'b0;
      else if (m_dbg_cmd_start != '0) program_reg <= 1'b1;
      done_arrived_reg <= s_dbg_done_valid[tile] && (s_dbg_done_core[tile*2+:2] == core);
    end
  end

  // ONE COMMAND IN FLIGHT
  a_accept_closed :
  assert property (accept |-> !open_reg && !busy);

  a_busy_open :
  assert property (busy == open_reg);

  a_end_open :
  assert property (command_end |-> open_reg && !accept);

  // BUSY FALLS ONCE, AT THE END
  a_busy_rise :
  assert property ($rose(busy) |-> $past(accept));

  a_busy_fall :
  assert property ($fell(busy) |-> $past(command_end));

  a_report_ends :
  assert property (program_reg && running && done_arrived_reg |-> finish ##1 !busy);

  // LINK
  a_start_once :
  assert property (m_dbg_cmd_start != '0 |-> busy && !started_reg &&
                   m_dbg_cmd_start == (Tiles'(1) << tile) && m_dbg_cmd_core == core);

  a_abort_program :
  assert property (m_dbg_cmd_abort != '0 |-> program_reg &&
                   m_dbg_cmd_abort == (Tiles'(1) << tile) && m_dbg_cmd_core == core);

endmodule

bind tri_dbg tri_dbg_props u_tri_dbg_props (
    .clk             (clk),
    .rst_n           (rst_n),
    .m_dbg_cmd_start (m_dbg_cmd_start),
    .m_dbg_cmd_abort (m_dbg_cmd_abort),
    .m_dbg_cmd_core  (m_dbg_cmd_core),
    .s_dbg_done_valid(s_dbg_done_valid),
    .s_dbg_done_core (s_dbg_done_core),
    .accept          (u_cmd.accept),
    .finish          (u_cmd.finish),
    .cancel          (u_cmd.cancel),
    .busy            (u_cmd.busy_reg),
    .running         (u_cmd.running_reg),
    .hart            (u_cmd.hart_reg)
);
