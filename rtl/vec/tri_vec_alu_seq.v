// ALU sequencer: one register step per cycle through read, execute and write stages.
`include "tri_vec_defs.vh"

module tri_vec_alu_seq (
    input wire clk,
    input wire rst_n,

    // INSTRUCTION
    input  wire                             s_valid,
    output wire                             s_ready,
    input  wire [`TRI_VEC_QUEUE_W-1:0]      s_entry,
    input  wire [                      5:0] s_funct6,
    input  wire [                      2:0] s_funct3,
    input  wire [  `TRI_VALU_OP_W-1:0]      s_op,
    input  wire [    `TRI_VFORM_W-1:0]      s_form,
    input  wire                             s_use_vs2,
    input  wire                             s_use_vs1,
    input  wire                             s_ext_signed,
    input  wire                             s_mask_en,
    input  wire                             s_v0_data,
    input  wire                             s_fxp,
    input  wire [      `TRI_SEW_W-1:0]      s_sew,
    input  wire [   `TRI_VEC_VL_W-1:0]      s_vl,
    input  wire [   `TRI_VEC_VL_W-1:0]      s_vstart,
    input  wire [  `TRI_VEC_REG_W-1:0]      s_vd,
    input  wire [  `TRI_VEC_REG_W-1:0]      s_vs2,
    input  wire [  `TRI_VEC_REG_W-1:0]      s_vs1,
    input  wire [                     31:0] s_scalar,
    input  wire [                      1:0] s_vxrm,

    // REGISTER READS AND SCOREBOARD
    output wire [  `TRI_VEC_REG_W-1:0]      rd_a_reg,
    input  wire [                    127:0] rd_a_data,
    output wire [  `TRI_VEC_REG_W-1:0]      rd_b_reg,
    input  wire [                    127:0] rd_b_data,
    input  wire [                    127:0] v0_data,
    output wire [`TRI_VEC_QUEUE_W-1:0]      sb_entry,
    output wire                             sb_rd_a,
    output wire                             sb_rd_b,
    output wire                             sb_rd_v0,
    output wire [  `TRI_VEC_REG_W-1:0]      sb_wr_reg,
    input  wire                             sb_ok,

    // RELEASES AND COMPLETION
    output wire                             rel_rd_a,
    output wire                             rel_rd_b,
    output wire                             rel_wr,
    output wire [`TRI_VEC_QUEUE_W-1:0]      rel_wr_entry,
    output wire [  `TRI_VEC_REG_W-1:0]      rel_wr_reg,
    output wire                             done_valid,
    output wire [`TRI_VEC_QUEUE_W-1:0]      done_entry,

    // REGISTER WRITE
    output wire                             wr_valid,
    output wire [  `TRI_VEC_REG_W-1:0]      wr_reg,
    output reg  [                    127:0] wr_data,
    output reg  [                    127:0] wr_mask,

    output wire sat,
    output wire busy
);

  localparam integer STEP_W = 5;

  // INSTRUCTION REGISTERS
  reg                        busy_reg;
  reg [`TRI_VEC_QUEUE_W-1:0] entry_reg;
  reg [                 5:0] funct6_reg;
  reg [                 2:0] funct3_reg;
  reg [  `TRI_VALU_OP_W-1:0] op_reg;
  reg [    `TRI_VFORM_W-1:0] form_reg;
  reg                        use_vs2_reg;
  reg                        use_vs1_reg;
  reg                        ext_signed_reg;
  reg                        mask_en_reg;
  reg                        v0_data_reg;
  reg                        fxp_reg;
  reg [      `TRI_SEW_W-1:0] sew_reg;
  reg [   `TRI_VEC_VL_W-1:0] vl_reg;
  reg [   `TRI_VEC_VL_W-1:0] vstart_reg;
  reg [  `TRI_VEC_REG_W-1:0] vd_reg;
  reg [  `TRI_VEC_REG_W-1:0] vs2_reg;
  reg [  `TRI_VEC_REG_W-1:0] vs1_reg;
  reg [                31:0] scalar_reg;
  reg [                 1:0] vxrm_reg;
  reg [          STEP_W-1:0] step_reg;
  reg [          STEP_W-1:0] last_reg;

  // ELEMENTS PER STEP (log2)
  function [2:0] step_log;
    input [`TRI_VFORM_W-1:0] form;
    input [`TRI_SEW_W-1:0] sew;
    begin
      if ((form == `TRI_VFORM_WIDE) || (form == `TRI_VFORM_WIDE_W) || (form == `TRI_VFORM_NARROW)) begin
        step_log = 3'd3 - {1'b0, sew};
      end else begin
        step_log = 3'd4 - {1'b0, sew};
      end
    end
  endfunction

  wire [2:0] load_log = step_log(s_form, s_sew);
  wire [`TRI_VEC_VL_W-1:0] load_vl_last = s_vl - 8'd1;
  wire [`TRI_VEC_VL_W-1:0] load_first = s_vstart >> load_log;
  wire [`TRI_VEC_VL_W-1:0] load_last = load_vl_last >> load_log;
  /* verilator lint_off UNUSEDSIGNAL */  // at least four elements per step, so 32 steps at most
  wire unused_steps = ^{load_first[`TRI_VEC_VL_W-1:STEP_W], load_last[`TRI_VEC_VL_W-1:STEP_W]};
  /* verilator lint_on UNUSEDSIGNAL */

  // READ STAGE
  wire [2:0] cur_log = step_log(form_reg, sew_reg);
  wire       form_wide = (form_reg == `TRI_VFORM_WIDE);
  wire       form_wide_w = (form_reg == `TRI_VFORM_WIDE_W);
  wire       form_narrow = (form_reg == `TRI_VFORM_NARROW);
  wire       form_mask = (form_reg == `TRI_VFORM_MASK);
  wire       form_ext4 = (form_reg == `TRI_VFORM_EXT4);
  wire       form_ext2 = (form_reg == `TRI_VFORM_EXT2);

  wire [1:0] shift_a = form_ext4 ? 2'd2 : (form_wide || form_ext2) ? 2'd1 : 2'd0;
  wire [1:0] shift_b = (form_wide || form_wide_w || form_narrow) ? 2'd1 : 2'd0;
  wire [1:0] shift_d = form_narrow ? 2'd1 : 2'd0;
  wire [STEP_W-1:0] step_a = step_reg >> shift_a;
  wire [STEP_W-1:0] step_b = step_reg >> shift_b;
  wire [STEP_W-1:0] step_d = step_reg >> shift_d;
  wire [1:0] part_a = step_reg[1:0] & ((2'd1 << shift_a) - 2'd1);
  wire [1:0] part_b = step_reg[1:0] & ((2'd1 << shift_b) - 2'd1);
  wire       part_d = step_reg[0] & form_narrow;
  wire       last_step = (step_reg == last_reg);

  assign rd_a_reg = vs2_reg + step_a[`TRI_VEC_REG_W-1:0];
  assign rd_b_reg = vs1_reg + step_b[`TRI_VEC_REG_W-1:0];
  wire [`TRI_VEC_REG_W-1:0] dest_reg = form_mask ? vd_reg : vd_reg + step_d[`TRI_VEC_REG_W-1:0];

  // Operand extension: element i of x at from-width lands in element i at twice the width.
  function [127:0] extend2;
    input [63:0] x;
    input from16;
    input signed_ext;
    integer k;
    begin
      extend2 = 128'd0;
      if (from16) begin
        for (k = 0; k < 4; k = k + 1) begin
          extend2[k*32+:32] = {{16{signed_ext & x[k*16+15]}}, x[k*16+:16]};
        end
      end else begin
        for (k = 0; k < 8; k = k + 1) begin
          extend2[k*16+:16] = {{8{signed_ext & x[k*8+7]}}, x[k*8+:8]};
        end
      end
    end
  endfunction

  function [127:0] extend4;
    input [31:0] x;
    input signed_ext;
    integer k;
    begin
      extend4 = 128'd0;
      for (k = 0; k < 4; k = k + 1) begin
        extend4[k*32+:32] = {{24{signed_ext & x[k*8+7]}}, x[k*8+:8]};
      end
    end
  endfunction

  function [127:0] splat;
    input [31:0] x;
    input [`TRI_SEW_W-1:0] width;
    begin
      case (width)
        `TRI_SEW_8:  splat = {16{x[7:0]}};
        `TRI_SEW_16: splat = {8{x[15:0]}};
        default:     splat = {4{x}};
      endcase
    end
  endfunction

  function [31:0] extend_scalar;
    input [31:0] x;
    input [`TRI_SEW_W-1:0] width;
    input signed_ext;
    begin
      case (width)
        `TRI_SEW_8:  extend_scalar = {{24{signed_ext & x[7]}}, x[7:0]};
        `TRI_SEW_16: extend_scalar = {{16{signed_ext & x[15]}}, x[15:0]};
        default:     extend_scalar = x;
      endcase
    end
  endfunction

  // Operation width: twice SEW for widening and narrowing forms.
  wire [`TRI_SEW_W-1:0] op_width = (form_wide || form_wide_w || form_narrow) ? sew_reg + 2'd1 : sew_reg;

  wire [ 63:0] chunk_a64 = part_a[0] ? rd_a_data[127:64] : rd_a_data[63:0];
  wire [ 31:0] chunk_a32 = rd_a_data[{part_a, 5'd0}+:32];
  wire [127:0] operand_a = (shift_a == 2'd2) ? extend4(chunk_a32, ext_signed_reg) :
      (shift_a == 2'd1) ? extend2(chunk_a64, form_ext2 ? sew_reg[1] : sew_reg[0], ext_signed_reg) :
      rd_a_data;

  wire [ 63:0] chunk_b64 = part_b[0] ? rd_b_data[127:64] : rd_b_data[63:0];
  wire [127:0] vector_b = (shift_b == 2'd0) ? rd_b_data :
      (form_narrow && fxp_reg) ? {64'd0, chunk_b64} :
      extend2(chunk_b64, sew_reg[0], ext_signed_reg & ~form_narrow);
  wire [`TRI_SEW_W-1:0] splat_width = (form_narrow && fxp_reg) ? sew_reg : op_width;
  wire [127:0] scalar_b = splat(extend_scalar(scalar_reg, sew_reg, ext_signed_reg & ~form_narrow),
                                splat_width);
  wire [127:0] operand_b = use_vs1_reg ? vector_b : scalar_b;

  // Mask bits and active elements of this step
  wire [`TRI_VEC_VL_W-1:0] elem_base = {3'd0, step_reg} << cur_log;
  wire [127:0] v0_shifted = v0_data >> elem_base;
  wire [ 15:0] mbit = v0_shifted[15:0];
  /* verilator lint_off UNUSEDSIGNAL */  // a step uses at most sixteen mask bits
  wire unused_mask = ^v0_shifted[127:16];
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [ 15:0] active;
  integer j;

  always @(*) begin
    for (j = 0; j < 16; j = j + 1) begin
      active[j] = ({1'b0, elem_base} + j[8:0] >= {1'b0, vstart_reg}) &&
          ({1'b0, elem_base} + j[8:0] < {1'b0, vl_reg}) && (j < (1 << cur_log)) &&
          (~mask_en_reg || mbit[j]);
    end
  end

  // STEP ISSUE
  wire fire = busy_reg && sb_ok;

  assign s_ready   = ~busy_reg || (fire && last_step);
  assign sb_entry  = entry_reg;
  assign sb_rd_a   = use_vs2_reg;
  assign sb_rd_b   = use_vs1_reg;
  assign sb_rd_v0  = mask_en_reg || v0_data_reg;
  assign sb_wr_reg = dest_reg;
  assign rel_rd_a  = fire && use_vs2_reg && ((part_a == ((2'd1 << shift_a) - 2'd1)) || last_step);
  assign rel_rd_b  = fire && use_vs1_reg && ((part_b == ((2'd1 << shift_b) - 2'd1)) || last_step);

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      step_reg <= {STEP_W{1'b0}};
    end else if (s_valid && s_ready) begin
      busy_reg <= 1'b1;
      step_reg <= load_first[STEP_W-1:0];
    end else if (fire) begin
      busy_reg <= ~last_step;
      step_reg <= step_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_reg      <= {`TRI_VEC_QUEUE_W{1'b0}};
      funct6_reg     <= 6'd0;
      funct3_reg     <= 3'd0;
      op_reg         <= `TRI_VALU_MOVA;
      form_reg       <= `TRI_VFORM_NORMAL;
      use_vs2_reg    <= 1'b0;
      use_vs1_reg    <= 1'b0;
      ext_signed_reg <= 1'b0;
      mask_en_reg    <= 1'b0;
      v0_data_reg    <= 1'b0;
      fxp_reg        <= 1'b0;
      sew_reg        <= `TRI_SEW_8;
      vl_reg         <= {`TRI_VEC_VL_W{1'b0}};
      vstart_reg     <= {`TRI_VEC_VL_W{1'b0}};
      vd_reg         <= {`TRI_VEC_REG_W{1'b0}};
      vs2_reg        <= {`TRI_VEC_REG_W{1'b0}};
      vs1_reg        <= {`TRI_VEC_REG_W{1'b0}};
      scalar_reg     <= 32'd0;
      vxrm_reg       <= 2'd0;
      last_reg       <= {STEP_W{1'b0}};
    end else if (s_valid && s_ready) begin
      entry_reg      <= s_entry;
      funct6_reg     <= s_funct6;
      funct3_reg     <= s_funct3;
      op_reg         <= s_op;
      form_reg       <= s_form;
      use_vs2_reg    <= s_use_vs2;
      use_vs1_reg    <= s_use_vs1;
      ext_signed_reg <= s_ext_signed;
      mask_en_reg    <= s_mask_en;
      v0_data_reg    <= s_v0_data;
      fxp_reg        <= s_fxp;
      sew_reg        <= s_sew;
      vl_reg         <= s_vl;
      vstart_reg     <= s_vstart;
      vd_reg         <= s_vd;
      vs2_reg        <= s_vs2;
      vs1_reg        <= s_vs1;
      scalar_reg     <= s_scalar;
      vxrm_reg       <= s_vxrm;
      last_reg       <= load_last[STEP_W-1:0];
    end
  end

  // EXECUTE STAGE
  reg                        x_valid_reg;
  reg [`TRI_VEC_QUEUE_W-1:0] x_entry_reg;
  reg [  `TRI_VALU_OP_W-1:0] x_op_reg;
  reg [      `TRI_SEW_W-1:0] x_width_reg;
  reg [      `TRI_SEW_W-1:0] x_sew_reg;
  reg [    `TRI_VFORM_W-1:0] x_form_reg;
  reg                        x_fxp_reg;
  reg [                 5:0] x_funct6_reg;
  reg [                 2:0] x_funct3_reg;
  reg [                 1:0] x_vxrm_reg;
  reg [               127:0] x_a_reg;
  reg [               127:0] x_b_reg;
  reg [                15:0] x_mbit_reg;
  reg [                15:0] x_active_reg;
  reg [  `TRI_VEC_REG_W-1:0] x_dest_reg;
  reg                        x_part_reg;
  reg [   `TRI_VEC_VL_W-1:0] x_base_reg;
  reg                        x_last_reg_reg;
  reg                        x_last_instr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      x_valid_reg <= 1'b0;
    end else begin
      x_valid_reg <= fire;
    end
  end

  always @(posedge clk) begin
    if (fire) begin
      x_entry_reg      <= entry_reg;
      x_op_reg         <= op_reg;
      x_width_reg      <= op_width;
      x_sew_reg        <= sew_reg;
      x_form_reg       <= form_reg;
      x_fxp_reg        <= fxp_reg;
      x_funct6_reg     <= funct6_reg;
      x_funct3_reg     <= funct3_reg;
      x_vxrm_reg       <= vxrm_reg;
      x_a_reg          <= operand_a;
      x_b_reg          <= operand_b;
      x_mbit_reg       <= (mask_en_reg || v0_data_reg) ? mbit : 16'd0;
      x_active_reg     <= active;
      x_dest_reg       <= dest_reg;
      x_part_reg       <= part_d;
      x_base_reg       <= elem_base;
      x_last_reg_reg   <= last_step || (form_narrow && part_d) || (~form_narrow && ~form_mask);
      x_last_instr_reg <= last_step;
    end
  end

  wire [127:0] alu_result;
  wire [ 15:0] alu_flag;

  tri_vec_alu_simd u_simd (
      .width (x_width_reg),
      .op    (x_op_reg),
      .a     (x_a_reg),
      .b     (x_b_reg),
      .mbit  (x_mbit_reg),
      .result(alu_result),
      .flag  (alu_flag)
  );

  wire         fxp_valid;
  wire [127:0] fxp_result;
  wire         fxp_sat;
  wire [`TRI_VEC_TAG_W-1:0] fxp_tag;

  tri_vec_fxp u_fxp (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (x_valid_reg && x_fxp_reg),
      .s_funct6(x_funct6_reg),
      .s_funct3(x_funct3_reg),
      .s_sew   (x_sew_reg),
      .s_vxrm  (x_vxrm_reg),
      .s_vs2   (x_a_reg),
      .s_vs1   (x_b_reg),
      .s_active(x_active_reg),
      .s_tag   ({`TRI_VEC_TAG_W{1'b0}}),
      .m_valid (fxp_valid),
      .m_result(fxp_result),
      .m_sat   (fxp_sat),
      .m_tag   (fxp_tag)
  );

  // WRITE STAGE
  reg                        w_valid_reg;
  reg [`TRI_VEC_QUEUE_W-1:0] w_entry_reg;
  reg [               127:0] w_result_reg;
  reg [                15:0] w_flag_reg;
  reg [      `TRI_SEW_W-1:0] w_width_reg;
  reg [      `TRI_SEW_W-1:0] w_sew_reg;
  reg [    `TRI_VFORM_W-1:0] w_form_reg;
  reg                        w_fxp_reg;
  reg [                15:0] w_active_reg;
  reg [  `TRI_VEC_REG_W-1:0] w_dest_reg;
  reg                        w_part_reg;
  reg [   `TRI_VEC_VL_W-1:0] w_base_reg;
  reg                        w_last_reg_reg;
  reg                        w_last_instr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_valid_reg <= 1'b0;
    end else begin
      w_valid_reg <= x_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (x_valid_reg) begin
      w_entry_reg      <= x_entry_reg;
      w_result_reg     <= alu_result;
      w_flag_reg       <= alu_flag;
      w_width_reg      <= x_width_reg;
      w_sew_reg        <= x_sew_reg;
      w_form_reg       <= x_form_reg;
      w_fxp_reg        <= x_fxp_reg;
      w_active_reg     <= x_active_reg;
      w_dest_reg       <= x_dest_reg;
      w_part_reg       <= x_part_reg;
      w_base_reg       <= x_base_reg;
      w_last_reg_reg   <= x_last_reg_reg;
      w_last_instr_reg <= x_last_instr_reg;
    end
  end

  function [127:0] expand;
    input [15:0] bits;
    input [`TRI_SEW_W-1:0] width;
    integer k;
    begin
      expand = 128'd0;
      for (k = 0; k < 16; k = k + 1) begin
        case (width)
          `TRI_SEW_8:  expand[k*8+:8] = {8{bits[k]}};
          `TRI_SEW_16: expand[k*8+:8] = {8{bits[k/2]}};
          default:     expand[k*8+:8] = {8{bits[k/4]}};
        endcase
      end
    end
  endfunction

  // Narrowing keeps the low half of each double-width element.
  function [63:0] pack;
    input [127:0] x;
    input [`TRI_SEW_W-1:0] sew;
    integer k;
    begin
      pack = 64'd0;
      if (sew == `TRI_SEW_8) begin
        for (k = 0; k < 8; k = k + 1) begin
          pack[k*8+:8] = x[k*16+:8];
        end
      end else begin
        for (k = 0; k < 4; k = k + 1) begin
          pack[k*16+:16] = x[k*32+:16];
        end
      end
    end
  endfunction

  wire [127:0] w_value = w_fxp_reg ? fxp_result : w_result_reg;
  wire [ 63:0] w_packed = w_fxp_reg ? fxp_result[63:0] : pack(w_result_reg, w_sew_reg);
  wire [127:0] w_sew_mask = expand(w_active_reg, w_sew_reg);
  wire [ 63:0] w_low_mask = w_sew_mask[63:0];

  always @(*) begin
    case (w_form_reg)
      `TRI_VFORM_NARROW: begin
        wr_data = w_part_reg ? {w_packed, 64'd0} : {64'd0, w_packed};
        wr_mask = w_part_reg ? {w_low_mask, 64'd0} : {64'd0, w_low_mask};
      end
      `TRI_VFORM_MASK: begin
        wr_data = {112'd0, w_flag_reg} << w_base_reg;
        wr_mask = {112'd0, w_active_reg} << w_base_reg;
      end
      default: begin
        wr_data = w_value;
        wr_mask = expand(w_active_reg, w_width_reg);
      end
    endcase
  end

  assign wr_valid     = w_valid_reg;
  assign wr_reg       = w_dest_reg;
  assign rel_wr       = w_valid_reg && w_last_reg_reg;
  assign rel_wr_entry = w_entry_reg;
  assign rel_wr_reg   = w_dest_reg;
  assign done_valid   = w_valid_reg && w_last_instr_reg;
  assign done_entry   = w_entry_reg;
  assign sat          = w_valid_reg && w_fxp_reg && fxp_sat;
  assign busy         = busy_reg || x_valid_reg || w_valid_reg;

  // The fixed-point unit has a fixed latency of one stage, so its valid and tag are not needed
  wire unused_fxp = &{1'b0, fxp_valid, fxp_tag, w_sew_mask[127:64]};

endmodule
