`include "tri_defs.vh"

module tri_tile_dbg_checker (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           s_dbg_hart_reset,
    input logic                           s_dbg_cache_inval,
    input logic                           s_dbg_cmd_start,
    input logic [                    1:0] s_dbg_cmd_core,
    input logic                           s_dbg_fetch_valid,
    input logic [                    1:0] s_dbg_fetch_core,
    input logic                           core_rst_n,
    input logic                           cache_inval,
    input logic [`TRI_CORES_PER_TILE-1:0] core_cmd_start,
    input logic [`TRI_CORES_PER_TILE-1:0] core_fetch_rsp_valid,
    input logic [`TRI_CORES_PER_TILE-1:0] core_running,
    input logic [`TRI_CORES_PER_TILE-1:0] core_fetch_valid,
    input logic [`TRI_CORES_PER_TILE-1:0] core_done_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // MERGE BY OR
  // The fetch and done merge holds only while one core of the tile runs a
  // program at a time.
  a_one_fetch :
  assert property ($onehot0(core_fetch_valid))
  else $error("tri_tile_dbg: fetches of two cores in one cycle");

  a_one_done :
  assert property ($onehot0(core_done_valid))
  else $error("tri_tile_dbg: program ends of two cores in one cycle");

  a_one_running :
  assert property ($onehot0(core_running))
  else $error("tri_tile_dbg: two cores of the tile run a program");

  // ONE REGISTER TOWARD THE CORES
  a_start_routed :
  assert property (s_dbg_cmd_start |=> core_cmd_start == (1 << $past(s_dbg_cmd_core)))
  else $error("tri_tile_dbg: command start not routed to its core");

  a_fetch_answer_routed :
  assert property (s_dbg_fetch_valid |=> core_fetch_rsp_valid == (1 << $past(s_dbg_fetch_core)))
  else $error("tri_tile_dbg: fetch answer not routed to its core");

  a_no_stray_answer :
  assert property (!s_dbg_fetch_valid |=> core_fetch_rsp_valid == '0)
  else $error("tri_tile_dbg: fetch answer without a link answer");

  a_hart_reset :
  assert property (s_dbg_hart_reset |=> !core_rst_n)
  else $error("tri_tile_dbg: core out of reset during the debug reset");

  a_cache_inval :
  assert property (s_dbg_cache_inval |=> cache_inval)
  else $error("tri_tile_dbg: invalidation not passed to the tile cache");

endmodule

bind tri_tile_dbg tri_tile_dbg_checker u_tri_tile_dbg_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_dbg_hart_reset    (s_dbg_hart_reset),
    .s_dbg_cache_inval   (s_dbg_cache_inval),
    .s_dbg_cmd_start     (s_dbg_cmd_start),
    .s_dbg_cmd_core      (s_dbg_cmd_core),
    .s_dbg_fetch_valid   (s_dbg_fetch_valid),
    .s_dbg_fetch_core    (s_dbg_fetch_core),
    .core_rst_n          (core_rst_n),
    .cache_inval         (cache_inval),
    .core_cmd_start      (core_cmd_start),
    .core_fetch_rsp_valid(core_fetch_rsp_valid),
    .core_running        (core_running),
    .core_fetch_valid    (core_fetch_valid),
    .core_done_valid     (core_done_valid)
);

// DEBUG RESET ENTRY
// The cores of a tile enter the debug reset only once every one has reported stopped, and no
// response reaches a core, its vector unit or its load-store unit while they are held.
module tri_tile_reset_checker (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               core_rst_n,
    input logic [                    `TRI_CORES_PER_TILE-1:0] dbg_stopped,
    input logic [                    `TRI_CORES_PER_TILE-1:0] fetch_rsp_valid,
    input logic [                    `TRI_CORES_PER_TILE-1:0] dbg_fetch_rsp_valid,
    input logic [                  `TRI_CORES_PER_TILE*2-1:0] data_rsp_valid,
    input logic [`TRI_CORES_PER_TILE*`TRI_VLSU_RSP_LANES-1:0] vlsu_rsp_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ENTRY AND HOLD
  a_reset_after_stopped :
  assert property ($fell(core_rst_n) |-> $past(&dbg_stopped))
  else $error("tri_tile: debug reset entered before every core reported stopped");

  a_no_response_in_reset :
  assert property (!core_rst_n |-> fetch_rsp_valid == '0 && dbg_fetch_rsp_valid == '0 &&
                   data_rsp_valid == '0 && vlsu_rsp_valid == '0)
  else $error("tri_tile: response to a core held in the debug reset");

endmodule

bind tri_tile tri_tile_reset_checker u_tri_tile_reset_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .core_rst_n         (core_rst_n),
    .dbg_stopped        (dbg_stopped),
    .fetch_rsp_valid    (fetch_rsp_valid),
    .dbg_fetch_rsp_valid(dbg_fetch_rsp_valid),
    .data_rsp_valid     (data_rsp_valid),
    .vlsu_rsp_valid     (vlsu_rsp_valid)
);
