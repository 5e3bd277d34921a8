// Decode of one vector instruction into its unit, operand placement and register reservations.
`include "tri_vec_defs.vh"

module tri_vec_decode (
    input  wire [                  31:0] instr,
    input  wire [                   2:0] vlmul,
    input  wire [     `TRI_SEW_W-1:0]    sew,
    input  wire [   `TRI_VEC_VL_W-1:0]   vl,
    input  wire [   `TRI_VEC_VL_W-1:0]   vstart,
    input  wire [                  31:0] rs1,
    output reg  [ `TRI_VEC_UNIT_W-1:0]   unit,
    output reg  [  `TRI_VALU_OP_W-1:0]   alu_op,
    output reg  [     `TRI_VFORM_W-1:0]  form,
    output reg                           use_vs2,
    output reg                           use_vs1,
    output reg                           ext_signed,
    output reg                           mask_en,
    output reg                           v0_data,
    output reg                           fxp,
    output reg                           md_div,
    output reg                           md_wide,
    output reg                           md_vd_read,
    output wire [   `TRI_VEC_VL_W-1:0]   vl_eff,
    output wire [                  31:0] scalar,
    output wire [                  31:0] pend_write,
    output wire [                  31:0] pend_read,
    output wire                          no_work,
    output wire                          src_overlap
);

  // FIELDS
  wire [ 6:0] opcode = instr[`TRI_VOPCODE_LSB+:7];
  wire [ 4:0] vd = instr[`TRI_VVD_LSB+:5];
  wire [ 2:0] funct3 = instr[`TRI_VFUNCT3_LSB+:3];
  wire [ 4:0] vs1 = instr[`TRI_VVS1_LSB+:5];
  wire [ 4:0] vs2 = instr[`TRI_VVS2_LSB+:5];
  wire        vm = instr[`TRI_VVM_BIT];
  wire [ 5:0] funct6 = instr[`TRI_VFUNCT6_LSB+:6];
  wire        indexed = instr[`TRI_VMOP_LSB];

  wire        is_opi = (funct3 == `TRI_OPIVV) || (funct3 == `TRI_OPIVX) || (funct3 == `TRI_OPIVI);
  wire        is_opm = (funct3 == `TRI_OPMVV) || (funct3 == `TRI_OPMVX);
  wire        vec_b = (funct3 == `TRI_OPIVV) || (funct3 == `TRI_OPMVV);
  wire        is_mem = (opcode == `TRI_OPC_LOAD_FP) || (opcode == `TRI_OPC_STORE_FP);
  wire        is_store = (opcode == `TRI_OPC_STORE_FP);
  wire        whole_move = is_opi && (funct6 == `TRI_VI_SMUL_MVNR) && (funct3 == `TRI_OPIVI);

  // SCALAR OPERAND
  // Slides, vrgather and shifts take the 5-bit immediate unsigned.
  wire        imm_unsigned = (funct6 == `TRI_VI_RGATHER) || (funct6 == `TRI_VI_SLIDEUP) ||
      (funct6 == `TRI_VI_SLIDEDOWN) || (funct6 == `TRI_VI_SLL) || (funct6 == `TRI_VI_SRL) ||
      (funct6 == `TRI_VI_SRA) || (funct6 == `TRI_VI_SSRL) || (funct6 == `TRI_VI_SSRA) ||
      (funct6 == `TRI_VI_NSRL) || (funct6 == `TRI_VI_NSRA) || (funct6 == `TRI_VI_NCLIPU) ||
      (funct6 == `TRI_VI_NCLIP);
  wire [31:0] imm = imm_unsigned ? {27'd0, vs1} : {{27{vs1[4]}}, vs1};

  assign scalar = (funct3 == `TRI_OPIVI) ? imm : rs1;

  // UNIT AND CONTROLS
  always @(*) begin
    unit       = `TRI_VEC_UNIT_ALU;
    alu_op     = `TRI_VALU_MOVA;
    form       = `TRI_VFORM_NORMAL;
    use_vs2    = 1'b1;
    use_vs1    = vec_b;
    ext_signed = 1'b0;
    mask_en    = ~vm;
    v0_data    = 1'b0;
    fxp        = 1'b0;
    md_div     = 1'b0;
    md_wide    = 1'b0;
    md_vd_read = 1'b0;
    if (is_mem) begin
      unit = `TRI_VEC_UNIT_VLSU;
    end else if (is_opi) begin
      case (funct6)
        `TRI_VI_ADD:  alu_op = `TRI_VALU_ADD;
        `TRI_VI_SUB:  alu_op = `TRI_VALU_SUB;
        `TRI_VI_RSUB: alu_op = `TRI_VALU_RSUB;
        `TRI_VI_MINU: alu_op = `TRI_VALU_MINU;
        `TRI_VI_MIN:  alu_op = `TRI_VALU_MIN;
        `TRI_VI_MAXU: alu_op = `TRI_VALU_MAXU;
        `TRI_VI_MAX:  alu_op = `TRI_VALU_MAX;
        `TRI_VI_AND:  alu_op = `TRI_VALU_AND;
        `TRI_VI_OR:   alu_op = `TRI_VALU_OR;
        `TRI_VI_XOR:  alu_op = `TRI_VALU_XOR;
        `TRI_VI_SLL:  alu_op = `TRI_VALU_SLL;
        `TRI_VI_SRL:  alu_op = `TRI_VALU_SRL;
        `TRI_VI_SRA:  alu_op = `TRI_VALU_SRA;
        `TRI_VI_RGATHER, `TRI_VI_SLIDEUP, `TRI_VI_SLIDEDOWN, `TRI_VI_WREDSUMU, `TRI_VI_WREDSUM: begin
          unit = `TRI_VEC_UNIT_PERM;
        end
        `TRI_VI_ADC: begin
          alu_op  = `TRI_VALU_ADC;
          mask_en = 1'b0;
          v0_data = 1'b1;
        end
        `TRI_VI_SBC: begin
          alu_op  = `TRI_VALU_SBC;
          mask_en = 1'b0;
          v0_data = 1'b1;
        end
        `TRI_VI_MADC: begin
          alu_op  = `TRI_VALU_MADC;
          form    = `TRI_VFORM_MASK;
          mask_en = 1'b0;
          v0_data = ~vm;
        end
        `TRI_VI_MSBC: begin
          alu_op  = `TRI_VALU_MSBC;
          form    = `TRI_VFORM_MASK;
          mask_en = 1'b0;
          v0_data = ~vm;
        end
        `TRI_VI_MERGE: begin
          alu_op  = vm ? `TRI_VALU_MOVB : `TRI_VALU_MERGE;
          use_vs2 = ~vm;
          mask_en = 1'b0;
          v0_data = ~vm;
        end
        `TRI_VI_MSEQ, `TRI_VI_MSNE, `TRI_VI_MSLTU, `TRI_VI_MSLT, `TRI_VI_MSLEU, `TRI_VI_MSLE,
            `TRI_VI_MSGTU, `TRI_VI_MSGT: begin
          alu_op = `TRI_VALU_MSEQ + {2'd0, funct6[2:0]};
          form   = `TRI_VFORM_MASK;
        end
        `TRI_VI_SADDU, `TRI_VI_SADD, `TRI_VI_SSUBU, `TRI_VI_SSUB, `TRI_VI_SSRL, `TRI_VI_SSRA: begin
          fxp = 1'b1;
        end
        `TRI_VI_NSRL: begin
          alu_op = `TRI_VALU_SRL;
          form   = `TRI_VFORM_NARROW;
        end
        `TRI_VI_NSRA: begin
          alu_op = `TRI_VALU_SRA;
          form   = `TRI_VFORM_NARROW;
        end
        `TRI_VI_NCLIPU, `TRI_VI_NCLIP: begin
          fxp  = 1'b1;
          form = `TRI_VFORM_NARROW;
        end
        `TRI_VI_SMUL_MVNR: begin
          if (whole_move) begin
            alu_op  = `TRI_VALU_MOVA;
            mask_en = 1'b0;
          end else begin
            unit = `TRI_VEC_UNIT_MD;
          end
        end
        default: alu_op = `TRI_VALU_MOVA;
      endcase
    end else if (is_opm) begin
      case (funct6)
        `TRI_VM_AADDU, `TRI_VM_AADD, `TRI_VM_ASUBU, `TRI_VM_ASUB: fxp = 1'b1;
        `TRI_VM_XUNARY0: begin
          alu_op     = `TRI_VALU_MOVA;
          use_vs1    = 1'b0;
          ext_signed = vs1[0];
          form       = vs1[1] ? `TRI_VFORM_EXT2 : `TRI_VFORM_EXT4;
        end
        `TRI_VM_DIVU, `TRI_VM_DIV, `TRI_VM_REMU, `TRI_VM_REM: begin
          unit   = `TRI_VEC_UNIT_MD;
          md_div = 1'b1;
        end
        `TRI_VM_MULHU, `TRI_VM_MUL, `TRI_VM_MULHSU, `TRI_VM_MULH: begin
          unit = `TRI_VEC_UNIT_MD;
        end
        `TRI_VM_MADD, `TRI_VM_NMSUB, `TRI_VM_MACC, `TRI_VM_NMSAC: begin
          unit       = `TRI_VEC_UNIT_MD;
          md_vd_read = 1'b1;
        end
        `TRI_VM_WADDU, `TRI_VM_WADD, `TRI_VM_WSUBU, `TRI_VM_WSUB: begin
          alu_op     = funct6[1] ? `TRI_VALU_SUB : `TRI_VALU_ADD;
          form       = `TRI_VFORM_WIDE;
          ext_signed = funct6[0];
        end
        `TRI_VM_WADDU_W, `TRI_VM_WADD_W, `TRI_VM_WSUBU_W, `TRI_VM_WSUB_W: begin
          alu_op     = funct6[1] ? `TRI_VALU_SUB : `TRI_VALU_ADD;
          form       = `TRI_VFORM_WIDE_W;
          ext_signed = funct6[0];
        end
        `TRI_VM_WMULU, `TRI_VM_WMULSU, `TRI_VM_WMUL: begin
          unit    = `TRI_VEC_UNIT_MD;
          md_wide = 1'b1;
        end
        `TRI_VM_WMACCU, `TRI_VM_WMACC, `TRI_VM_WMACCUS, `TRI_VM_WMACCSU: begin
          unit       = `TRI_VEC_UNIT_MD;
          md_wide    = 1'b1;
          md_vd_read = 1'b1;
        end
        default: unit = `TRI_VEC_UNIT_PERM;
      endcase
    end
  end

  // EFFECTIVE VECTOR LENGTH
  // A whole-register move copies nr registers whatever vl is.
  wire [3:0] move_regs = {1'b0, vs1[2:0]} + 4'd1;
  wire [`TRI_VEC_VL_W-1:0] move_evl = {move_regs, 4'd0} >> sew;

  assign vl_eff  = whole_move ? move_evl : vl;
  assign no_work = ((unit == `TRI_VEC_UNIT_ALU) || (unit == `TRI_VEC_UNIT_MD)) && (vstart >= vl_eff);

  // GROUP SIZES (log2 of the register count)
  reg signed [3:0] lmul_log;
  always @(*) begin
    case (vlmul)
      `TRI_VLMUL_2:  lmul_log = 4'sd1;
      `TRI_VLMUL_4:  lmul_log = 4'sd2;
      `TRI_VLMUL_8:  lmul_log = 4'sd3;
      `TRI_VLMUL_F8: lmul_log = -4'sd3;
      `TRI_VLMUL_F4: lmul_log = -4'sd2;
      `TRI_VLMUL_F2: lmul_log = -4'sd1;
      default:       lmul_log = 4'sd0;
    endcase
  end

  wire signed [3:0] move_log = vs1[2] ? 4'sd3 : vs1[1] ? 4'sd2 : vs1[0] ? 4'sd1 : 4'sd0;
  wire signed [3:0] ei16_log = lmul_log + 4'sd1 - $signed({2'b00, sew});

  reg signed  [3:0] vd_log;
  reg signed  [3:0] vs2_log;
  reg signed  [3:0] vs1_log;
  always @(*) begin
    vd_log  = lmul_log;
    vs2_log = lmul_log;
    vs1_log = lmul_log;
    if (whole_move) begin
      vd_log  = move_log;
      vs2_log = move_log;
    end else if (unit == `TRI_VEC_UNIT_MD) begin
      vd_log = md_wide ? lmul_log + 4'sd1 : lmul_log;
    end else if (unit == `TRI_VEC_UNIT_PERM) begin
      vs1_log = (lmul_log > ei16_log) ? lmul_log : ei16_log;
    end else begin
      case (form)
        `TRI_VFORM_WIDE: vd_log = lmul_log + 4'sd1;
        `TRI_VFORM_WIDE_W: begin
          vd_log  = lmul_log + 4'sd1;
          vs2_log = lmul_log + 4'sd1;
        end
        `TRI_VFORM_NARROW: vs2_log = lmul_log + 4'sd1;
        `TRI_VFORM_EXT2:   vs2_log = lmul_log - 4'sd1;
        `TRI_VFORM_EXT4:   vs2_log = lmul_log - 4'sd2;
        `TRI_VFORM_MASK:   vd_log = 4'sd0;
        default:           vd_log = lmul_log;
      endcase
    end
  end

  function [31:0] count_mask;
    input [4:0] base;
    input [3:0] regs;
    reg [7:0] fill;
    begin
      case (regs)
        4'd1:    fill = 8'h01;
        4'd2:    fill = 8'h03;
        4'd3:    fill = 8'h07;
        4'd4:    fill = 8'h0f;
        4'd5:    fill = 8'h1f;
        4'd6:    fill = 8'h3f;
        4'd7:    fill = 8'h7f;
        default: fill = 8'hff;
      endcase
      count_mask = {24'd0, fill} << base;
    end
  endfunction

  // A group of 2^log2_regs registers, at least one and at most eight
  function [31:0] group_mask;
    input [4:0] base;
    input signed [3:0] log2_regs;
    begin
      if (log2_regs >= 4'sd3) begin
        group_mask = count_mask(base, 4'd8);
      end else if (log2_regs > 4'sd0) begin
        group_mask = count_mask(base, 4'd1 << log2_regs[1:0]);
      end else begin
        group_mask = count_mask(base, 4'd1);
      end
    end
  endfunction

  // MEMORY FOOTPRINT
  // The core has already rejected every illegal EEW, EMUL and field count, so the data group
  // is at most eight registers here.
  localparam [2:0] WIDTH_16 = 3'b101;
  localparam [2:0] WIDTH_32 = 3'b110;
  localparam [4:0] LUMOP_WHOLE = 5'b01000;
  localparam [4:0] LUMOP_MASK = 5'b01011;

  wire [2:0] fields_minus_one = instr[`TRI_VNF_LSB+:3];
  wire       unit_stride = instr[`TRI_VMOP_LSB+:2] == 2'b00;
  wire       whole_mem = unit_stride && (vs2 == LUMOP_WHOLE);
  wire       mask_mem = unit_stride && (vs2 == LUMOP_MASK);
  wire signed [3:0] eew_log = (funct3 == WIDTH_32) ? 4'sd2 : (funct3 == WIDTH_16) ? 4'sd1 : 4'sd0;
  wire signed [3:0] eew_emul_log = lmul_log + eew_log - $signed({2'b00, sew});
  wire signed [3:0] data_emul_log = indexed ? lmul_log : eew_emul_log;
  wire [1:0] field_log = (data_emul_log > 4'sd0) ? data_emul_log[1:0] : 2'd0;
  wire [6:0] data_regs_wide = {3'd0, {1'b0, fields_minus_one} + 4'd1} << field_log;
  wire [3:0] data_regs = whole_mem ? {1'b0, fields_minus_one} + 4'd1 :
      mask_mem ? 4'd1 : (data_regs_wide > 7'd8) ? 4'd8 : data_regs_wide[3:0];

  // RESERVATIONS
  wire [31:0] v0_mask = (mask_en || v0_data) ? 32'd1 : 32'd0;
  wire [31:0] mem_vd = count_mask(vd, data_regs);
  wire [31:0] mem_index = indexed ? group_mask(vs2, eew_emul_log) : 32'd0;
  wire [31:0] arith_write = group_mask(vd, vd_log);
  wire [31:0] vs2_read = use_vs2 ? group_mask(vs2, vs2_log) : 32'd0;
  wire [31:0] vs1_read = (use_vs1 || (unit == `TRI_VEC_UNIT_PERM)) ? group_mask(vs1, vs1_log) : 32'd0;
  wire [31:0] arith_read = vs2_read | vs1_read;

  // Source groups of different sizes may overlap. Their registers are then released only when
  // the instruction is done, because the two operands reach a shared register at different steps.
  assign src_overlap = |(vs2_read & vs1_read);

  assign pend_write = is_mem ? (is_store ? 32'd0 : mem_vd) : (no_work ? 32'd0 : arith_write);
  assign pend_read  = is_mem ? ((is_store ? mem_vd : 32'd0) | mem_index | v0_mask) :
      (no_work ? 32'd0 : (arith_read | v0_mask));

endmodule
