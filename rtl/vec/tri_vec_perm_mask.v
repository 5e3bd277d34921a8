// Mask-register instructions: logical ops, set-before/including/only-first, population count and find-first.
module tri_vec_perm_mask (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         s_valid,
    input  wire [  2:0] s_op,
    input  wire [  2:0] s_function,
    input  wire         s_vm,
    input  wire [  7:0] s_vl,
    input  wire [  7:0] s_vstart,
    input  wire [127:0] s_vs2,
    input  wire [127:0] s_vs1,
    input  wire [127:0] s_v0,
    input  wire [127:0] s_old,
    output wire         m_valid,
    output wire [127:0] m_vd,
    output wire [ 31:0] m_scalar
);

  localparam BITS = 128;
  localparam LEVELS = 7;
  localparam BYTES = 16;
  localparam OP_SBF = 3'd1;
  localparam OP_SIF = 3'd2;
  localparam OP_SOF = 3'd3;
  localparam OP_CPOP = 3'd4;
  localparam FN_ANDN = 3'd0;
  localparam FN_AND = 3'd1;
  localparam FN_OR = 3'd2;
  localparam FN_XOR = 3'd3;
  localparam FN_ORN = 3'd4;
  localparam FN_NAND = 3'd5;
  localparam FN_NOR = 3'd6;

  reg                   stage1_valid_reg;
  reg                   stage2_valid_reg;
  reg                   valid_reg;
  reg     [   BITS-1:0] vd_reg;
  reg     [       31:0] scalar_reg;
  reg     [   BITS-1:0] active_reg;
  reg     [   BITS-1:0] source_reg;
  reg     [   BITS-1:0] logic_reg;
  reg     [   BITS-1:0] before_reg;
  reg     [   BITS-1:0] source2_reg;
  reg     [   BITS-1:0] active2_reg;
  reg     [   BITS-1:0] logic2_reg;
  reg     [4*BYTES-1:0] byte_count_reg;

  reg     [   BITS-1:0] body;
  reg     [   BITS-1:0] logic_result;
  reg     [   BITS-1:0] prefix           [0:LEVELS];
  reg     [4*BYTES-1:0] byte_count;
  reg     [   BITS-1:0] set_result;
  reg     [   BITS-1:0] first_bit;
  reg     [        7:0] count;
  reg     [        6:0] first_index;
  reg     [   BITS-1:0] index_bits;
  reg     [       39:0] pair_count;
  reg     [       23:0] quad_count;
  integer               i;
  integer               l;

  // STAGE 1: ACTIVE BITS AND LOGICAL OPS
  always @(*) begin
    for (i = 0; i < BITS; i = i + 1) begin
      body[i] = (i >= s_vstart) && (i < s_vl);
    end
    case (s_function)
      FN_ANDN: logic_result = s_vs2 & ~s_vs1;
      FN_AND:  logic_result = s_vs2 & s_vs1;
      FN_OR:   logic_result = s_vs2 | s_vs1;
      FN_XOR:  logic_result = s_vs2 ^ s_vs1;
      FN_ORN:  logic_result = s_vs2 | ~s_vs1;
      FN_NAND: logic_result = ~(s_vs2 & s_vs1);
      FN_NOR:  logic_result = ~(s_vs2 | s_vs1);
      default: logic_result = ~(s_vs2 ^ s_vs1);
    endcase
  end

  always @(posedge clk) begin
    if (s_valid) begin
      active_reg <= body & (s_vm ? {BITS{1'b1}} : s_v0);
      source_reg <= s_vs2 & body & (s_vm ? {BITS{1'b1}} : s_v0);
      logic_reg  <= logic_result;
    end
  end

  // STAGE 2: PREFIX OR AND BYTE COUNTS
  // The prefix OR is a log-depth tree because synthesis keeps the written structure.
  always @(*) begin
    prefix[0] = source_reg;
    for (l = 0; l < LEVELS; l = l + 1) begin
      prefix[l+1] = prefix[l] | (prefix[l] << (1 << l));
    end
    for (i = 0; i < BYTES; i = i + 1) begin
      byte_count[4*i+:4] = ({3'd0, source_reg[8*i]} + {3'd0, source_reg[8*i+1]})
          + ({3'd0, source_reg[8*i+2]} + {3'd0, source_reg[8*i+3]})
          + (({3'd0, source_reg[8*i+4]} + {3'd0, source_reg[8*i+5]})
          + ({3'd0, source_reg[8*i+6]} + {3'd0, source_reg[8*i+7]}));
    end
  end

  always @(posedge clk) begin
    if (stage1_valid_reg) begin
      before_reg     <= prefix[LEVELS] << 1;
      source2_reg    <= source_reg;
      active2_reg    <= active_reg;
      logic2_reg     <= logic_reg;
      byte_count_reg <= byte_count;
    end
  end

  // STAGE 3: RESULTS
  always @(*) begin
    case (s_op)
      OP_SBF:  set_result = ~before_reg & ~source2_reg;
      OP_SIF:  set_result = ~before_reg;
      OP_SOF:  set_result = source2_reg & ~before_reg;
      default: set_result = logic2_reg;
    endcase
    first_bit = source2_reg & ~before_reg;
    for (l = 0; l < LEVELS; l = l + 1) begin
      for (i = 0; i < BITS; i = i + 1) begin
        index_bits[i] = first_bit[i] && ((i >> l) & 1) != 0;
      end
      first_index[l] = |index_bits;
    end
    for (i = 0; i < BYTES / 2; i = i + 1) begin
      pair_count[5*i+:5] = {1'b0, byte_count_reg[8*i+:4]} + {1'b0, byte_count_reg[8*i+4+:4]};
    end
    for (i = 0; i < BYTES / 4; i = i + 1) begin
      quad_count[6*i+:6] = {1'b0, pair_count[10*i+:5]} + {1'b0, pair_count[10*i+5+:5]};
    end
    count = ({2'd0, quad_count[5:0]} + {2'd0, quad_count[11:6]})
        + ({2'd0, quad_count[17:12]} + {2'd0, quad_count[23:18]});
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_reg <= 1'b0;
      stage2_valid_reg <= 1'b0;
      valid_reg        <= 1'b0;
    end else begin
      stage1_valid_reg <= s_valid;
      stage2_valid_reg <= stage1_valid_reg;
      valid_reg        <= stage2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (stage2_valid_reg) begin
      vd_reg <= (set_result & active2_reg) | (s_old & ~active2_reg);
      if (s_op == OP_CPOP) begin
        scalar_reg <= {24'd0, count};
      end else if (source2_reg == {BITS{1'b0}}) begin
        scalar_reg <= 32'hffff_ffff;
      end else begin
        scalar_reg <= {25'd0, first_index};
      end
    end
  end

  assign m_valid  = valid_reg;
  assign m_vd     = vd_reg;
  assign m_scalar = scalar_reg;

endmodule
