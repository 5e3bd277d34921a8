// Integer ALU and branch comparator of the execute stage.
module tri_core_alu (
    input  wire [ 3:0] alu_op,
    input  wire [31:0] op_a,
    input  wire [31:0] op_b,
    input  wire [ 2:0] branch_op,
    input  wire [31:0] cmp_a,
    input  wire [31:0] cmp_b,
    output reg  [31:0] result,
    output reg         branch_taken
);

  // ALU OPERATIONS
  localparam [3:0] ALU_ADD = 4'd0;
  localparam [3:0] ALU_SUB = 4'd1;
  localparam [3:0] ALU_SLL = 4'd2;
  localparam [3:0] ALU_SLT = 4'd3;
  localparam [3:0] ALU_SLTU = 4'd4;
  localparam [3:0] ALU_XOR = 4'd5;
  localparam [3:0] ALU_SRL = 4'd6;
  localparam [3:0] ALU_SRA = 4'd7;
  localparam [3:0] ALU_OR = 4'd8;
  localparam [3:0] ALU_AND = 4'd9;

  wire [4:0] shamt = op_b[4:0];
  wire       less_unsigned = (op_a < op_b);
  wire       less_signed = ($signed(op_a) < $signed(op_b));

  always @(*) begin
    case (alu_op)
      ALU_ADD:  result = op_a + op_b;
      ALU_SUB:  result = op_a - op_b;
      ALU_SLL:  result = op_a << shamt;
      ALU_SLT:  result = {31'd0, less_signed};
      ALU_SLTU: result = {31'd0, less_unsigned};
      ALU_XOR:  result = op_a ^ op_b;
      ALU_SRL:  result = op_a >> shamt;
      ALU_SRA:  result = $unsigned($signed(op_a) >>> shamt);
      ALU_OR:   result = op_a | op_b;
      ALU_AND:  result = op_a & op_b;
      default:  result = op_a + op_b;
    endcase
  end

  // BRANCH COMPARE
  wire equal = (cmp_a == cmp_b);
  wire cmp_less_unsigned = (cmp_a < cmp_b);
  wire cmp_less_signed = ($signed(cmp_a) < $signed(cmp_b));

  always @(*) begin
    case (branch_op)
      3'b000:  branch_taken = equal;
      3'b001:  branch_taken = !equal;
      3'b100:  branch_taken = cmp_less_signed;
      3'b101:  branch_taken = !cmp_less_signed;
      3'b110:  branch_taken = cmp_less_unsigned;
      default: branch_taken = !cmp_less_unsigned;
    endcase
  end

endmodule
