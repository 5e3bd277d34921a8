// Per-bank arbiter: scalar round-robin by core with turn completion, bulk round-robin with aging.
`include "tri_defs.vh"

module tri_xbar_bank_arb #(
    parameter integer NUM_SCALAR = 16,
    parameter integer SCALAR_W = 4,
    parameter integer NUM_BULK = 8,
    parameter integer BULK_W = 3,
    parameter integer AGE_LIMIT = `TRI_AGE_LIMIT_DEFAULT,
    parameter integer AGE_W = 7
) (
    input wire clk,
    input wire rst_n,

    input wire                  bank_ready,
    input wire [NUM_SCALAR-1:0] scalar_valid,
    input wire [NUM_SCALAR-1:0] scalar_follower,
    input wire [  NUM_BULK-1:0] bulk_valid,

    output reg  [NUM_SCALAR-1:0] scalar_grant,
    output reg  [  NUM_BULK-1:0] bulk_grant,
    output wire                  grant_bulk,
    output wire [  SCALAR_W-1:0] scalar_grant_index,
    output wire [    BULK_W-1:0] bulk_grant_index,
    output wire                  grant_valid,
    output wire [     AGE_W-1:0] age
);

  // STATE
  reg [SCALAR_W-1:0] scalar_ptr_reg;
  reg [BULK_W-1:0] bulk_ptr_reg;
  reg stay_reg;
  reg [SCALAR_W-1:0] stay_core_reg;
  reg [AGE_W-1:0] age_reg;

  wire scalar_any = |scalar_valid;
  wire bulk_any = |bulk_valid;
  wire aged = (age_reg >= AGE_LIMIT[AGE_W-1:0]);
  wire pick_bulk = bulk_any & (~scalar_any | aged);
  wire stay_hit = stay_reg & scalar_valid[stay_core_reg];

  // SCALAR ROUND-ROBIN
  // The first request at or above the pointer wins, else the first one from
  // the bottom. x & -x isolates the lowest set bit without a search chain.
  wire [NUM_SCALAR-1:0] scalar_mask = ~(({{(NUM_SCALAR - 1) {1'b0}}, 1'b1} << scalar_ptr_reg) -
      {{(NUM_SCALAR - 1) {1'b0}}, 1'b1});
  wire [NUM_SCALAR-1:0] scalar_upper = scalar_valid & scalar_mask;
  wire [NUM_SCALAR-1:0] scalar_pick = (|scalar_upper) ? scalar_upper : scalar_valid;
  wire [NUM_SCALAR-1:0] scalar_rr = scalar_pick & (~scalar_pick + {{(NUM_SCALAR - 1) {1'b0}}, 1'b1});
  reg [SCALAR_W-1:0] scalar_rr_index;
  integer i;

  always @* begin
    scalar_rr_index = {SCALAR_W{1'b0}};
    for (i = 0; i < NUM_SCALAR; i = i + 1) begin
      scalar_rr_index = scalar_rr_index | (scalar_rr[i] ? i[SCALAR_W-1:0] : {SCALAR_W{1'b0}});
    end
  end

  // BULK ROUND-ROBIN
  wire [NUM_BULK-1:0] bulk_mask = ~(({{(NUM_BULK - 1) {1'b0}}, 1'b1} << bulk_ptr_reg) -
      {{(NUM_BULK - 1) {1'b0}}, 1'b1});
  wire [NUM_BULK-1:0] bulk_upper = bulk_valid & bulk_mask;
  wire [NUM_BULK-1:0] bulk_pick = (|bulk_upper) ? bulk_upper : bulk_valid;
  wire [NUM_BULK-1:0] bulk_rr = bulk_pick & (~bulk_pick + {{(NUM_BULK - 1) {1'b0}}, 1'b1});
  reg [BULK_W-1:0] bulk_rr_index;
  integer j;

  always @* begin
    bulk_rr_index = {BULK_W{1'b0}};
    for (j = 0; j < NUM_BULK; j = j + 1) begin
      bulk_rr_index = bulk_rr_index | (bulk_rr[j] ? j[BULK_W-1:0] : {BULK_W{1'b0}});
    end
  end

  // GRANT
  reg [SCALAR_W-1:0] scalar_index;

  always @* begin
    scalar_grant = {NUM_SCALAR{1'b0}};
    bulk_grant   = {NUM_BULK{1'b0}};
    scalar_index = scalar_rr_index;
    if (stay_hit) begin
      scalar_index = stay_core_reg;
    end
    if (bank_ready) begin
      if (pick_bulk) begin
        bulk_grant = bulk_rr;
      end else if (stay_hit) begin
        scalar_grant[stay_core_reg] = 1'b1;
      end else begin
        scalar_grant = scalar_rr;
      end
    end
  end

  wire scalar_granted = |scalar_grant;
  wire bulk_granted = |bulk_grant;

  assign grant_valid = scalar_granted | bulk_granted;
  assign grant_bulk = bulk_granted;
  assign scalar_grant_index = scalar_index;
  assign bulk_grant_index = bulk_rr_index;
  assign age = age_reg;

  // STATE UPDATE
  // A core with a second request to this bank keeps the turn for one more
  // grant, so both of its requests are served before the pointer moves on.
  always @(posedge clk) begin
    if (!rst_n) begin
      scalar_ptr_reg <= {SCALAR_W{1'b0}};
      bulk_ptr_reg <= {BULK_W{1'b0}};
      stay_reg <= 1'b0;
      stay_core_reg <= {SCALAR_W{1'b0}};
      age_reg <= {AGE_W{1'b0}};
    end else begin
      if (scalar_granted) begin
        stay_reg <= scalar_follower[scalar_index];
        stay_core_reg <= scalar_index;
        if (!stay_hit) begin
          scalar_ptr_reg <= scalar_rr_index + 1'b1;
        end
      end else if (stay_reg && !stay_hit) begin
        stay_reg <= 1'b0;
      end

      if (bulk_granted) begin
        bulk_ptr_reg <= bulk_rr_index + 1'b1;
        age_reg <= {AGE_W{1'b0}};
      end else if (bulk_any && !aged) begin
        age_reg <= age_reg + 1'b1;
      end
    end
  end

endmodule
