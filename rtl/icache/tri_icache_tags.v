// Tags, valid bits and tree pseudo-LRU of the instruction cache.
`include "tri_defs.vh"

module tri_icache_tags #(
    parameter SET_W = 6,
    parameter TAG_W = 21,
    parameter WAY_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    // demand lookup
    input  wire [SET_W-1:0] lookup_set,
    input  wire [TAG_W-1:0] lookup_tag,
    output wire             lookup_hit,
    output wire [WAY_W-1:0] lookup_way,
    input  wire             touch_valid,
    // next-line probe
    input  wire [SET_W-1:0] probe_set,
    input  wire [TAG_W-1:0] probe_tag,
    output wire             probe_hit,
    // victim capture, one cycle ahead of the install
    input  wire             victim_capture,
    input  wire [SET_W-1:0] victim_set,
    // install
    input  wire             install_valid,
    input  wire [SET_W-1:0] install_set,
    input  wire [TAG_W-1:0] install_tag,
    output wire [WAY_W-1:0] install_way,
    // invalidate all
    input  wire             flush
);

  localparam WAYS = 1 << WAY_W;
  localparam SETS = 1 << SET_W;
  localparam LINES = SETS * WAYS;
  localparam PLRU_W = WAYS - 1;

  // STATE
  // Tags are held per way, so no inferred array exceeds the flow's memory limit.
  reg  [      LINES-1:0] valid_reg;
  reg  [      LINES-1:0] valid_next;
  reg  [SETS*PLRU_W-1:0] plru_reg;  // one tree per set
  reg  [SETS*PLRU_W-1:0] plru_next;
  reg                    touch_pending_reg;  // hit of the last cycle, applied in this one
  reg  [      SET_W-1:0] touch_set_reg;
  reg  [      WAY_W-1:0] touch_way_reg;
  reg  [       WAYS-1:0] victim_valid_reg;  // valid bits of the fill set
  reg  [     PLRU_W-1:0] victim_plru_reg;  // pseudo-LRU bits of the fill set
  reg                    victim_touch_reg;  // hit to the fill set in the capture cycle
  reg  [      WAY_W-1:0] victim_touch_way_reg;

  // TAG COMPARE
  wire [       WAYS-1:0] lookup_match;
  wire [       WAYS-1:0] probe_match;
  wire [       WAYS-1:0] victim_set_valid;

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      localparam [WAY_W-1:0] WAY_INDEX = way;

      reg [TAG_W-1:0] tag_reg[0:SETS-1];

      assign lookup_match[way] = valid_reg[{lookup_set, WAY_INDEX}] &
          (tag_reg[lookup_set] == lookup_tag);
      assign probe_match[way] = valid_reg[{probe_set, WAY_INDEX}] &
          (tag_reg[probe_set] == probe_tag);
      assign victim_set_valid[way] = valid_reg[{victim_set, WAY_INDEX}];

      always @(posedge clk) begin
        if (install_valid && (install_way == WAY_INDEX)) begin
          tag_reg[install_set] <= install_tag;
        end
      end
    end
  endgenerate

  assign lookup_hit = |lookup_match;
  assign lookup_way = {lookup_match[3] | lookup_match[2], lookup_match[3] | lookup_match[1]};
  assign probe_hit  = |probe_match;

  // REPLACEMENT
  // Bit 0 picks the half holding the victim, bits 1 and 2 the way inside
  // the left and right half.
  function [PLRU_W-1:0] plru_touch;
    input [PLRU_W-1:0] bits;
    input [WAY_W-1:0] used_way;
    begin
      plru_touch    = bits;
      plru_touch[0] = ~used_way[1];
      if (used_way[1]) begin
        plru_touch[2] = ~used_way[0];
      end else begin
        plru_touch[1] = ~used_way[0];
      end
    end
  endfunction

  // DEFERRED TOUCH
  // A hit is registered and marks its way in the next cycle, so the lookup
  // ends at the touch registers instead of the pseudo-LRU array. Only the
  // victim choice reads the bits, and it takes the pending touch into account.
  always @(posedge clk) begin
    if (!rst_n) begin
      touch_pending_reg <= 1'b0;
      touch_set_reg     <= {SET_W{1'b0}};
      touch_way_reg     <= {WAY_W{1'b0}};
    end else begin
      touch_pending_reg <= touch_valid;
      touch_set_reg     <= lookup_set;
      touch_way_reg     <= lookup_way;
    end
  end

  wire [PLRU_W-1:0] touched_plru = plru_touch(
      plru_reg[touch_set_reg*PLRU_W+:PLRU_W], touch_way_reg
  );

  // VICTIM CAPTURE
  // The set state is copied in the cycle of the last refill beat, and the
  // install in the next cycle chooses its way from the copy. The copy takes
  // the pending touch and a hit of that cycle into account, and a flush
  // clears its valid bits. No lookup is made in the install cycle and no
  // other install can fall in the capture cycle, so the copy equals the set
  // state at the install.
  wire [PLRU_W-1:0] victim_set_plru = (touch_pending_reg && (touch_set_reg == victim_set)) ?
      touched_plru : plru_reg[victim_set*PLRU_W+:PLRU_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      victim_valid_reg     <= {WAYS{1'b0}};
      victim_plru_reg      <= {PLRU_W{1'b0}};
      victim_touch_reg     <= 1'b0;
      victim_touch_way_reg <= {WAY_W{1'b0}};
    end else if (victim_capture) begin
      victim_valid_reg     <= flush ? {WAYS{1'b0}} : victim_set_valid;
      victim_plru_reg      <= victim_set_plru;
      victim_touch_reg     <= touch_valid & (lookup_set == victim_set);
      victim_touch_way_reg <= lookup_way;
    end
  end

  wire [PLRU_W-1:0] fill_plru = victim_touch_reg ? plru_touch(
      victim_plru_reg, victim_touch_way_reg
  ) : victim_plru_reg;
  wire [WAY_W-1:0] plru_victim = fill_plru[0] ? {1'b1, fill_plru[2]} : {1'b0, fill_plru[1]};

  assign install_way = !victim_valid_reg[0] ? 2'd0 :
                       !victim_valid_reg[1] ? 2'd1 :
                       !victim_valid_reg[2] ? 2'd2 :
                       !victim_valid_reg[3] ? 2'd3 : plru_victim;

  // UPDATE
  // The install comes after the pending touch, which is the hit of the
  // capture cycle when both name the fill set.
  wire [PLRU_W-1:0] install_plru_used = plru_touch(fill_plru, install_way);

  always @* begin
    valid_next = valid_reg;
    plru_next  = plru_reg;

    if (touch_pending_reg) begin
      plru_next[touch_set_reg*PLRU_W+:PLRU_W] = touched_plru;
    end

    if (install_valid) begin
      valid_next[{install_set, install_way}] = 1'b1;
      plru_next[install_set*PLRU_W+:PLRU_W]  = install_plru_used;
    end

    // A flush in the install cycle wins, so the filled line stays invalid.
    if (flush) begin
      valid_next = {LINES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LINES{1'b0}};
      plru_reg  <= {SETS * PLRU_W{1'b0}};
    end else begin
      valid_reg <= valid_next;
      plru_reg  <= plru_next;
    end
  end

endmodule
