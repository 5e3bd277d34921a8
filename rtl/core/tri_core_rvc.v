// Expands a 16-bit compressed instruction into its 32-bit equivalent.
module tri_core_rvc (
    input  wire [15:0] instr_c,
    output reg  [31:0] instr,
    output reg         illegal
);

  // OPCODES
  localparam [6:0] OPC_LOAD = 7'b0000011;
  localparam [6:0] OPC_STORE = 7'b0100011;
  localparam [6:0] OPC_OP_IMM = 7'b0010011;
  localparam [6:0] OPC_OP = 7'b0110011;
  localparam [6:0] OPC_LUI = 7'b0110111;
  localparam [6:0] OPC_JAL = 7'b1101111;
  localparam [6:0] OPC_JALR = 7'b1100111;
  localparam [6:0] OPC_BRANCH = 7'b1100011;
  localparam [6:0] OPC_SYSTEM = 7'b1110011;

  localparam [4:0] REG_ZERO = 5'd0;
  localparam [4:0] REG_RA = 5'd1;
  localparam [4:0] REG_SP = 5'd2;

  // FIELDS
  wire [1:0] quadrant = instr_c[1:0];
  wire [2:0] funct3 = instr_c[15:13];
  wire [4:0] rd_full = instr_c[11:7];
  wire [4:0] rs2_full = instr_c[6:2];
  wire [4:0] rd_short = {2'b01, instr_c[4:2]};
  wire [4:0] rs1_short = {2'b01, instr_c[9:7]};

  // IMMEDIATES
  wire [11:0] imm_addi4spn = {2'b00, instr_c[10:7], instr_c[12:11], instr_c[5], instr_c[6], 2'b00};
  wire [11:0] imm_lw = {5'b00000, instr_c[5], instr_c[12:10], instr_c[6], 2'b00};
  wire [11:0] imm_6 = {{6{instr_c[12]}}, instr_c[12], instr_c[6:2]};
  wire [11:0] imm_addi16sp = {
    {2{instr_c[12]}}, instr_c[12], instr_c[4:3], instr_c[5], instr_c[2], instr_c[6], 4'b0000
  };
  wire [19:0] imm_lui = {{14{instr_c[12]}}, instr_c[12], instr_c[6:2]};
  wire [20:1] imm_j = {
    {9{instr_c[12]}},
    instr_c[12],
    instr_c[8],
    instr_c[10:9],
    instr_c[6],
    instr_c[7],
    instr_c[2],
    instr_c[11],
    instr_c[5:3]
  };
  wire [12:1] imm_b = {
    {4{instr_c[12]}}, instr_c[12], instr_c[6:5], instr_c[2], instr_c[11:10], instr_c[4:3]
  };
  wire [11:0] imm_lwsp = {4'b0000, instr_c[3:2], instr_c[12], instr_c[6:4], 2'b00};
  wire [11:0] imm_swsp = {4'b0000, instr_c[8:7], instr_c[12:9], 2'b00};

  wire [5:0] shamt = {instr_c[12], instr_c[6:2]};

  // EXPANSION
  always @(*) begin
    instr   = 32'd0;
    illegal = 1'b0;
    case (quadrant)
      2'b00: begin
        case (funct3)
          3'b000: begin
            instr   = {imm_addi4spn, REG_SP, 3'b000, rd_short, OPC_OP_IMM};
            illegal = (imm_addi4spn == 12'd0);
          end
          3'b010:  instr = {imm_lw, rs1_short, 3'b010, rd_short, OPC_LOAD};
          3'b110:  instr = {imm_lw[11:5], rd_short, rs1_short, 3'b010, imm_lw[4:0], OPC_STORE};
          default: illegal = 1'b1;
        endcase
      end

      2'b01: begin
        case (funct3)
          3'b000: instr = {imm_6, rd_full, 3'b000, rd_full, OPC_OP_IMM};
          3'b001: begin
            instr = {imm_j[20], imm_j[10:1], imm_j[11], imm_j[19:12], REG_RA, OPC_JAL};
          end
          3'b010: instr = {imm_6, REG_ZERO, 3'b000, rd_full, OPC_OP_IMM};
          3'b011: begin
            if (rd_full == REG_SP) begin
              instr   = {imm_addi16sp, REG_SP, 3'b000, REG_SP, OPC_OP_IMM};
              illegal = (imm_addi16sp == 12'd0);
            end else begin
              instr   = {imm_lui, rd_full, OPC_LUI};
              illegal = (shamt == 6'd0);
            end
          end
          3'b100: begin
            case (instr_c[11:10])
              2'b00: begin
                instr   = {7'b0000000, shamt[4:0], rs1_short, 3'b101, rs1_short, OPC_OP_IMM};
                illegal = shamt[5];
              end
              2'b01: begin
                instr   = {7'b0100000, shamt[4:0], rs1_short, 3'b101, rs1_short, OPC_OP_IMM};
                illegal = shamt[5];
              end
              2'b10: instr = {imm_6, rs1_short, 3'b111, rs1_short, OPC_OP_IMM};
              default: begin
                illegal = instr_c[12];
                case (instr_c[6:5])
                  2'b00:   instr = {7'b0100000, rd_short, rs1_short, 3'b000, rs1_short, OPC_OP};
                  2'b01:   instr = {7'b0000000, rd_short, rs1_short, 3'b100, rs1_short, OPC_OP};
                  2'b10:   instr = {7'b0000000, rd_short, rs1_short, 3'b110, rs1_short, OPC_OP};
                  default: instr = {7'b0000000, rd_short, rs1_short, 3'b111, rs1_short, OPC_OP};
                endcase
              end
            endcase
          end
          3'b101: begin
            instr = {imm_j[20], imm_j[10:1], imm_j[11], imm_j[19:12], REG_ZERO, OPC_JAL};
          end
          3'b110: begin
            instr = {
              imm_b[12], imm_b[10:5], REG_ZERO, rs1_short, 3'b000, imm_b[4:1], imm_b[11], OPC_BRANCH
            };
          end
          default: begin
            instr = {
              imm_b[12], imm_b[10:5], REG_ZERO, rs1_short, 3'b001, imm_b[4:1], imm_b[11], OPC_BRANCH
            };
          end
        endcase
      end

      2'b10: begin
        case (funct3)
          3'b000: begin
            instr   = {7'b0000000, shamt[4:0], rd_full, 3'b001, rd_full, OPC_OP_IMM};
            illegal = shamt[5];
          end
          3'b010: begin
            instr   = {imm_lwsp, REG_SP, 3'b010, rd_full, OPC_LOAD};
            illegal = (rd_full == REG_ZERO);
          end
          3'b100: begin
            if (!instr_c[12]) begin
              if (rs2_full == REG_ZERO) begin
                instr   = {12'd0, rd_full, 3'b000, REG_ZERO, OPC_JALR};
                illegal = (rd_full == REG_ZERO);
              end else begin
                instr = {7'b0000000, rs2_full, REG_ZERO, 3'b000, rd_full, OPC_OP};
              end
            end else begin
              if (rs2_full == REG_ZERO) begin
                if (rd_full == REG_ZERO) begin
                  instr = {12'd1, REG_ZERO, 3'b000, REG_ZERO, OPC_SYSTEM};
                end else begin
                  instr = {12'd0, rd_full, 3'b000, REG_RA, OPC_JALR};
                end
              end else begin
                instr = {7'b0000000, rs2_full, rd_full, 3'b000, rd_full, OPC_OP};
              end
            end
          end
          3'b110:  instr = {imm_swsp[11:5], rs2_full, REG_SP, 3'b010, imm_swsp[4:0], OPC_STORE};
          default: illegal = 1'b1;
        endcase
      end

      default: illegal = 1'b1;
    endcase

    if (illegal) begin
      instr = 32'd0;
    end
  end

endmodule
