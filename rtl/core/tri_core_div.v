// Iterative radix-2 divider for DIV, DIVU, REM and REMU.
module tri_core_div (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire        kill,
    input  wire        ack,
    input  wire [ 1:0] op,
    input  wire [31:0] dividend,
    input  wire [31:0] divisor,
    output wire        busy,
    output wire        done,
    output wire [31:0] result
);

  // OPERATIONS (funct3[1:0])
  localparam [1:0] DIV_SIGNED = 2'b00;
  localparam [1:0] REM_SIGNED = 2'b10;

  // STATES
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_RUN = 2'd1;
  localparam [1:0] STATE_DONE = 2'd2;

  reg  [ 1:0] state_reg;
  reg  [ 1:0] state_next;
  reg  [ 4:0] count_reg;
  reg  [31:0] quotient_reg;
  reg  [31:0] remainder_reg;
  reg  [31:0] divisor_reg;
  reg         negate_quotient_reg;
  reg         negate_remainder_reg;
  reg         want_remainder_reg;
  reg         by_zero_reg;
  reg  [31:0] dividend_reg;

  // START
  wire        is_signed = (op == DIV_SIGNED) || (op == REM_SIGNED);
  wire        dividend_negative = is_signed && dividend[31];
  wire        divisor_negative = is_signed && divisor[31];
  wire [31:0] dividend_magnitude = dividend_negative ? (~dividend + 32'd1) : dividend;
  wire [31:0] divisor_magnitude = divisor_negative ? (~divisor + 32'd1) : divisor;

  // ITERATION
  wire [32:0] shifted = {remainder_reg, quotient_reg[31]};
  wire [32:0] trial = shifted - {1'b0, divisor_reg};
  wire        fits = !trial[32];

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: if (start) state_next = STATE_RUN;
      STATE_RUN:  if (count_reg == 5'd31) state_next = STATE_DONE;
      default:    if (ack) state_next = STATE_IDLE;
    endcase
    if (kill) begin
      state_next = STATE_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      count_reg <= 5'd0;
    end else begin
      state_reg <= state_next;
      if (state_reg == STATE_RUN) begin
        count_reg <= count_reg + 5'd1;
      end else begin
        count_reg <= 5'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (state_reg == STATE_IDLE && start) begin
      quotient_reg         <= dividend_magnitude;
      remainder_reg        <= 32'd0;
      divisor_reg          <= divisor_magnitude;
      negate_quotient_reg  <= dividend_negative ^ divisor_negative;
      negate_remainder_reg <= dividend_negative;
      want_remainder_reg   <= op[1];
      by_zero_reg          <= (divisor == 32'd0);
      dividend_reg         <= dividend;
    end else if (state_reg == STATE_RUN) begin
      quotient_reg  <= {quotient_reg[30:0], fits};
      remainder_reg <= fits ? trial[31:0] : shifted[31:0];
    end
  end

  // RESULT
  // Division by zero is handled apart because the sign fix-up would turn the all-ones
  // quotient of a negative dividend into 1.
  wire [31:0] quotient_signed = negate_quotient_reg ? (~quotient_reg + 32'd1) : quotient_reg;
  wire [31:0] remainder_signed = negate_remainder_reg ? (~remainder_reg + 32'd1) : remainder_reg;
  wire [31:0] quotient_final = by_zero_reg ? 32'hFFFF_FFFF : quotient_signed;
  wire [31:0] remainder_final = by_zero_reg ? dividend_reg : remainder_signed;

  assign result = want_remainder_reg ? remainder_final : quotient_final;
  assign busy   = (state_reg == STATE_RUN);
  assign done   = (state_reg == STATE_DONE);

endmodule
