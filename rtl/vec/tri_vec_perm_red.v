// Reduction pipeline: four elements per cycle folded into one accumulator.
module tri_vec_perm_red (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         s_init,
    input  wire [ 31:0] s_init_value,  // vs1[0], already extended
    input  wire         s_valid,
    input  wire [127:0] s_value,
    input  wire [  3:0] s_active,
    input  wire [  1:0] s_sew,
    input  wire [  2:0] s_function,
    input  wire         s_signed,
    output wire [ 31:0] m_result,
    output wire         m_busy
);

  localparam SLOTS = 4;
  localparam FN_SUM = 3'd0;
  localparam FN_AND = 3'd1;
  localparam FN_OR = 3'd2;
  localparam FN_XOR = 3'd3;
  localparam FN_MINU = 3'd4;
  localparam FN_MIN = 3'd5;
  localparam FN_MAXU = 3'd6;
  localparam FN_MAX = 3'd7;
  localparam SEW_8 = 2'd0;
  localparam SEW_16 = 2'd1;

  reg            pair_valid_reg;
  reg     [31:0] pair_low_reg;
  reg     [31:0] pair_high_reg;
  reg            sum_valid_reg;
  reg     [31:0] sum_reg;
  reg     [31:0] acc_reg;
  reg     [31:0] operand        [0:SLOTS-1];
  reg     [31:0] identity;
  reg     [31:0] element;
  integer        k;

  function [31:0] combine;
    input [2:0] fn;
    input [31:0] a;
    input [31:0] b;
    begin
      case (fn)
        FN_SUM:  combine = a + b;
        FN_AND:  combine = a & b;
        FN_OR:   combine = a | b;
        FN_XOR:  combine = a ^ b;
        FN_MINU: combine = (a < b) ? a : b;
        FN_MIN:  combine = ($signed(a) < $signed(b)) ? a : b;
        FN_MAXU: combine = (a > b) ? a : b;
        default: combine = ($signed(a) > $signed(b)) ? a : b;
      endcase
    end
  endfunction

  // OPERANDS
  always @(*) begin
    case (s_function)
      FN_AND, FN_MINU: identity = 32'hffff_ffff;
      FN_MIN:          identity = 32'h7fff_ffff;
      FN_MAX:          identity = 32'h8000_0000;
      default:         identity = 32'd0;
    endcase
    for (k = 0; k < SLOTS; k = k + 1) begin
      element = s_value[32*k+:32];
      if (s_sew == SEW_8) begin
        element = {{24{s_signed && element[7]}}, element[7:0]};
      end else if (s_sew == SEW_16) begin
        element = {{16{s_signed && element[15]}}, element[15:0]};
      end
      operand[k] = s_active[k] ? element : identity;
    end
  end

  // FOLD
  always @(posedge clk) begin
    if (!rst_n) begin
      pair_valid_reg <= 1'b0;
      sum_valid_reg  <= 1'b0;
    end else begin
      pair_valid_reg <= s_valid;
      sum_valid_reg  <= pair_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      pair_low_reg  <= combine(s_function, operand[0], operand[1]);
      pair_high_reg <= combine(s_function, operand[2], operand[3]);
    end
    if (pair_valid_reg) begin
      sum_reg <= combine(s_function, pair_low_reg, pair_high_reg);
    end
    if (s_init) begin
      acc_reg <= s_init_value;
    end else if (sum_valid_reg) begin
      acc_reg <= combine(s_function, acc_reg, sum_reg);
    end
  end

  assign m_result = acc_reg;
  assign m_busy   = pair_valid_reg || sum_valid_reg;

endmodule
