// One element of the vector ALU at a fixed width.
`include "tri_vec_defs.vh"

module tri_vec_alu_elem #(
    parameter integer W = 8
) (
    input  wire [`TRI_VALU_OP_W-1:0] op,
    input  wire [             W-1:0] a,
    input  wire [             W-1:0] b,
    input  wire                      mbit,
    output reg  [             W-1:0] result,
    output reg                       flag
);

  localparam integer SHIFT_W = (W == 8) ? 3 : (W == 16) ? 4 : 5;

  // ADD AND SUBTRACT
  // vrsub swaps the operands; vadc and vsbc take v0 as carry or borrow.
  wire           reverse = (op == `TRI_VALU_RSUB);
  wire [W-1:0]   x = reverse ? b : a;
  wire [W-1:0]   y = reverse ? a : b;
  wire           carry_in = ((op == `TRI_VALU_ADC) || (op == `TRI_VALU_MADC)) && mbit;
  wire           borrow_in = ((op == `TRI_VALU_SBC) || (op == `TRI_VALU_MSBC)) && mbit;
  wire [W:0]     sum = {1'b0, x} + {1'b0, y} + {{W{1'b0}}, carry_in};
  wire [W:0]     diff = {1'b0, x} - {1'b0, y} - {{W{1'b0}}, borrow_in};

  // COMPARE
  wire           equal = (a == b);
  wire           less_u = diff[W];
  wire           less_s = (a[W-1] ^ b[W-1]) ? a[W-1] : diff[W];

  // SHIFT
  wire [SHIFT_W-1:0] amount = b[SHIFT_W-1:0];
  wire [W-1:0]   shl = a << amount;
  wire [W-1:0]   shr = a >> amount;
  wire [W-1:0]   sha = $signed(a) >>> amount;

  always @(*) begin
    flag = 1'b0;
    case (op)
      `TRI_VALU_ADD, `TRI_VALU_ADC:  result = sum[W-1:0];
      `TRI_VALU_SUB, `TRI_VALU_RSUB, `TRI_VALU_SBC: result = diff[W-1:0];
      `TRI_VALU_AND:  result = a & b;
      `TRI_VALU_OR:   result = a | b;
      `TRI_VALU_XOR:  result = a ^ b;
      `TRI_VALU_SLL:  result = shl;
      `TRI_VALU_SRL:  result = shr;
      `TRI_VALU_SRA:  result = sha;
      `TRI_VALU_MINU: result = less_u ? a : b;
      `TRI_VALU_MIN:  result = less_s ? a : b;
      `TRI_VALU_MAXU: result = less_u ? b : a;
      `TRI_VALU_MAX:  result = less_s ? b : a;
      `TRI_VALU_MERGE: result = mbit ? b : a;
      `TRI_VALU_MOVB: result = b;
      default:        result = a;
    endcase
    case (op)
      `TRI_VALU_MADC:  flag = sum[W];
      `TRI_VALU_MSBC:  flag = diff[W];
      `TRI_VALU_MSEQ:  flag = equal;
      `TRI_VALU_MSNE:  flag = ~equal;
      `TRI_VALU_MSLTU: flag = less_u;
      `TRI_VALU_MSLT:  flag = less_s;
      `TRI_VALU_MSLEU: flag = less_u | equal;
      `TRI_VALU_MSLE:  flag = less_s | equal;
      `TRI_VALU_MSGTU: flag = ~(less_u | equal);
      `TRI_VALU_MSGT:  flag = ~(less_s | equal);
      default:         flag = 1'b0;
    endcase
  end

endmodule
