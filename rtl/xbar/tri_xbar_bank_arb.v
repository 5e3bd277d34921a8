// Per-bank arbiter: scalar round-robin with turn completion, system node lane above round-robin bulk, both aged.
`include "tri_defs.vh"

module tri_xbar_bank_arb #(
    parameter integer NUM_SCALAR     = 16,
    parameter integer NUM_BULK       = 8,
    parameter integer SYS_BULK       = 3,                       // position of the system node lane
    parameter integer AGE_LIMIT      = `TRI_AGE_LIMIT_DEFAULT,
    parameter integer AGE_W          = 7,
    parameter integer BULK_AGE_LIMIT = `TRI_BULK_AGE_LIMIT,
    parameter integer BULK_AGE_W     = 2
) (
    input wire clk,
    input wire rst_n,

    input wire                  bank_ready,
    input wire [NUM_SCALAR-1:0] scalar_valid,
    input wire [NUM_SCALAR-1:0] scalar_follower,
    input wire [  NUM_BULK-1:0] bulk_valid,

    output wire [NUM_SCALAR-1:0] scalar_grant,
    output wire [  NUM_BULK-1:0] bulk_grant,
    output wire                  grant_valid,
    output wire [     AGE_W-1:0] age,
    output wire [BULK_AGE_W-1:0] bulk_age
);

  // STATE
  // The masks hold the round-robin pointers as thermometers: a set bit marks a
  // requester at or after the pointer.
  reg [NUM_SCALAR-1:0] scalar_mask_reg;
  reg [NUM_SCALAR-1:0] stay_reg;
  reg [NUM_BULK-1:0] bulk_mask_reg;
  reg [AGE_W-1:0] age_reg;
  reg [BULK_AGE_W-1:0] bulk_age_reg;

  localparam [NUM_BULK-1:0] SysBit = {{(NUM_BULK - 1) {1'b0}}, 1'b1} << SYS_BULK;

  wire scalar_any = |scalar_valid;
  wire bulk_any = |bulk_valid;
  wire aged = (age_reg >= AGE_LIMIT[AGE_W-1:0]);
  wire pick_bulk = bulk_any & (~scalar_any | aged);
  wire stay_hit = |(stay_reg & scalar_valid);

  // BULK TIERS
  wire sys_valid = |(bulk_valid & SysBit);
  wire [NUM_BULK-1:0] lower_valid = bulk_valid & ~SysBit;
  wire lower_any = |lower_valid;
  wire bulk_aged = (bulk_age_reg >= BULK_AGE_LIMIT[BULK_AGE_W-1:0]);
  wire pick_sys = sys_valid & (~lower_any | ~bulk_aged);

  // FIRST SET BIT
  // Inclusive prefix ORs in log depth. Applied to x shifted up by one, bit i
  // tells whether a bit below i is set.
  function automatic [NUM_SCALAR-1:0] scalar_prefix(input [NUM_SCALAR-1:0] x);
    integer i, d;
    reg [NUM_SCALAR-1:0] acc;
    begin
      acc = x;
      for (d = 1; d < NUM_SCALAR; d = d * 2) begin
        for (i = NUM_SCALAR - 1; i >= d; i = i - 1) begin
          acc[i] = acc[i] | acc[i-d];
        end
      end
      scalar_prefix = acc;
    end
  endfunction

  function automatic [NUM_BULK-1:0] bulk_prefix(input [NUM_BULK-1:0] x);
    integer i, d;
    reg [NUM_BULK-1:0] acc;
    begin
      acc = x;
      for (d = 1; d < NUM_BULK; d = d * 2) begin
        for (i = NUM_BULK - 1; i >= d; i = i - 1) begin
          acc[i] = acc[i] | acc[i-d];
        end
      end
      bulk_prefix = acc;
    end
  endfunction

  // SCALAR ROUND-ROBIN
  wire [NUM_SCALAR-1:0] scalar_upper = scalar_valid & scalar_mask_reg;
  wire [NUM_SCALAR-1:0] scalar_pick = (|scalar_upper) ? scalar_upper : scalar_valid;
  wire [NUM_SCALAR-1:0] scalar_rr = scalar_pick & ~scalar_prefix({scalar_pick[NUM_SCALAR-2:0], 1'b0});

  // LOWER TIER ROUND-ROBIN
  wire [NUM_BULK-1:0] bulk_upper = lower_valid & bulk_mask_reg;
  wire [NUM_BULK-1:0] bulk_pick = (|bulk_upper) ? bulk_upper : lower_valid;
  wire [NUM_BULK-1:0] bulk_rr = bulk_pick & ~bulk_prefix({bulk_pick[NUM_BULK-2:0], 1'b0});

  // GRANT
  wire grant_scalar = bank_ready & ~pick_bulk & scalar_any;
  wire grant_bulk = bank_ready & pick_bulk;

  assign scalar_grant = grant_scalar ? (stay_hit ? stay_reg : scalar_rr) : {NUM_SCALAR{1'b0}};
  assign bulk_grant = grant_bulk ? (pick_sys ? SysBit : bulk_rr) : {NUM_BULK{1'b0}};
  assign grant_valid = grant_scalar | grant_bulk;
  assign age = age_reg;
  assign bulk_age = bulk_age_reg;

  // STATE UPDATE
  // A core granted with a second request to this bank behind the first keeps
  // the turn for exactly one more grant, then the pointer moves on.
  always @(posedge clk) begin
    if (!rst_n) begin
      scalar_mask_reg <= {NUM_SCALAR{1'b1}};
      stay_reg <= {NUM_SCALAR{1'b0}};
      bulk_mask_reg <= {NUM_BULK{1'b1}};
      age_reg <= {AGE_W{1'b0}};
      bulk_age_reg <= {BULK_AGE_W{1'b0}};
    end else begin
      if (grant_scalar) begin
        stay_reg <= stay_hit ? {NUM_SCALAR{1'b0}} : (scalar_rr & scalar_follower);
        if (!stay_hit) begin
          scalar_mask_reg <= scalar_prefix({scalar_rr[NUM_SCALAR-2:0], 1'b0});
        end
      end else if (!stay_hit) begin
        stay_reg <= {NUM_SCALAR{1'b0}};
      end

      if (grant_bulk) begin
        age_reg <= {AGE_W{1'b0}};
      end else if (bulk_any && !aged) begin
        age_reg <= age_reg + 1'b1;
      end

      // The bulk age only counts system node grants that pass a lower head, so
      // it stops at BULK_AGE_LIMIT and restarts with the next lower grant.
      if (grant_bulk && !pick_sys) begin
        bulk_mask_reg <= bulk_prefix({bulk_rr[NUM_BULK-2:0], 1'b0});
        bulk_age_reg <= {BULK_AGE_W{1'b0}};
      end else if (grant_bulk && lower_any) begin
        bulk_age_reg <= bulk_age_reg + 1'b1;
      end
    end
  end

endmodule
