// Formal environment of tri_core: a halted hart with no program running issues no request.
`include "tri_defs.vh"

module dbg_halt_env (
    input logic clk,
    input logic rst_n,
    input logic dbg_halted,
    input logic dbg_running,
    input logic dbg_stopped,
    input logic dbg_done_valid,
    input logic dbg_fetch_valid,
    input logic m_fetch_req_valid,
    input logic m_data_req_valid,
    input logic m_vec_req_valid,
    input logic [1:0] slot_busy,
    input logic fetch_idle,
    input logic vmem_empty
);

  // RESET FIRST
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb begin
    if (init_reg) assume (!rst_n);
  end

  wire halted_idle = dbg_halted && !dbg_running;
  wire no_request = !m_data_req_valid && !m_vec_req_valid && !m_fetch_req_valid && !dbg_fetch_valid;

  logic stopped_reg;

  always_ff @(posedge clk) stopped_reg <= rst_n && dbg_stopped;

  // PROPERTIES
  // Debug mode never fetches through the tile cache, and a halted hart without a program
  // issues nothing at all and has nothing outstanding.
  always_comb begin
    if (!init_reg && rst_n) begin
      assert (!dbg_halted || !m_fetch_req_valid);
      assert (!halted_idle || (!m_data_req_valid && !m_vec_req_valid && !dbg_fetch_valid));
      assert (!halted_idle || (slot_busy == 2'b00 && fetch_idle && vmem_empty));
    end
  end

  // STOPPED REPORT
  // The core reports stopped only with nothing outstanding, and keeps the report until its reset.
  always_comb begin
    if (!init_reg && rst_n) begin
      assert (!dbg_stopped || (no_request && slot_busy == 2'b00 && fetch_idle && vmem_empty));
      assert (!stopped_reg || dbg_stopped);
    end
  end

  // COVERS
  logic returned_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) returned_reg <= 1'b0;
    else if (dbg_done_valid) returned_reg <= 1'b1;
  end

  always_comb begin
    if (!init_reg && rst_n) begin
      cover (halted_idle);
      cover (dbg_running && dbg_fetch_valid);
      cover (dbg_running && m_data_req_valid);
      cover (returned_reg && halted_idle);
      cover (dbg_stopped);
    end
  end

endmodule

bind tri_core dbg_halt_env u_dbg_halt_env (
    .clk              (clk),
    .rst_n            (rst_n),
    .dbg_halted       (dbg_halted),
    .dbg_running      (dbg_running),
    .dbg_stopped      (dbg_stopped),
    .dbg_done_valid   (dbg_done_valid),
    .dbg_fetch_valid  (dbg_fetch_valid),
    .m_fetch_req_valid(m_fetch_req_valid),
    .m_data_req_valid (m_data_req_valid),
    .m_vec_req_valid  (m_vec_req_valid),
    .slot_busy        (slot_busy),
    .fetch_idle       (fetch_idle),
    .vmem_empty       (vmem_empty)
);
