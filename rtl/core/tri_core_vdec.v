// Decodes the vector encodings and checks them against vtype, vstart and mstatus.VS.
module tri_core_vdec #(
    parameter ENABLE_VECTOR = 1,
    parameter ENABLE_VLSU   = 0
) (
    input  wire [31:0] instr,
    input  wire        vs_off,
    input  wire        vill,
    input  wire [ 1:0] vsew,
    input  wire [ 2:0] vlmul,
    input  wire        vstart_zero,
    output wire        vector,
    output reg         illegal,
    output reg         vset,
    output reg         memory,
    output reg         mem_store,
    output reg         mem_indexed,
    output reg         mem_strided,
    output reg         mem_whole,
    output reg         mem_mask,
    output reg         mem_first,
    output reg         uses_rs1,
    output reg         uses_rs2,
    output reg         writes_rd,
    output reg         scalar_result
);

  // OPCODES
  localparam [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam [6:0] OPC_STORE_FP = 7'b0100111;
  localparam [6:0] OPC_OP_V = 7'b1010111;

  // OP-V CATEGORIES (funct3)
  localparam [2:0] OPIVV = 3'b000;
  localparam [2:0] OPMVV = 3'b010;
  localparam [2:0] OPIVI = 3'b011;
  localparam [2:0] OPIVX = 3'b100;
  localparam [2:0] OPMVX = 3'b110;
  localparam [2:0] OPCFG = 3'b111;

  // MEMORY WIDTHS (funct3)
  localparam [2:0] WIDTH_8 = 3'b000;
  localparam [2:0] WIDTH_16 = 3'b101;
  localparam [2:0] WIDTH_32 = 3'b110;

  // MEMORY ADDRESSING MODES (mop)
  localparam [1:0] MOP_UNIT = 2'b00;
  localparam [1:0] MOP_STRIDED = 2'b10;

  // UNIT-STRIDE VARIANTS (lumop, sumop)
  localparam [4:0] UMOP_NORMAL = 5'b00000;
  localparam [4:0] UMOP_WHOLE = 5'b01000;
  localparam [4:0] UMOP_MASK = 5'b01011;
  localparam [4:0] UMOP_FIRST = 5'b10000;

  // OPERAND SHAPES
  localparam [4:0] SHAPE_NONE = 5'd0;
  localparam [4:0] SHAPE_SSS = 5'd1;
  localparam [4:0] SHAPE_CARRY = 5'd2;
  localparam [4:0] SHAPE_MERGE = 5'd3;
  localparam [4:0] SHAPE_MSS = 5'd4;
  localparam [4:0] SHAPE_DSS = 5'd5;
  localparam [4:0] SHAPE_DDS = 5'd6;
  localparam [4:0] SHAPE_SDS = 5'd7;
  localparam [4:0] SHAPE_RED = 5'd8;
  localparam [4:0] SHAPE_WRED = 5'd9;
  localparam [4:0] SHAPE_MASK = 5'd10;
  localparam [4:0] SHAPE_TO_X = 5'd11;
  localparam [4:0] SHAPE_FROM_X = 5'd12;
  localparam [4:0] SHAPE_POP = 5'd13;
  localparam [4:0] SHAPE_SET_FIRST = 5'd14;
  localparam [4:0] SHAPE_IOTA = 5'd15;
  localparam [4:0] SHAPE_VID = 5'd16;
  localparam [4:0] SHAPE_EXT2 = 5'd17;
  localparam [4:0] SHAPE_EXT4 = 5'd18;
  localparam [4:0] SHAPE_GATHER = 5'd19;
  localparam [4:0] SHAPE_GATHER16 = 5'd20;
  localparam [4:0] SHAPE_SLIDE_UP = 5'd21;
  localparam [4:0] SHAPE_SLIDE_DOWN = 5'd22;
  localparam [4:0] SHAPE_COMPRESS = 5'd23;
  localparam [4:0] SHAPE_WHOLE_MOVE = 5'd24;

  // VLMUL AND SEW ENCODINGS
  localparam [2:0] LMUL_8 = 3'b011;
  localparam [1:0] SEW_8 = 2'd0;
  localparam [1:0] SEW_32 = 2'd2;

  // FIELDS
  wire [6:0] opcode = instr[6:0];
  wire [2:0] funct3 = instr[14:12];
  wire [5:0] funct6 = instr[31:26];
  wire       vm = instr[25];
  wire [4:0] vs2 = instr[24:20];
  wire [4:0] vs1 = instr[19:15];
  wire [4:0] vd = instr[11:7];
  wire [2:0] nf = instr[31:29];
  wire       mew = instr[28];
  wire [1:0] mop = instr[27:26];

  wire       is_op_v = (opcode == OPC_OP_V);
  wire       is_mem_width = (funct3 == WIDTH_8) || (funct3[2] && funct3 != 3'b100);
  wire       is_vmem = (opcode == OPC_LOAD_FP || opcode == OPC_STORE_FP) && is_mem_width;

  assign vector = is_op_v || is_vmem;

  // GROUP SIZES (log2 of registers, fractional groups count as one register)
  wire       lmul_fraction = vlmul[2];
  wire [1:0] group_log = lmul_fraction ? 2'd0 : vlmul[1:0];
  wire [1:0] wide_log = lmul_fraction ? 2'd0 : vlmul[1:0] + 2'd1;
  wire       wide_ok = (vsew != SEW_32) && (vlmul != LMUL_8);

  function automatic aligned(input [2:0] reg_index, input [1:0] size_log);
    begin
      case (size_log)
        2'd0:    aligned = 1'b1;
        2'd1:    aligned = (reg_index[0] == 1'b0);
        2'd2:    aligned = (reg_index[1:0] == 2'b00);
        default: aligned = (reg_index[2:0] == 3'b000);
      endcase
    end
  endfunction

  // Both groups are aligned to their sizes, so they overlap when they share the larger block.
  function automatic overlap(input [4:0] a, input [4:0] b, input [1:0] size_log);
    begin
      case (size_log)
        2'd0:    overlap = (a == b);
        2'd1:    overlap = (a[4:1] == b[4:1]);
        2'd2:    overlap = (a[4:2] == b[4:2]);
        default: overlap = (a[4:3] == b[4:3]);
      endcase
    end
  endfunction

  // A widening source may overlap only the upper half of a destination of two or more registers.
  function automatic widen_clash(input [4:0] dest, input [4:0] source);
    reg [4:0] upper_half;
    begin
      upper_half  = dest + ({4'd0, 1'b1} << group_log);
      widen_clash = overlap(dest, source, wide_log) && (lmul_fraction || source != upper_half);
    end
  endfunction

  // OP-V SHAPE TABLE
  reg [4:0] shape;
  reg       scalar_operand;

  always @(*) begin
    shape          = SHAPE_NONE;
    scalar_operand = (funct3 == OPIVX) || (funct3 == OPMVX);
    case (funct3)
      OPIVV, OPIVX, OPIVI: begin
        case (funct6)
          6'b000000, 6'b001001, 6'b001010, 6'b001011: shape = SHAPE_SSS;
          6'b000010, 6'b000100, 6'b000101, 6'b000110, 6'b000111, 6'b100010, 6'b100011: begin
            shape = (funct3 != OPIVI) ? SHAPE_SSS : SHAPE_NONE;
          end
          6'b000011: shape = (funct3 != OPIVV) ? SHAPE_SSS : SHAPE_NONE;
          6'b001100: shape = SHAPE_GATHER;
          6'b001110: begin
            shape = (funct3 == OPIVV) ? SHAPE_GATHER16 : SHAPE_SLIDE_UP;
          end
          6'b001111: shape = (funct3 != OPIVV) ? SHAPE_SLIDE_DOWN : SHAPE_NONE;
          6'b010000: shape = !vm ? SHAPE_CARRY : SHAPE_NONE;
          6'b010010: shape = (!vm && funct3 != OPIVI) ? SHAPE_CARRY : SHAPE_NONE;
          6'b010001: shape = SHAPE_MSS;
          6'b010011: shape = (funct3 != OPIVI) ? SHAPE_MSS : SHAPE_NONE;
          6'b010111: begin
            if (!vm) begin
              shape = SHAPE_MERGE;
            end else if (vs2 == 5'd0) begin
              shape = SHAPE_SSS;
            end
          end
          6'b011000, 6'b011001, 6'b011100, 6'b011101: shape = SHAPE_MSS;
          6'b011010, 6'b011011: shape = (funct3 != OPIVI) ? SHAPE_MSS : SHAPE_NONE;
          6'b011110, 6'b011111: shape = (funct3 != OPIVV) ? SHAPE_MSS : SHAPE_NONE;
          6'b100000, 6'b100001, 6'b100101, 6'b101000, 6'b101001, 6'b101010, 6'b101011: begin
            shape = SHAPE_SSS;
          end
          6'b100111: begin
            if (funct3 != OPIVI) begin
              shape = SHAPE_SSS;
            end else if (vm && (vs1 == 5'd0 || vs1 == 5'd1 || vs1 == 5'd3 || vs1 == 5'd7)) begin
              shape = SHAPE_WHOLE_MOVE;
            end
          end
          6'b101100, 6'b101101, 6'b101110, 6'b101111: shape = SHAPE_SDS;
          6'b110000, 6'b110001: shape = (funct3 == OPIVV) ? SHAPE_WRED : SHAPE_NONE;
          default: shape = SHAPE_NONE;
        endcase
      end

      OPMVV, OPMVX: begin
        case (funct6)
          6'b000000, 6'b000001, 6'b000010, 6'b000011, 6'b000100, 6'b000101, 6'b000110, 6'b000111:
          shape = (funct3 == OPMVV) ? SHAPE_RED : SHAPE_NONE;
          6'b001000, 6'b001001, 6'b001010, 6'b001011: shape = SHAPE_SSS;
          6'b001110: shape = (funct3 == OPMVX) ? SHAPE_SLIDE_UP : SHAPE_NONE;
          6'b001111: shape = (funct3 == OPMVX) ? SHAPE_SLIDE_DOWN : SHAPE_NONE;
          6'b010000: begin
            if (funct3 == OPMVV) begin
              if (vm && vs1 == 5'b00000) begin
                shape = SHAPE_TO_X;
              end else if (vs1 == 5'b10000 || vs1 == 5'b10001) begin
                shape = SHAPE_POP;
              end
            end else if (vm && vs2 == 5'd0) begin
              shape = SHAPE_FROM_X;
            end
          end
          6'b010010: begin
            if (funct3 == OPMVV && (vs1 == 5'b00110 || vs1 == 5'b00111)) begin
              shape = SHAPE_EXT2;
            end else if (funct3 == OPMVV && (vs1 == 5'b00100 || vs1 == 5'b00101)) begin
              shape = SHAPE_EXT4;
            end
          end
          6'b010100: begin
            if (funct3 == OPMVV && (vs1 == 5'b00001 || vs1 == 5'b00010 || vs1 == 5'b00011)) begin
              shape = SHAPE_SET_FIRST;
            end else if (funct3 == OPMVV && vs1 == 5'b10000) begin
              shape = SHAPE_IOTA;
            end else if (funct3 == OPMVV && vs1 == 5'b10001 && vs2 == 5'd0) begin
              shape = SHAPE_VID;
            end
          end
          6'b010111: shape = (funct3 == OPMVV && vm) ? SHAPE_COMPRESS : SHAPE_NONE;
          6'b011000, 6'b011001, 6'b011010, 6'b011011, 6'b011100, 6'b011101, 6'b011110, 6'b011111:
          shape = (funct3 == OPMVV && vm) ? SHAPE_MASK : SHAPE_NONE;
          6'b100000, 6'b100001, 6'b100010, 6'b100011, 6'b100100, 6'b100101, 6'b100110,
          6'b100111, 6'b101001, 6'b101011, 6'b101101, 6'b101111:
          shape = SHAPE_SSS;
          6'b110000, 6'b110001, 6'b110010, 6'b110011, 6'b111000, 6'b111010, 6'b111011,
          6'b111100, 6'b111101, 6'b111111:
          shape = SHAPE_DSS;
          6'b111110: shape = (funct3 == OPMVX) ? SHAPE_DSS : SHAPE_NONE;
          6'b110100, 6'b110101, 6'b110110, 6'b110111: shape = SHAPE_DDS;
          default: shape = SHAPE_NONE;
        endcase
      end

      default: shape = SHAPE_NONE;
    endcase
  end

  // EXTENSION SOURCE
  // The source group has EMUL = LMUL / factor. A fractional source may not overlap the
  // destination at all, a whole one only as the top part of the destination group.
  wire ext_four = (shape == SHAPE_EXT4);
  wire [1:0] ext_log = ext_four ? ((group_log > 2'd2) ? group_log - 2'd2 : 2'd0) :
                                  ((group_log > 2'd1) ? group_log - 2'd1 : 2'd0);
  wire ext_fraction = lmul_fraction || (ext_four ? (group_log < 2'd2) : (group_log < 2'd1));
  wire [4:0] ext_top = vd + ({4'd0, 1'b1} << group_log) - ({4'd0, 1'b1} << ext_log);
  wire ext_clash = overlap(vd, vs2, group_log) && (ext_fraction || vs2 != ext_top);

  // GATHER INDICES
  // vrgatherei16 reads 16-bit indices with EMUL = 16 / SEW * LMUL.
  reg [1:0] index_log;
  reg index_fits;

  always @(*) begin
    index_fits = 1'b1;
    case (vsew)
      SEW_8: begin
        index_fits = (vlmul != LMUL_8);
        index_log  = lmul_fraction ? 2'd0 : vlmul[1:0] + 2'd1;
      end
      SEW_32:  index_log = (group_log != 2'd0) ? group_log - 2'd1 : 2'd0;
      default: index_log = group_log;
    endcase
  end

  wire [1:0] index_block = (index_log > group_log) ? index_log : group_log;
  wire index_ok = index_fits && aligned(vs1[2:0], index_log) && !overlap(vd, vs1, index_block);

  // WHOLE-REGISTER MOVES
  wire [1:0] whole_log = (vs1 == 5'd0) ? 2'd0 : (vs1 == 5'd1) ? 2'd1 : (vs1 == 5'd3) ? 2'd2 : 2'd3;

  // OP-V OPERAND RULES
  // Register groups that the V extension calls reserved (misaligned, overlapping where it
  // forbids it, v0 as a masked destination) raise an illegal instruction.
  wire vector_vs1 = (funct3 == OPIVV) || (funct3 == OPMVV);
  wire masked_v0 = !vm && (vd == 5'd0);
  reg shape_ok;

  always @(*) begin
    shape_ok = 1'b0;
    case (shape)
      SHAPE_SSS, SHAPE_CARRY, SHAPE_MERGE: begin
        shape_ok = !masked_v0 && aligned(vd[2:0], group_log) && aligned(vs2[2:0], group_log) &&
            (!vector_vs1 || aligned(vs1[2:0], group_log));
      end
      SHAPE_MSS: begin
        shape_ok = aligned(vs2[2:0], group_log) && (vd == vs2 || !overlap(vd, vs2, group_log)) &&
            (!vector_vs1 ||
             (aligned(vs1[2:0], group_log) && (vd == vs1 || !overlap(vd, vs1, group_log))));
      end
      SHAPE_DSS: begin
        shape_ok = wide_ok && !masked_v0 && aligned(vd[2:0], wide_log) &&
            aligned(vs2[2:0], group_log) && !widen_clash(vd, vs2) &&
            (!vector_vs1 || (aligned(vs1[2:0], group_log) && !widen_clash(vd, vs1)));
      end
      SHAPE_DDS: begin
        shape_ok = wide_ok && !masked_v0 && aligned(vd[2:0], wide_log) && aligned(vs2[2:0], wide_log
            ) && (!vector_vs1 || (aligned(vs1[2:0], group_log) && !widen_clash(vd, vs1)));
      end
      SHAPE_SDS: begin
        shape_ok = wide_ok && !masked_v0 && aligned(vd[2:0], group_log) &&
            aligned(vs2[2:0], wide_log) && (vd == vs2 || !overlap(vd, vs2, wide_log)) &&
            (!vector_vs1 || aligned(vs1[2:0], group_log));
      end
      SHAPE_RED: shape_ok = vstart_zero && aligned(vs2[2:0], group_log);
      SHAPE_WRED: shape_ok = vstart_zero && (vsew != SEW_32) && aligned(vs2[2:0], group_log);
      SHAPE_MASK, SHAPE_TO_X, SHAPE_FROM_X: shape_ok = 1'b1;
      SHAPE_POP: shape_ok = vstart_zero;
      SHAPE_SET_FIRST: shape_ok = vstart_zero && !masked_v0 && (vd != vs2);
      SHAPE_IOTA: begin
        shape_ok = vstart_zero && !masked_v0 && aligned(vd[2:0], group_log) &&
            !overlap(vd, vs2, group_log);
      end
      SHAPE_VID: shape_ok = !masked_v0 && aligned(vd[2:0], group_log);
      SHAPE_EXT2: begin
        shape_ok = (vsew != SEW_8) && !masked_v0 && aligned(vd[2:0], group_log) &&
            aligned(vs2[2:0], ext_log) && !ext_clash;
      end
      SHAPE_EXT4: begin
        shape_ok = (vsew == SEW_32) && !masked_v0 && aligned(vd[2:0], group_log) &&
            aligned(vs2[2:0], ext_log) && !ext_clash;
      end
      SHAPE_GATHER: begin
        shape_ok = !masked_v0 && aligned(vd[2:0], group_log) && aligned(vs2[2:0], group_log) &&
            !overlap(vd, vs2, group_log) &&
            (!vector_vs1 || (aligned(vs1[2:0], group_log) && !overlap(vd, vs1, group_log)));
      end
      SHAPE_GATHER16: begin
        shape_ok = !masked_v0 && aligned(vd[2:0], group_log) && aligned(vs2[2:0], group_log) &&
            !overlap(vd, vs2, group_log) && index_ok;
      end
      SHAPE_SLIDE_UP: begin
        shape_ok = !masked_v0 && aligned(vd[2:0], group_log) && aligned(vs2[2:0], group_log) &&
            !overlap(vd, vs2, group_log);
      end
      SHAPE_SLIDE_DOWN: begin
        shape_ok = !masked_v0 && aligned(vd[2:0], group_log) && aligned(vs2[2:0], group_log);
      end
      SHAPE_COMPRESS: begin
        shape_ok = vstart_zero && aligned(vd[2:0], group_log) && aligned(vs2[2:0], group_log) &&
            !overlap(vd, vs2, group_log) && !overlap(vd, vs1, group_log);
      end
      SHAPE_WHOLE_MOVE: begin
        shape_ok = aligned(vd[2:0], whole_log) && aligned(vs2[2:0], whole_log);
      end
      default: shape_ok = 1'b0;
    endcase
  end

  // MEMORY RULES
  // EMUL = EEW / SEW * LMUL, as a signed log2 of registers, must lie in 1/8 .. 8.
  wire [1:0] eew_code = (funct3 == WIDTH_8) ? 2'd0 : (funct3 == WIDTH_16) ? 2'd1 :
                        (funct3 == WIDTH_32) ? 2'd2 : 2'd3;
  wire signed [3:0] lmul_signed = {vlmul[2], vlmul};
  wire signed [3:0] emul_signed = lmul_signed + $signed({2'b00, eew_code}) - $signed({2'b00, vsew});
  wire emul_range = (emul_signed >= -4'sd3) && (emul_signed <= 4'sd3);
  wire [1:0] emul_log = emul_signed[3] ? 2'd0 : emul_signed[1:0];
  wire [3:0] fields = {1'b0, nf} + 4'd1;
  wire [5:0] fields_regs = {2'b00, fields} << emul_log;
  wire [5:0] data_regs = {2'b00, fields} << group_log;
  wire [5:0] last_reg = {1'b0, vd} + fields_regs;
  wire [5:0] last_data_reg = {1'b0, vd} + data_regs;
  wire whole_fields = (nf == 3'd0) || (nf == 3'd1) || (nf == 3'd3) || (nf == 3'd7);
  wire [1:0] whole_fields_log = (nf == 3'd0) ? 2'd0 : (nf == 3'd1) ? 2'd1 : (nf == 3'd3) ? 2'd2 :
                                2'd3;
  wire mem_load = (opcode == OPC_LOAD_FP);
  wire unit_mode = (mop == MOP_UNIT);
  wire indexed_mode = mop[0];
  // An indexed load's data group may overlap its index group only where the V rules allow it.
  wire [1:0] emul_block = (emul_log > group_log) ? emul_log : group_log;
  wire index_clash = (nf != 3'd0 || emul_log != group_log) ? overlap(
      vd, vs2, emul_block
  ) : (vd != vs2 && overlap(
      vd, vs2, group_log
  ));

  reg memory_ok;
  reg memory_vtype;

  always @(*) begin
    memory_vtype = 1'b1;
    memory_ok    = 1'b0;
    if (unit_mode && vs2 == UMOP_WHOLE) begin
      memory_vtype = 1'b0;
      memory_ok    = vm && whole_fields && aligned(vd[2:0], whole_fields_log) && eew_code != 2'd3;
    end else if (unit_mode && vs2 == UMOP_MASK) begin
      memory_ok = vm && (nf == 3'd0) && (funct3 == WIDTH_8);
    end else if (unit_mode && (vs2 == UMOP_NORMAL || (vs2 == UMOP_FIRST && mem_load)) ||
                 mop == MOP_STRIDED) begin
      memory_ok = (eew_code != 2'd3) && emul_range && (fields_regs <= 6'd8) &&
                  (last_reg <= 6'd32) && aligned(vd[2:0], emul_log) && !(mem_load && masked_v0);
    end else if (indexed_mode) begin
      // data at SEW and LMUL, indices at EEW and EMUL
      memory_ok = (eew_code != 2'd3) && emul_range && (data_regs <= 6'd8) &&
                  (last_data_reg <= 6'd32) && aligned(vd[2:0], group_log) &&
          aligned(vs2[2:0], emul_log) && !(mem_load && masked_v0) && !(mem_load && index_clash);
    end
    memory_ok = memory_ok && !mew;
  end

  // DECODE
  always @(*) begin
    illegal       = 1'b0;
    vset          = 1'b0;
    memory        = 1'b0;
    mem_store     = 1'b0;
    mem_indexed   = 1'b0;
    mem_strided   = 1'b0;
    mem_whole     = 1'b0;
    mem_mask      = 1'b0;
    mem_first     = 1'b0;
    uses_rs1      = 1'b0;
    uses_rs2      = 1'b0;
    writes_rd     = 1'b0;
    scalar_result = 1'b0;

    if (is_op_v && funct3 == OPCFG) begin
      vset      = 1'b1;
      writes_rd = 1'b1;
      if (!instr[31]) begin
        uses_rs1 = 1'b1;
      end else if (instr[30]) begin
        uses_rs1 = 1'b0;
      end else begin
        uses_rs1 = 1'b1;
        uses_rs2 = 1'b1;
        illegal  = (instr[29:25] != 5'd0);
      end
    end else if (is_op_v) begin
      uses_rs1      = scalar_operand;
      writes_rd     = (shape == SHAPE_TO_X) || (shape == SHAPE_POP);
      scalar_result = writes_rd;
      illegal       = (shape == SHAPE_NONE) || !shape_ok || (vill && shape != SHAPE_WHOLE_MOVE);
    end else if (is_vmem) begin
      memory      = 1'b1;
      mem_store   = !mem_load;
      mem_indexed = indexed_mode;
      mem_strided = (mop == MOP_STRIDED);
      mem_whole   = unit_mode && (vs2 == UMOP_WHOLE);
      mem_mask    = unit_mode && (vs2 == UMOP_MASK);
      mem_first   = unit_mode && (vs2 == UMOP_FIRST) && mem_load;
      uses_rs1    = 1'b1;
      uses_rs2    = (mop == MOP_STRIDED);
      illegal     = (ENABLE_VLSU == 0) || !memory_ok || (vill && memory_vtype);
    end

    if (vector && (vs_off || ENABLE_VECTOR == 0)) begin
      illegal = 1'b1;
    end

    if (illegal) begin
      vset          = 1'b0;
      memory        = 1'b0;
      mem_first     = 1'b0;
      uses_rs1      = 1'b0;
      uses_rs2      = 1'b0;
      writes_rd     = 1'b0;
      scalar_result = 1'b0;
    end
  end

endmodule
