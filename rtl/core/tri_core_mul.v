// Two-stage multiplier: partial products in execute, sum and select in memory.
module tri_core_mul (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [ 1:0] op,
    input  wire [31:0] op_a,
    input  wire [31:0] op_b,
    output wire [31:0] result
);

  // OPERATIONS (funct3[1:0])
  localparam [1:0] MUL_LOW = 2'b00;
  localparam [1:0] MUL_HIGH_SS = 2'b01;
  localparam [1:0] MUL_HIGH_SU = 2'b10;

  // EXECUTE STAGE
  wire               a_signed = (op == MUL_HIGH_SS) || (op == MUL_HIGH_SU);
  wire               b_signed = (op == MUL_HIGH_SS);
  wire signed [32:0] a_ext = {a_signed & op_a[31], op_a};
  wire signed [16:0] b_high = {b_signed & op_b[31], op_b[31:16]};
  wire signed [16:0] b_low = {1'b0, op_b[15:0]};
  wire signed [49:0] part_low = a_ext * b_low;
  wire signed [49:0] part_high = a_ext * b_high;

  reg         [49:0] part_low_reg;
  reg         [49:0] part_high_reg;
  reg                high_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      high_reg <= 1'b0;
    end else if (start) begin
      high_reg <= (op != MUL_LOW);
    end
  end

  always @(posedge clk) begin
    if (start) begin
      part_low_reg  <= part_low;
      part_high_reg <= part_high;
    end
  end

  // MEMORY STAGE
  wire signed [65:0] sum_low = {{16{part_low_reg[49]}}, part_low_reg};
  wire signed [65:0] sum_high = {part_high_reg, 16'd0};
  /* verilator lint_off UNUSEDSIGNAL */  // bits 65:64 only repeat the sign
  wire signed [65:0] product = sum_low + sum_high;
  /* verilator lint_on UNUSEDSIGNAL */

  assign result = high_reg ? product[63:32] : product[31:0];

endmodule
