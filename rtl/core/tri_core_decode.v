// Decodes one 32-bit RV32IMA instruction into pipeline controls.
`include "tri_defs.vh"

module tri_core_decode (
    input  wire [31:0] instr,
    output reg         illegal,
    output reg         uses_rs1,
    output reg         uses_rs2,
    output reg         writes_rd,
    output reg  [ 3:0] alu_op,
    output reg  [ 1:0] a_sel,
    output reg  [ 1:0] b_sel,
    output reg  [31:0] imm,
    output reg         is_branch,
    output reg         is_jal,
    output reg         is_jalr,
    output reg         is_load,
    output reg         is_store,
    output reg         is_amo,
    output reg         is_lr,
    output reg         is_sc,
    output reg  [ 3:0] mem_op,
    output reg  [ 1:0] mem_size,
    output reg         mem_unsigned,
    output reg         is_mul,
    output reg         is_div,
    output reg         is_csr,
    output reg         is_dmove,
    output reg         is_ecall,
    output reg         is_ebreak,
    output reg         is_mret,
    output reg         is_wfi,
    output reg         is_fence,
    output reg         is_fence_i
);

  // OPCODES
  localparam [6:0] OPC_LOAD = 7'b0000011;
  localparam [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam [6:0] OPC_OP_IMM = 7'b0010011;
  localparam [6:0] OPC_AUIPC = 7'b0010111;
  localparam [6:0] OPC_STORE = 7'b0100011;
  localparam [6:0] OPC_STORE_FP = 7'b0100111;
  localparam [6:0] OPC_AMO = 7'b0101111;
  localparam [6:0] OPC_OP = 7'b0110011;
  localparam [6:0] OPC_LUI = 7'b0110111;
  localparam [6:0] OPC_OP_V = 7'b1010111;
  localparam [6:0] OPC_BRANCH = 7'b1100011;
  localparam [6:0] OPC_JALR = 7'b1100111;
  localparam [6:0] OPC_JAL = 7'b1101111;
  localparam [6:0] OPC_SYSTEM = 7'b1110011;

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

  // OPERAND SELECTS
  localparam [1:0] A_RS1 = 2'd0;
  localparam [1:0] A_PC = 2'd1;
  localparam [1:0] A_ZERO = 2'd2;
  localparam [1:0] B_RS2 = 2'd0;
  localparam [1:0] B_IMM = 2'd1;
  localparam [1:0] B_LENGTH = 2'd2;

  // FIELDS
  wire [ 6:0] opcode = instr[6:0];
  wire [ 2:0] funct3 = instr[14:12];
  wire [ 6:0] funct7 = instr[31:25];
  wire [ 4:0] funct5 = instr[31:27];
  wire [ 4:0] rs2 = instr[24:20];
  wire [ 4:0] rs1 = instr[19:15];
  wire [ 4:0] rd = instr[11:7];

  wire [31:0] imm_i = {{20{instr[31]}}, instr[31:20]};
  wire [31:0] imm_s = {{20{instr[31]}}, instr[31:25], instr[11:7]};
  wire [31:0] imm_b = {{19{instr[31]}}, instr[31], instr[7], instr[30:25], instr[11:8], 1'b0};
  wire [31:0] imm_u = {instr[31:12], 12'd0};
  wire [31:0] imm_j = {{11{instr[31]}}, instr[31], instr[19:12], instr[20], instr[30:21], 1'b0};

  reg  [ 3:0] alu_from_funct3;

  always @(*) begin
    case (funct3)
      3'b000:  alu_from_funct3 = ALU_ADD;
      3'b001:  alu_from_funct3 = ALU_SLL;
      3'b010:  alu_from_funct3 = ALU_SLT;
      3'b011:  alu_from_funct3 = ALU_SLTU;
      3'b100:  alu_from_funct3 = ALU_XOR;
      3'b101:  alu_from_funct3 = funct7[5] ? ALU_SRA : ALU_SRL;
      3'b110:  alu_from_funct3 = ALU_OR;
      default: alu_from_funct3 = ALU_AND;
    endcase
  end

  // DECODE
  always @(*) begin
    illegal      = 1'b0;
    uses_rs1     = 1'b0;
    uses_rs2     = 1'b0;
    writes_rd    = 1'b0;
    alu_op       = ALU_ADD;
    a_sel        = A_RS1;
    b_sel        = B_IMM;
    imm          = imm_i;
    is_branch    = 1'b0;
    is_jal       = 1'b0;
    is_jalr      = 1'b0;
    is_load      = 1'b0;
    is_store     = 1'b0;
    is_amo       = 1'b0;
    is_lr        = 1'b0;
    is_sc        = 1'b0;
    mem_op       = `TRI_OP_READ;
    mem_size     = funct3[1:0];
    mem_unsigned = funct3[2];
    is_mul       = 1'b0;
    is_div       = 1'b0;
    is_csr       = 1'b0;
    is_dmove     = 1'b0;
    is_ecall     = 1'b0;
    is_ebreak    = 1'b0;
    is_mret      = 1'b0;
    is_wfi       = 1'b0;
    is_fence     = 1'b0;
    is_fence_i   = 1'b0;

    case (opcode)
      OPC_LUI: begin
        writes_rd = 1'b1;
        a_sel     = A_ZERO;
        imm       = imm_u;
      end

      OPC_AUIPC: begin
        writes_rd = 1'b1;
        a_sel     = A_PC;
        imm       = imm_u;
      end

      OPC_JAL: begin
        writes_rd = 1'b1;
        is_jal    = 1'b1;
        a_sel     = A_PC;
        b_sel     = B_LENGTH;
        imm       = imm_j;
      end

      OPC_JALR: begin
        illegal   = (funct3 != 3'b000);
        uses_rs1  = 1'b1;
        writes_rd = 1'b1;
        is_jalr   = 1'b1;
        a_sel     = A_PC;
        b_sel     = B_LENGTH;
      end

      OPC_BRANCH: begin
        illegal   = (funct3[2:1] == 2'b01);
        uses_rs1  = 1'b1;
        uses_rs2  = 1'b1;
        is_branch = 1'b1;
        imm       = imm_b;
      end

      OPC_LOAD: begin
        illegal   = (funct3 == 3'b011) || (funct3[2:1] == 2'b11);
        uses_rs1  = 1'b1;
        writes_rd = 1'b1;
        is_load   = 1'b1;
      end

      OPC_STORE: begin
        illegal  = (funct3[2] || (funct3[1:0] == 2'b11));
        uses_rs1 = 1'b1;
        uses_rs2 = 1'b1;
        is_store = 1'b1;
        mem_op   = `TRI_OP_WRITE;
        imm      = imm_s;
      end

      OPC_OP_IMM: begin
        uses_rs1  = 1'b1;
        writes_rd = 1'b1;
        alu_op    = alu_from_funct3;
        if (funct3 == 3'b001) begin
          illegal = (funct7 != 7'b0000000);
        end else if (funct3 == 3'b101) begin
          illegal = (funct7 != 7'b0000000) && (funct7 != 7'b0100000);
        end
      end

      OPC_OP: begin
        uses_rs1  = 1'b1;
        uses_rs2  = 1'b1;
        writes_rd = 1'b1;
        b_sel     = B_RS2;
        if (funct7 == 7'b0000001) begin
          is_mul = !funct3[2];
          is_div = funct3[2];
        end else if (funct7 == 7'b0100000) begin
          illegal = (funct3 != 3'b000) && (funct3 != 3'b101);
          alu_op  = (funct3 == 3'b000) ? ALU_SUB : ALU_SRA;
        end else begin
          illegal = (funct7 != 7'b0000000);
          alu_op  = alu_from_funct3;
        end
      end

      OPC_AMO: begin
        uses_rs1  = 1'b1;
        uses_rs2  = 1'b1;
        writes_rd = 1'b1;
        is_amo    = 1'b1;
        imm       = 32'd0;
        mem_size  = 2'b10;
        illegal   = (funct3 != 3'b010);
        case (funct5)
          5'b00010: begin
            is_lr    = 1'b1;
            uses_rs2 = 1'b0;
            mem_op   = `TRI_OP_LR;
            illegal  = (funct3 != 3'b010) || (rs2 != 5'd0);
          end
          5'b00011: begin
            is_sc  = 1'b1;
            mem_op = `TRI_OP_SC;
          end
          5'b00001: mem_op = `TRI_OP_AMOSWAP;
          5'b00000: mem_op = `TRI_OP_AMOADD;
          5'b00100: mem_op = `TRI_OP_AMOXOR;
          5'b01100: mem_op = `TRI_OP_AMOAND;
          5'b01000: mem_op = `TRI_OP_AMOOR;
          5'b10000: mem_op = `TRI_OP_AMOMIN;
          5'b10100: mem_op = `TRI_OP_AMOMAX;
          5'b11000: mem_op = `TRI_OP_AMOMINU;
          5'b11100: mem_op = `TRI_OP_AMOMAXU;
          default:  illegal = 1'b1;
        endcase
      end

      OPC_MISC_MEM: begin
        if (funct3 == 3'b000) begin
          is_fence = 1'b1;
        end else if (funct3 == 3'b001) begin
          is_fence_i = 1'b1;
        end else begin
          illegal = 1'b1;
        end
      end

      OPC_SYSTEM: begin
        if (funct3 == 3'b000) begin
          case (instr)
            32'h0000_0073: is_ecall = 1'b1;
            32'h0010_0073: is_ebreak = 1'b1;
            32'h3020_0073: is_mret = 1'b1;
            32'h1050_0073: is_wfi = 1'b1;
            default: illegal = 1'b1;
          endcase
        end else if (funct3 == 3'b100) begin
          illegal = 1'b1;
        end else begin
          is_csr    = 1'b1;
          uses_rs1  = !funct3[2];
          writes_rd = 1'b1;
        end
      end

      // CSR moves through ddata0, legal in debug mode only
      `TRI_OPC_CUSTOM0: begin
        if ((funct3 == `TRI_DMOVE_TO_CSR || funct3 == `TRI_DMOVE_FROM_CSR) && rs1 == 5'd0 &&
            rd == 5'd0) begin
          is_csr   = 1'b1;
          is_dmove = 1'b1;
        end else begin
          illegal = 1'b1;
        end
      end

      // Vector encodings are decoded and checked in tri_core_vdec.
      OPC_OP_V, OPC_LOAD_FP, OPC_STORE_FP: illegal = 1'b1;

      default: illegal = 1'b1;
    endcase

    if (illegal) begin
      uses_rs1   = 1'b0;
      uses_rs2   = 1'b0;
      writes_rd  = 1'b0;
      is_branch  = 1'b0;
      is_jal     = 1'b0;
      is_jalr    = 1'b0;
      is_load    = 1'b0;
      is_store   = 1'b0;
      is_amo     = 1'b0;
      is_lr      = 1'b0;
      is_sc      = 1'b0;
      is_mul     = 1'b0;
      is_div     = 1'b0;
      is_csr     = 1'b0;
      is_dmove   = 1'b0;
      is_ecall   = 1'b0;
      is_ebreak  = 1'b0;
      is_mret    = 1'b0;
      is_wfi     = 1'b0;
      is_fence   = 1'b0;
      is_fence_i = 1'b0;
    end
  end

endmodule
