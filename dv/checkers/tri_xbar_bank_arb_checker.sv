// Bound assertions for tri_xbar_bank_arb: the scalar wait bound and bulk progress through both ages.
module tri_xbar_bank_arb_checker #(
    parameter int NUM_SCALAR     = 16,
    parameter int NUM_BULK       = 8,
    parameter int SYS_BULK       = 3,
    parameter int AGE_LIMIT      = 40,
    parameter int AGE_W          = 7,
    parameter int BULK_AGE_LIMIT = 2,
    parameter int BULK_AGE_W     = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  bank_ready,
    input logic [NUM_SCALAR-1:0] scalar_valid,
    input logic [  NUM_BULK-1:0] bulk_valid,
    input logic [NUM_SCALAR-1:0] scalar_grant,
    input logic [  NUM_BULK-1:0] bulk_grant,
    input logic                  grant_valid,
    input logic [BULK_AGE_W-1:0] bulk_age
);

  // A bulk grant comes within AGE_LIMIT + 1 ready cycles while bulk waits.
  // The system node lane waits for at most one lower grant, a lower head for
  // BULK_AGE_LIMIT system node grants ahead of each of the other lower heads
  // and itself.
  localparam int TurnGrants = 2 * (NUM_SCALAR - 1);
  localparam int SysWait = 2 * (AGE_LIMIT + 1);
  localparam int LowerWait = (NUM_BULK - 1) * (BULK_AGE_LIMIT + 1) * (AGE_LIMIT + 1);
  localparam int CountW = $clog2(LowerWait + 2);

  // FORMAL PROPERTIES
  // The same properties are proved in dv/formal/bank_arb.
  logic [NUM_SCALAR-1:0] waiting;
  logic [NUM_BULK-1:0] bulk_waiting;
  logic [CountW-1:0] scalar_grants_reg[NUM_SCALAR];
  logic [2:0] other_grants_reg[NUM_SCALAR][NUM_SCALAR];
  logic [CountW-1:0] since_bulk_reg;
  logic [CountW-1:0] bulk_wait_reg[NUM_BULK];

  assign waiting = scalar_valid & ~scalar_grant;
  assign bulk_waiting = bulk_valid & ~bulk_grant;

  always_ff @(posedge clk) begin
    for (int h = 0; h < NUM_SCALAR; h++) begin
      if (!rst_n || !waiting[h]) begin
        scalar_grants_reg[h] <= '0;
        for (int o = 0; o < NUM_SCALAR; o++) other_grants_reg[h][o] <= '0;
      end else begin
        if (scalar_grant != '0 && scalar_grants_reg[h] != '1)
          scalar_grants_reg[h] <= scalar_grants_reg[h] + 1'b1;
        for (int o = 0; o < NUM_SCALAR; o++)
        if (scalar_grant[o] && other_grants_reg[h][o] != '1)
          other_grants_reg[h][o] <= other_grants_reg[h][o] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || bulk_grant != '0) since_bulk_reg <= '0;
    else if (since_bulk_reg != '1) since_bulk_reg <= since_bulk_reg + 1'b1;
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BULK; b++) begin
      if (!rst_n || !bulk_waiting[b]) bulk_wait_reg[b] <= '0;
      else if (bank_ready && bulk_wait_reg[b] != '1) bulk_wait_reg[b] <= bulk_wait_reg[b] + 1'b1;
    end
  end

  for (genvar h = 0; h < NUM_SCALAR; h++) begin : g_scalar
    // a waiting scalar request sees at most one turn of every other hart
    a_scalar_turns :
    assert property (@(posedge clk) disable iff (!rst_n)
        scalar_grants_reg[h] <= CountW'(TurnGrants));

    for (genvar o = 0; o < NUM_SCALAR; o++) begin : g_other
      if (o != h) begin : g_pair
        a_turn_two_grants :
        assert property (@(posedge clk) disable iff (!rst_n) other_grants_reg[h][o] <= 3'd2);
      end
    end
  end

  // bulk passes a waiting scalar request only once aged
  a_bulk_aged :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bulk_grant != '0 && scalar_valid != '0) || since_bulk_reg >= CountW'(AGE_LIMIT));

  for (genvar b = 0; b < NUM_BULK; b++) begin : g_bulk
    if (b == SYS_BULK) begin : g_sys
      a_sys_progress :
      assert property (@(posedge clk) disable iff (!rst_n) bulk_wait_reg[b] < CountW'(SysWait));
    end else begin : g_lower
      a_lower_progress :
      assert property (@(posedge clk) disable iff (!rst_n) bulk_wait_reg[b] < CountW'(LowerWait));
    end
  end

  a_bulk_age_limit :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_age <= BULK_AGE_W'(BULK_AGE_LIMIT));

  a_grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({scalar_grant, bulk_grant}));

  a_grant_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid == (bank_ready && (scalar_valid != '0 || bulk_valid != '0)));

endmodule

bind tri_xbar_bank_arb tri_xbar_bank_arb_checker #(
    .NUM_SCALAR    (NUM_SCALAR),
    .NUM_BULK      (NUM_BULK),
    .SYS_BULK      (SYS_BULK),
    .AGE_LIMIT     (AGE_LIMIT),
    .AGE_W         (AGE_W),
    .BULK_AGE_LIMIT(BULK_AGE_LIMIT),
    .BULK_AGE_W    (BULK_AGE_W)
) u_tri_xbar_bank_arb_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .bank_ready  (bank_ready),
    .scalar_valid(scalar_valid),
    .bulk_valid  (bulk_valid),
    .scalar_grant(scalar_grant),
    .bulk_grant  (bulk_grant),
    .grant_valid (grant_valid),
    .bulk_age    (bulk_age)
);
