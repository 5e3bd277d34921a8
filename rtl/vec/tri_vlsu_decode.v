// Decode of a vector load or store into its access form, element sizes and register groups.
`include "tri_vec_defs.vh"

module tri_vlsu_decode (
    input  wire [             31:0] instr,
    input  wire [             31:0] vtype,
    input  wire [`TRI_VEC_VL_W-1:0] vl,
    input  wire [              1:0] base_low,
    output wire                     store,
    output wire                     masked,
    output wire                     strided,
    output wire                     indexed,
    output wire                     fault_first,
    output wire                     packing,
    output wire [              2:0] fields,
    output wire [              1:0] eew_log,
    output wire [              1:0] index_eew_log,
    output wire [              1:0] field_regs_log,
    output wire [`TRI_VEC_VL_W-1:0] evl,
    output wire [              3:0] data_regs,
    output wire [              3:0] index_regs
);

  // WIDTH ENCODINGS (funct3)
  localparam [2:0] Width16 = 3'b101;
  localparam [2:0] Width32 = 3'b110;

  // ADDRESSING MODES (mop)
  localparam [1:0] MopUnit = 2'b00;
  localparam [1:0] MopStrided = 2'b10;

  // UNIT-STRIDE VARIANTS (lumop, sumop)
  localparam [4:0] UmopWhole = 5'b01000;
  localparam [4:0] UmopMask = 5'b01011;
  localparam [4:0] UmopFirst = 5'b10000;

  // FIELDS
  wire [6:0] opcode = instr[`TRI_VOPCODE_LSB+:7];
  wire [2:0] width = instr[`TRI_VFUNCT3_LSB+:3];
  wire [4:0] umop = instr[`TRI_VVS2_LSB+:5];
  wire       vm = instr[`TRI_VVM_BIT];
  wire [1:0] mop = instr[`TRI_VMOP_LSB+:2];
  wire [2:0] nf = instr[`TRI_VNF_LSB+:3];
  wire [2:0] vlmul = vtype[`TRI_VTYPE_VLMUL_LSB+:`TRI_VTYPE_VLMUL_W];
  wire [1:0] vsew = vtype[`TRI_VTYPE_VSEW_LSB+:2];

  wire       unit = (mop == MopUnit);
  wire       whole = unit && (umop == UmopWhole);
  wire       mask_form = unit && (umop == UmopMask);
  wire [1:0] width_log = (width == Width32) ? 2'd2 : (width == Width16) ? 2'd1 : 2'd0;

  assign store = (opcode == `TRI_OPC_STORE_FP);
  assign masked = ~vm;
  assign strided = (mop == MopStrided);
  assign indexed = mop[0];
  assign fault_first = unit && (umop == UmopFirst) && ~store;

  // ELEMENT SIZES
  // Indexed accesses move data at SEW and take the width field as the index size.
  assign eew_log = indexed ? vsew : mask_form ? 2'd0 : width_log;
  assign index_eew_log = width_log;

  // Whole-register and mask accesses are one field of contiguous bytes.
  assign fields = (whole || mask_form) ? 3'd0 : nf;
  assign packing = unit && (fields == 3'd0) && ((base_low & ((2'd1 << eew_log) - 2'd1)) == 2'd0);

  // REGISTER GROUPS
  // EMUL = EEW / SEW * LMUL in log2 registers, fractional groups taking one register.
  wire signed [3:0] lmul_signed = {vlmul[2], vlmul};
  wire signed [3:0] data_emul = indexed ? lmul_signed : lmul_signed + $signed(
      {2'b00, width_log}
  ) - $signed(
      {2'b00, vsew}
  );

  assign field_regs_log = data_emul[3] ? 2'd0 : data_emul[1:0];

  // ELEMENT COUNT
  wire [3:0] whole_regs = {1'b0, nf} + 4'd1;
  wire [`TRI_VEC_VL_W-1:0] whole_count = {whole_regs, 4'd0} >> eew_log;
  wire [`TRI_VEC_VL_W:0] mask_round = {1'b0, vl} + 9'd7;

  assign evl = whole ? whole_count : mask_form ? {2'd0, mask_round[`TRI_VEC_VL_W:3]} : vl;

  // REGISTERS READ
  // Only the registers that hold body elements are read, from the first of each group.
  wire [10:0] data_bytes = {3'b000, evl} << eew_log;
  wire [10:0] index_bytes = {3'b000, evl} << index_eew_log;
  wire [10:0] data_round = data_bytes + 11'd15;
  wire [10:0] index_round = index_bytes + 11'd15;

  assign data_regs  = data_round[7:4];
  assign index_regs = indexed ? index_round[7:4] : 4'd0;

  /* verilator lint_off UNUSEDSIGNAL */  // legal encodings keep EMUL in range and the byte counts below 256
  wire unused_decode = ^{instr[28], instr[19:7], vtype[31:5], data_emul[2], data_round[10:8],
                         data_round[3:0], index_round[10:8], index_round[3:0], mask_round[2:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
