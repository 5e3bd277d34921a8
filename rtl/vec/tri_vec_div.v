// Vector divider: four radix-2 restoring dividers, one slot group at a time.
module tri_vec_div (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         s_valid,
    output wire         s_ready,
    input  wire [  5:0] s_funct6,
    /* verilator lint_off UNUSEDSIGNAL */  // every funct3 reaching the unit is OPMVV or OPMVX
    input  wire [  2:0] s_funct3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  1:0] s_sew,
    input  wire [127:0] s_vs2,
    input  wire [127:0] s_vs1,
    input  wire [  3:0] s_active,
    input  wire [  7:0] s_tag,
    output wire         m_valid,
    output wire [127:0] m_result,
    output wire [  7:0] m_tag
);

  // ELEMENT WIDTHS (vsew encoding)
  localparam [1:0] SEW_8 = 2'd0;
  localparam [1:0] SEW_16 = 2'd1;

  // OPERATIONS (funct6)
  localparam [5:0] F6_VDIV = 6'b100001;
  localparam [5:0] F6_VREMU = 6'b100010;
  localparam [5:0] F6_VREM = 6'b100011;

  // STATES
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_RUN = 2'd1;
  localparam [1:0] STATE_FINISH = 2'd2;

  localparam SLOTS = 4;
  localparam SLOT_W = 32;
  localparam COUNT_W = 5;

  // CONTROL
  reg  [        1:0] state_reg;
  reg  [        1:0] state_next;
  reg  [COUNT_W-1:0] count_reg;
  reg  [COUNT_W-1:0] count_next;
  reg                remainder_op_reg;
  reg  [        7:0] tag_reg;
  reg                valid_out_reg;
  reg  [        7:0] tag_out_reg;

  wire               accept = s_valid && s_ready;
  wire               is_signed = (s_funct6 == F6_VDIV) || (s_funct6 == F6_VREM);
  wire               is_remainder = (s_funct6 == F6_VREMU) || (s_funct6 == F6_VREM);

  reg  [COUNT_W-1:0] last_step;

  always @(*) begin
    case (s_sew)
      SEW_8:   last_step = 5'd7;
      SEW_16:  last_step = 5'd15;
      default: last_step = 5'd31;
    endcase
  end

  // The next group loads in the cycle the last one finishes
  assign s_ready = (state_reg == STATE_IDLE) || (state_reg == STATE_FINISH);

  always @(*) begin
    state_next = state_reg;
    count_next = count_reg;
    case (state_reg)
      STATE_RUN: begin
        count_next = count_reg - 5'd1;
        if (count_reg == 5'd0) begin
          state_next = STATE_FINISH;
        end
      end
      default: begin
        state_next = STATE_IDLE;
        if (accept) begin
          state_next = STATE_RUN;
          count_next = last_step;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= STATE_IDLE;
      count_reg        <= 5'd0;
      remainder_op_reg <= 1'b0;
      tag_reg          <= 8'd0;
      valid_out_reg    <= 1'b0;
      tag_out_reg      <= 8'd0;
    end else begin
      state_reg     <= state_next;
      count_reg     <= count_next;
      valid_out_reg <= (state_reg == STATE_FINISH);
      if (accept) begin
        remainder_op_reg <= is_remainder;
        tag_reg          <= s_tag;
      end
      if (state_reg == STATE_FINISH) begin
        tag_out_reg <= tag_reg;
      end
    end
  end

  // SLOTS
  reg [SLOTS*SLOT_W-1:0] result_reg;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : gen_slot
      wire [SLOT_W-1:0] dividend = s_vs2[slot*SLOT_W+:SLOT_W];
      wire [SLOT_W-1:0] divisor = s_vs1[slot*SLOT_W+:SLOT_W];

      // Operands at SEW, sign-extended where signed
      reg [SLOT_W-1:0] dividend_ext;
      reg [SLOT_W-1:0] divisor_ext;
      reg by_zero;

      always @(*) begin
        case (s_sew)
          SEW_8: begin
            dividend_ext = {{(SLOT_W - 8) {is_signed & dividend[7]}}, dividend[7:0]};
            divisor_ext  = {{(SLOT_W - 8) {is_signed & divisor[7]}}, divisor[7:0]};
            by_zero      = (divisor[7:0] == 8'd0);
          end
          SEW_16: begin
            dividend_ext = {{(SLOT_W - 16) {is_signed & dividend[15]}}, dividend[15:0]};
            divisor_ext  = {{(SLOT_W - 16) {is_signed & divisor[15]}}, divisor[15:0]};
            by_zero      = (divisor[15:0] == 16'd0);
          end
          default: begin
            dividend_ext = dividend;
            divisor_ext  = divisor;
            by_zero      = (divisor == 32'd0);
          end
        endcase
      end

      wire dividend_negative = is_signed && dividend_ext[SLOT_W-1];
      wire divisor_negative = is_signed && divisor_ext[SLOT_W-1];
      wire [SLOT_W-1:0] dividend_negated = ~dividend_ext + 32'd1;
      wire [SLOT_W-1:0] divisor_negated = ~divisor_ext + 32'd1;
      wire [SLOT_W-1:0] dividend_magnitude = dividend_negative ? dividend_negated : dividend_ext;
      wire [SLOT_W-1:0] divisor_magnitude = divisor_negative ? divisor_negated : divisor_ext;

      // The dividend is left aligned so that every SEW shifts out of bit 31
      reg [SLOT_W-1:0] dividend_aligned;

      always @(*) begin
        case (s_sew)
          SEW_8:   dividend_aligned = {dividend_magnitude[7:0], 24'd0};
          SEW_16:  dividend_aligned = {dividend_magnitude[15:0], 16'd0};
          default: dividend_aligned = dividend_magnitude;
        endcase
      end

      // Iteration
      reg [SLOT_W-1:0] quotient_reg;
      reg [SLOT_W-1:0] remainder_reg;
      reg [SLOT_W-1:0] divisor_reg;
      reg negate_quotient_reg;
      reg negate_remainder_reg;

      wire [SLOT_W:0] shifted = {remainder_reg, quotient_reg[SLOT_W-1]};
      wire [SLOT_W:0] trial = shifted - {1'b0, divisor_reg};
      wire fits = !trial[SLOT_W];

      always @(posedge clk) begin
        if (accept && s_active[slot]) begin
          quotient_reg         <= dividend_aligned;
          remainder_reg        <= 32'd0;
          divisor_reg          <= divisor_magnitude;
          negate_quotient_reg  <= (dividend_negative ^ divisor_negative) && !by_zero;
          negate_remainder_reg <= dividend_negative;
        end else if (state_reg == STATE_RUN) begin
          quotient_reg  <= {quotient_reg[SLOT_W-2:0], fits};
          remainder_reg <= fits ? trial[SLOT_W-1:0] : shifted[SLOT_W-1:0];
        end
      end

      // Signs
      wire [SLOT_W-1:0] quotient = negate_quotient_reg ? (~quotient_reg + 32'd1) : quotient_reg;
      wire [SLOT_W-1:0] remainder = negate_remainder_reg ? (~remainder_reg + 32'd1) : remainder_reg;

      always @(posedge clk) begin
        if (state_reg == STATE_FINISH) begin
          result_reg[slot*SLOT_W+:SLOT_W] <= remainder_op_reg ? remainder : quotient;
        end
      end
    end
  endgenerate

  // OUTPUTS
  assign m_valid  = valid_out_reg;
  assign m_result = result_reg;
  assign m_tag    = tag_out_reg;

endmodule
