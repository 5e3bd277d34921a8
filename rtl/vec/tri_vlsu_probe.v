// Overlap probe of a scalar word against the accesses in flight and the held indexed accesses.
`include "tri_vec_defs.vh"

module tri_vlsu_probe (
    input  wire                         clk,
    input  wire                         rst_n,
    // indexed access in the sequencer, and its copies complete
    input  wire                         front_hold,
    input  wire                         front_ready,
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
    // indexed accesses not yet started, by slot, and the one whose copies are loaded
    input  wire [                  3:0] waiting_hold,
    input  wire [                  3:0] waiting_store,
    input  wire                         copies_valid,
    input  wire [ `TRI_VLSU_SLOT_W-1:0] copies_slot,
    input  wire                         copies_ready,
    output wire                         reload,
    output wire [ `TRI_VLSU_SLOT_W-1:0] target_slot,
    input  wire [                 31:0] target_base,
    input  wire [`TRI_VLSU_GROUP_W-1:0] target_index_copy,
    input  wire [                  3:0] target_index_regs,
    input  wire [                  1:0] target_index_eew_log,
    input  wire [                  1:0] target_eew_log,
    input  wire [                  2:0] target_fields,
    input  wire [    `TRI_VEC_VL_W-1:0] target_vstart,
    input  wire [    `TRI_VEC_VL_W-1:0] target_evl,
    input  wire                         target_masked,
    input  wire [        `TRI_VLEN-1:0] target_mask,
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

  localparam integer SlotW = `TRI_VLSU_SLOT_W;

  // STATES
  localparam [2:0] StateIdle = 3'd0;
  localparam [2:0] StateFront = 3'd1;
  localparam [2:0] StatePick = 3'd2;
  localparam [2:0] StateLoad = 3'd3;
  localparam [2:0] StateScan = 3'd4;
  localparam [2:0] StateRest = 3'd5;

  reg [      2:0] state_reg;
  reg [      2:0] count_reg;
  reg [      3:0] left_reg;
  reg [SlotW-1:0] target_reg;
  reg             hit_reg;
  reg             flight_reg;
  reg             done_reg;

  // SLICE COMPARES
  wire            front_slice_hit;
  wire            target_slice_hit;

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

  tri_vlsu_probe_slice u_target (
      .clk          (clk),
      .load         (state_reg == StateLoad),
      .probe_word   (s_probe_word),
      .count        (count_reg),
      .base         (target_base),
      .index_copy   (target_index_copy),
      .index_eew_log(target_index_eew_log),
      .eew_log      (target_eew_log),
      .fields       (target_fields),
      .vstart       (target_vstart),
      .evl          (target_evl),
      .masked       (target_masked),
      .mask         (target_mask),
      .hit          (target_slice_hit)
  );

  // The waiting instruction whose registers the check copies hold is scanned first, then the
  // lowest slot still to scan, which saves one load of the copies.
  reg [SlotW-1:0] pick;
  integer         s;

  always @(*) begin
    pick = {SlotW{1'b0}};
    for (s = 3; s >= 0; s = s - 1) begin
      if (left_reg[s]) begin
        pick = s[SlotW-1:0];
      end
    end
    if (copies_valid && left_reg[copies_slot]) begin
      pick = copies_slot;
    end
  end

  wire front_relevant = front_hold && (s_probe_store || front_store);
  wire [3:0] waiting_relevant = waiting_hold & (s_probe_store ? 4'b1111 : waiting_store);
  wire [3:0] count_after = {1'b0, count_reg} + 4'd1;
  wire front_last = (count_after >= front_index_regs);
  wire target_last = (count_after >= target_index_regs);
  wire target_owned = copies_valid && (copies_slot == target_reg);
  wire target_loaded = target_owned && copies_ready;

  // SCAN
  // The instruction in the sequencer is scanned first from its own copies, one index register
  // per cycle, once they are complete. Each indexed access still waiting is then scanned from
  // the check copies, which are loaded again with its mask and index registers unless they
  // already hold them. The rest state skips one cycle after an answer, while the core drops
  // the request it has just had answered. A scan stops without an answer when the probe is
  // withdrawn, the scanned instruction leaves or an instruction finishes, because done
  // releases the waiting access, and a probe still held after that is scanned again from the
  // idle state. For the same reason no probe is taken or answered in the cycle the unit
  // reports done.
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= StateIdle;
      count_reg  <= 3'd0;
      left_reg   <= 4'd0;
      target_reg <= {SlotW{1'b0}};
      hit_reg    <= 1'b0;
      flight_reg <= 1'b0;
      done_reg   <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      if (state_reg != StateIdle && state_reg != StateRest && (!s_probe_valid || finishing)) begin
        state_reg <= StateIdle;
      end else begin
        case (state_reg)
          StateIdle: begin
            count_reg  <= 3'd0;
            left_reg   <= waiting_relevant;
            flight_reg <= flight_hit;
            if (s_probe_valid && !finishing) begin
              if (front_relevant && !front_ready) begin
                state_reg <= StateIdle;
              end else if (front_relevant) begin
                state_reg <= StateFront;
              end else if (waiting_relevant != 4'd0) begin
                state_reg <= StatePick;
              end else begin
                state_reg <= StateRest;
                done_reg  <= 1'b1;
                hit_reg   <= flight_hit;
              end
            end
          end
          StateFront: begin
            count_reg <= count_reg + 3'd1;
            if (!front_hold) begin
              state_reg <= StateIdle;
            end else if (front_slice_hit) begin
              state_reg <= StateRest;
              done_reg  <= 1'b1;
              hit_reg   <= 1'b1;
            end else if (front_last) begin
              state_reg <= StatePick;
            end
          end
          StatePick: begin
            count_reg  <= 3'd0;
            target_reg <= pick;
            if (left_reg == 4'd0) begin
              state_reg <= StateRest;
              done_reg  <= 1'b1;
              hit_reg   <= flight_reg;
            end else begin
              state_reg <= StateLoad;
            end
          end
          StateLoad: begin
            if (!waiting_hold[target_reg]) begin
              state_reg <= StateIdle;
            end else if (target_loaded) begin
              state_reg <= StateScan;
            end
          end
          StateScan: begin
            count_reg <= count_reg + 3'd1;
            if (!waiting_hold[target_reg]) begin
              state_reg <= StateIdle;
            end else if (target_slice_hit) begin
              state_reg <= StateRest;
              done_reg  <= 1'b1;
              hit_reg   <= 1'b1;
            end else if (target_last) begin
              state_reg <= StatePick;
              left_reg[target_reg] <= 1'b0;
            end
          end
          default: begin
            state_reg <= StateIdle;
          end
        endcase
      end
    end
  end

  // The unit loads the check copies for the target when they hold another instruction, once
  // the check walker has finished with them.
  assign reload       = (state_reg == StateLoad) && waiting_hold[target_reg] && ~target_owned;
  assign target_slot  = target_reg;
  assign busy         = (state_reg != StateIdle);
  assign m_probe_done = done_reg;
  assign m_probe_hit  = hit_reg;

endmodule
