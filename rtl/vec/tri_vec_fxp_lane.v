// One fixed-point element of width WIDTH: saturating and averaging add and subtract, scaling shift.
module tri_vec_fxp_lane #(
    parameter WIDTH   = 32,
    parameter SHIFT_W = 5
) (
    input  wire [WIDTH-1:0] a,
    input  wire [WIDTH-1:0] b,
    input  wire [      1:0] kind,
    input  wire             subtract,
    input  wire             is_signed,
    input  wire [      1:0] vxrm,
    output reg  [WIDTH-1:0] result,
    output wire             sat
);

  // KINDS
  localparam [1:0] KIND_SAT = 2'd0;
  localparam [1:0] KIND_AVERAGE = 2'd1;

  // ROUNDING MODES (vxrm)
  localparam [1:0] RM_RNU = 2'd0;
  localparam [1:0] RM_RNE = 2'd1;
  localparam [1:0] RM_RDN = 2'd2;

  // ADD AND SUBTRACT
  // The averaging round increment is folded into the sum as a second carry at bit 1, and a
  // carry-save step keeps it to one carry chain.
  wire [WIDTH:0] left = {is_signed & a[WIDTH-1], a};
  wire [WIDTH:0] right_plain = {is_signed & b[WIDTH-1], b};
  wire [WIDTH:0] right = subtract ? ~right_plain : right_plain;

  wire sum_bit0 = left[0] ^ right[0] ^ subtract;
  wire carry_bit0 = (left[0] & right[0]) | (left[0] & subtract) | (right[0] & subtract);
  wire sum_bit1 = left[1] ^ right[1] ^ carry_bit0;

  reg average_up;

  always @(*) begin
    case (vxrm)
      RM_RNU:  average_up = sum_bit0;
      RM_RNE:  average_up = sum_bit0 && sum_bit1;
      RM_RDN:  average_up = 1'b0;
      default: average_up = !sum_bit1 && sum_bit0;
    endcase
  end

  wire [WIDTH:0] extra = {{(WIDTH - 1) {1'b0}}, (kind == KIND_AVERAGE) && average_up, subtract};
  wire [WIDTH:0] save_sum = left ^ right ^ extra;
  wire [WIDTH-1:0] low_left = left[WIDTH-1:0];
  wire [WIDTH-1:0] low_right = right[WIDTH-1:0];
  wire [WIDTH-1:0] low_extra = extra[WIDTH-1:0];
  wire [WIDTH-1:0] majority = (low_left & low_right) | (low_extra & (low_left | low_right));
  wire [WIDTH:0] save_carry = {majority, 1'b0};
  wire [WIDTH:0] total = save_sum + save_carry;

  wire overflow = is_signed ? (total[WIDTH] != total[WIDTH-1]) : total[WIDTH];

  reg [WIDTH-1:0] clamped;

  always @(*) begin
    if (is_signed) begin
      clamped = total[WIDTH] ? {1'b1, {(WIDTH - 1) {1'b0}}} : {1'b0, {(WIDTH - 1) {1'b1}}};
    end else begin
      clamped = subtract ? {WIDTH{1'b0}} : {WIDTH{1'b1}};
    end
  end

  // SCALING SHIFT
  // Shifting a guard bit along gives the half bit without a second shifter.
  wire [SHIFT_W-1:0] amount = b[SHIFT_W-1:0];
  wire signed [WIDTH+1:0] guarded = {is_signed & a[WIDTH-1], a, 1'b0};
  /* verilator lint_off UNUSEDSIGNAL */  // the top bit only repeats the sign
  wire signed [WIDTH+1:0] shifted = guarded >>> amount;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WIDTH-1:0] below_half_mask = ~({WIDTH{1'b1}} << amount) >> 1;
  wire shift_half = shifted[0];
  wire shift_lsb = shifted[1];
  wire shift_sticky = |(a & below_half_mask);

  reg shift_up;

  always @(*) begin
    case (vxrm)
      RM_RNU:  shift_up = shift_half;
      RM_RNE:  shift_up = shift_half && (shift_sticky || shift_lsb);
      RM_RDN:  shift_up = 1'b0;
      default: shift_up = !shift_lsb && (shift_half || shift_sticky);
    endcase
  end

  wire [WIDTH-1:0] rounded = shifted[WIDTH:1] + {{(WIDTH - 1) {1'b0}}, shift_up};

  // RESULT
  always @(*) begin
    case (kind)
      KIND_SAT:     result = overflow ? clamped : total[WIDTH-1:0];
      KIND_AVERAGE: result = total[WIDTH:1];
      default:      result = rounded;
    endcase
  end

  assign sat = (kind == KIND_SAT) && overflow;

endmodule
