// Read-modify-write result for AMOs and sub-word writes.
`include "tri_defs.vh"

module tri_amo_alu (
    input  wire [  `TRI_OP_W-1:0] op,
    input  wire [            3:0] be,
    input  wire [`TRI_DATA_W-1:0] old_data,
    input  wire [`TRI_DATA_W-1:0] operand,
    output reg  [`TRI_DATA_W-1:0] result
);

  localparam DATA_W = `TRI_DATA_W;

  // BYTE MERGE
  wire [DATA_W-1:0] byte_mask = {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
  wire [DATA_W-1:0] merged = (operand & byte_mask) | (old_data & ~byte_mask);

  // COMPARE
  wire old_less_signed = $signed(old_data) < $signed(operand);
  wire old_less_unsigned = old_data < operand;

  always @(*) begin
    case (op)
      `TRI_OP_AMOSWAP: result = operand;
      `TRI_OP_AMOADD:  result = old_data + operand;
      `TRI_OP_AMOXOR:  result = old_data ^ operand;
      `TRI_OP_AMOAND:  result = old_data & operand;
      `TRI_OP_AMOOR:   result = old_data | operand;
      `TRI_OP_AMOMIN:  result = old_less_signed ? old_data : operand;
      `TRI_OP_AMOMAX:  result = old_less_signed ? operand : old_data;
      `TRI_OP_AMOMINU: result = old_less_unsigned ? old_data : operand;
      `TRI_OP_AMOMAXU: result = old_less_unsigned ? operand : old_data;
      default:         result = merged;
    endcase
  end

endmodule
