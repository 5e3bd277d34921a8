// Formal environment of tri_xbar_bank_arb: the scalar wait bound and bulk progress through both ages.
module bank_arb_env #(
    parameter int NUM_SCALAR     = 4,
    parameter int NUM_BULK       = 4,
    parameter int SYS_BULK       = 1,
    parameter int AGE_LIMIT      = 6,
    parameter int AGE_W          = 3,
    parameter int BULK_AGE_LIMIT = 2,
    parameter int BULK_AGE_W     = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  bank_ready,
    input logic [NUM_SCALAR-1:0] scalar_valid,
    input logic [NUM_SCALAR-1:0] scalar_follower,
    input logic [  NUM_BULK-1:0] bulk_valid
);

  localparam int HartW = $clog2(NUM_SCALAR);
  localparam int BulkW = $clog2(NUM_BULK);
  localparam int TurnGrants = 2 * (NUM_SCALAR - 1);
  localparam int SysWait = 2 * (AGE_LIMIT + 1);
  localparam int LowerWait = (NUM_BULK - 1) * (BULK_AGE_LIMIT + 1) * (AGE_LIMIT + 1);
  localparam int CountW = $clog2(LowerWait + 2);

  logic [NUM_SCALAR-1:0] scalar_grant;
  logic [  NUM_BULK-1:0] bulk_grant;
  logic                  grant_valid;
  logic [     AGE_W-1:0] age;
  logic [BULK_AGE_W-1:0] bulk_age;

  tri_xbar_bank_arb #(
      .NUM_SCALAR    (NUM_SCALAR),
      .NUM_BULK      (NUM_BULK),
      .SYS_BULK      (SYS_BULK),
      .AGE_LIMIT     (AGE_LIMIT),
      .AGE_W         (AGE_W),
      .BULK_AGE_LIMIT(BULK_AGE_LIMIT),
      .BULK_AGE_W    (BULK_AGE_W)
  ) u_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .bank_ready     (bank_ready),
      .scalar_valid   (scalar_valid),
      .scalar_follower(scalar_follower),
      .bulk_valid     (bulk_valid),
      .scalar_grant   (scalar_grant),
      .bulk_grant     (bulk_grant),
      .grant_valid    (grant_valid),
      .age            (age),
      .bulk_age       (bulk_age)
  );

  // RESET FIRST
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb begin
    if (init_reg) assume (!rst_n);
  end

  // WATCHED REQUESTERS
  // Free choices (choice_in is undriven, so free), sampled in the first cycle and held
  wire  [2*HartW+BulkW-1:0] choice_in;
  logic [2*HartW+BulkW-1:0] choice;

  always_ff @(posedge clk) begin
    if (init_reg) choice <= choice_in;
  end

  logic [HartW-1:0] watched;
  logic [HartW-1:0] other;
  logic [BulkW-1:0] watched_bulk;

  assign {watched, other, watched_bulk} = choice;

  // A crossbar request stays until it is granted, and a follower is a second
  // request behind a valid first one.
  logic [NUM_SCALAR-1:0] scalar_valid_q;
  logic [NUM_SCALAR-1:0] scalar_grant_q;
  logic [  NUM_BULK-1:0] bulk_valid_q;
  logic [  NUM_BULK-1:0] bulk_grant_q;

  always_ff @(posedge clk) begin
    scalar_valid_q <= scalar_valid;
    scalar_grant_q <= scalar_grant;
    bulk_valid_q   <= bulk_valid;
    bulk_grant_q   <= bulk_grant;
  end

  always_comb begin
    assume ((scalar_follower & ~scalar_valid) == '0);
    if (!init_reg && rst_n && scalar_valid_q[watched] && !scalar_grant_q[watched])
      assume (scalar_valid[watched]);
    if (!init_reg && rst_n && bulk_valid_q[watched_bulk] && !bulk_grant_q[watched_bulk])
      assume (bulk_valid[watched_bulk]);
  end

  // SCALAR WAIT
  // Grants to other harts and bulk grants in the cycles before the watched
  // hart's request is granted.
  logic              waiting;
  logic [       2:0] other_grants_reg;
  logic [CountW-1:0] scalar_grants_reg;
  logic [CountW-1:0] since_bulk_reg;

  assign waiting = rst_n && scalar_valid[watched] && !scalar_grant[watched];

  always_ff @(posedge clk) begin
    if (!rst_n || !waiting) begin
      other_grants_reg  <= '0;
      scalar_grants_reg <= '0;
    end else begin
      if (scalar_grant[other] && other_grants_reg != '1)
        other_grants_reg <= other_grants_reg + 1'b1;
      if (scalar_grant != '0 && scalar_grants_reg != '1)
        scalar_grants_reg <= scalar_grants_reg + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || bulk_grant != '0) since_bulk_reg <= '0;
    else if (since_bulk_reg != '1) since_bulk_reg <= since_bulk_reg + 1'b1;
  end

  // BULK WAIT
  logic              bulk_waiting;
  logic [CountW-1:0] bulk_wait_reg;

  assign bulk_waiting = rst_n && bulk_valid[watched_bulk] && !bulk_grant[watched_bulk];

  always_ff @(posedge clk) begin
    if (!rst_n || !bulk_waiting) bulk_wait_reg <= '0;
    else if (bank_ready && bulk_wait_reg != '1) bulk_wait_reg <= bulk_wait_reg + 1'b1;
  end

  // PROPERTIES
  logic [NUM_SCALAR+NUM_BULK-1:0] all_grants;

  assign all_grants = {scalar_grant, bulk_grant};

  always_comb begin
    if (!init_reg && rst_n) begin
      // one turn of any other hart is at most two grants
      if (other != watched) assert (other_grants_reg <= 3'd2);
      // the watched hart waits for at most one turn of every other hart
      assert (scalar_grants_reg <= CountW'(TurnGrants));
      // bulk passes a waiting scalar request only once aged, so at most once
      // every AGE_LIMIT cycles
      if (bulk_grant != '0 && scalar_valid != '0) assert (since_bulk_reg >= CountW'(AGE_LIMIT));
      // the system node lane waits for at most one lower grant, a lower head
      // for BULK_AGE_LIMIT system node grants ahead of every lower grant
      if (watched_bulk == BulkW'(SYS_BULK)) assert (bulk_wait_reg < CountW'(SysWait));
      else assert (bulk_wait_reg < CountW'(LowerWait));
      assert (bulk_age <= BULK_AGE_W'(BULK_AGE_LIMIT));
      // grants are one-hot and only when the bank is ready
      assert ((all_grants & (all_grants - 1'b1)) == '0);
      assert (grant_valid == (bank_ready && (scalar_valid != '0 || bulk_valid != '0)));
    end
  end

endmodule
