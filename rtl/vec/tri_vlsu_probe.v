// Overlap probe of a scalar word against the accesses in flight and the held indexed accesses.
`include "tri_vec_defs.vh"

module tri_vlsu_probe (
    input  wire                         clk,
    input  wire                         rst_n,
    // indexed access in the sequencer
    input  wire                         front_hold,
    input  wire                         front_store,
    input  wire [                 31:0] front_base,
    input  wire [`TRI_VLSU_GROUP_W-1:0] front_index_copy,
    input  wire [                  3:0] front_index_regs,
    input  wire [                  1:0] front_index_eew_log,
    input  wire [                  1:0] front_eew_log,
    input  wire [                  2:0] front_fields,
    input  wire [    `TRI_VEC_VL_W-1:0] front_vstart,
    input  wire [    `TRI_VEC_VL_W-1:0] front_evl,
    input  wire                         front_masked,
    input  wire [        `TRI_VLEN-1:0] front_mask,
    // indexed access checked but not yet started
    input  wire                         next_hold,
    input  wire                         next_store,
    input  wire [                 31:0] next_base,
    input  wire [`TRI_VLSU_GROUP_W-1:0] next_index_copy,
    input  wire [                  3:0] next_index_regs,
    input  wire [                  1:0] next_index_eew_log,
    input  wire [                  1:0] next_eew_log,
    input  wire [                  2:0] next_fields,
    input  wire [    `TRI_VEC_VL_W-1:0] next_vstart,
    input  wire [    `TRI_VEC_VL_W-1:0] next_evl,
    input  wire                         next_masked,
    input  wire [        `TRI_VLEN-1:0] next_mask,
    // an instruction finishes
    input  wire                         finishing,
    // requests in flight that match the probe word
    input  wire                         flight_hit,
    output wire                         busy,
    // probe from the core
    input  wire                         s_probe_valid,
    input  wire [                 29:0] s_probe_word,
    input  wire                         s_probe_store,
    output wire                         m_probe_done,
    output wire                         m_probe_hit
);

  // STATES
  localparam [1:0] StateIdle = 2'd0;
  localparam [1:0] StateScan = 2'd1;
  localparam [1:0] StateRest = 2'd2;

  reg  [1:0] state_reg;
  reg  [2:0] count_reg;
  reg        front_scan_reg;
  reg        next_scan_reg;
  reg        hit_reg;
  reg        flight_reg;
  reg        done_reg;

  // SLICE COMPARES
  wire       front_slice_hit;
  wire       next_slice_hit;

  tri_vlsu_probe_slice u_front (
      .clk          (clk),
      .load         (state_reg == StateIdle),
      .probe_word   (s_probe_word),
      .count        (count_reg),
      .base         (front_base),
      .index_copy   (front_index_copy),
      .index_eew_log(front_index_eew_log),
      .eew_log      (front_eew_log),
      .fields       (front_fields),
      .vstart       (front_vstart),
      .evl          (front_evl),
      .masked       (front_masked),
      .mask         (front_mask),
      .hit          (front_slice_hit)
  );

  tri_vlsu_probe_slice u_next (
      .clk          (clk),
      .load         (state_reg == StateIdle),
      .probe_word   (s_probe_word),
      .count        (count_reg),
      .base         (next_base),
      .index_copy   (next_index_copy),
      .index_eew_log(next_index_eew_log),
      .eew_log      (next_eew_log),
      .fields       (next_fields),
      .vstart       (next_vstart),
      .evl          (next_evl),
      .masked       (next_masked),
      .mask         (next_mask),
      .hit          (next_slice_hit)
  );

  wire front_relevant = front_hold && (s_probe_store || front_store);
  wire next_relevant = next_hold && (s_probe_store || next_store);
  wire [3:0] count_after = {1'b0, count_reg} + 4'd1;
  wire front_left = front_scan_reg && (count_after < front_index_regs);
  wire next_left = next_scan_reg && (count_after < next_index_regs);
  wire slice_hit = (front_scan_reg && front_slice_hit) || (next_scan_reg && next_slice_hit);
  wire hold_lost = (front_scan_reg && !front_hold) || (next_scan_reg && !next_hold);

  // SCAN
  // One index register of each held access is compared per cycle. The rest state skips one
  // cycle after an answer, while the core drops the request it has just had answered. A scan
  // stops without an answer when the probe is withdrawn, a held access leaves or an access
  // finishes, because done releases the waiting access, and a probe still held after that is
  // scanned again from the idle state. For the same reason no probe is taken or answered in
  // the cycle the unit reports done.
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= StateIdle;
      count_reg      <= 3'd0;
      front_scan_reg <= 1'b0;
      next_scan_reg  <= 1'b0;
      hit_reg        <= 1'b0;
      flight_reg     <= 1'b0;
      done_reg       <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (state_reg)
        StateIdle: begin
          count_reg      <= 3'd0;
          front_scan_reg <= front_relevant;
          next_scan_reg  <= next_relevant;
          flight_reg     <= flight_hit;
          if (s_probe_valid && !finishing) begin
            if (front_relevant || next_relevant) begin
              state_reg <= StateScan;
            end else begin
              state_reg <= StateRest;
              done_reg  <= 1'b1;
              hit_reg   <= flight_hit;
            end
          end
        end
        StateScan: begin
          count_reg <= count_reg + 3'd1;
          if (!s_probe_valid || hold_lost || finishing) begin
            state_reg <= StateIdle;
          end else if (slice_hit || !(front_left || next_left)) begin
            state_reg <= StateRest;
            done_reg  <= 1'b1;
            hit_reg   <= slice_hit || flight_reg;
          end
        end
        default: begin
          state_reg <= StateIdle;
        end
      endcase
    end
  end

  assign busy         = (state_reg != StateIdle);
  assign m_probe_done = done_reg;
  assign m_probe_hit  = hit_reg;

endmodule
