// Multiply and divide sequencer: one slot group of four elements per step.
`include "tri_vec_defs.vh"

module tri_vec_md_seq (
    input wire clk,
    input wire rst_n,

    // INSTRUCTION
    input  wire                             s_valid,
    output wire                             s_ready,
    input  wire [`TRI_VEC_QUEUE_W-1:0]      s_entry,
    input  wire [                      5:0] s_funct6,
    input  wire [                      2:0] s_funct3,
    input  wire                             s_div,
    input  wire                             s_wide,
    input  wire                             s_vd_read,
    input  wire                             s_use_vs1,
    input  wire                             s_mask_en,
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
    output wire [  `TRI_VEC_REG_W-1:0]      rd_d_reg,
    input  wire [                    127:0] rd_d_data,
    input  wire [                    127:0] v0_data,
    output wire [`TRI_VEC_QUEUE_W-1:0]      sb_entry,
    output wire                             sb_rd_b,
    output wire                             sb_rd_v0,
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
  localparam integer META_W = `TRI_VEC_QUEUE_W + `TRI_VEC_REG_W + 2 + `TRI_SEW_W + 4 + 2;
  localparam integer MUL_SLOTS = 4;

  // INSTRUCTION REGISTERS
  reg                        busy_reg;
  reg                        div_reg;
  reg [`TRI_VEC_QUEUE_W-1:0] entry_reg;
  reg [                 5:0] funct6_reg;
  reg [                 2:0] funct3_reg;
  reg                        wide_reg;
  reg                        vd_read_reg;
  reg                        use_vs1_reg;
  reg                        mask_en_reg;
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

  wire [`TRI_VEC_VL_W-1:0] load_vl_last = s_vl - 8'd1;
  /* verilator lint_off UNUSEDSIGNAL */  // vstart and vl - 1 are below 128, and a step covers four elements
  wire unused_steps = ^{load_vl_last[`TRI_VEC_VL_W-1], load_vl_last[1:0], s_vstart[`TRI_VEC_VL_W-1],
                        s_vstart[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // READ STAGE
  // A slot group is four elements, so a register holds four, two or one group at SEW 8, 16, 32.
  wire [`TRI_SEW_W-1:0] dest_sew = wide_reg ? sew_reg + 2'd1 : sew_reg;
  wire [1:0] shift_s = 2'd2 - sew_reg;
  wire [1:0] shift_d = 2'd2 - dest_sew;
  wire [STEP_W-1:0] step_s = step_reg >> shift_s;
  wire [STEP_W-1:0] step_d = step_reg >> shift_d;
  wire [1:0] part_s = step_reg[1:0] & ((2'd1 << shift_s) - 2'd1);
  wire [1:0] part_d = step_reg[1:0] & ((2'd1 << shift_d) - 2'd1);
  wire       last_step = (step_reg == last_reg);

  assign rd_a_reg = vs2_reg + step_s[`TRI_VEC_REG_W-1:0];
  assign rd_b_reg = vs1_reg + step_s[`TRI_VEC_REG_W-1:0];
  assign rd_d_reg = vd_reg + step_d[`TRI_VEC_REG_W-1:0];

  // Elements of one slot group, right aligned in their slots
  function [127:0] slots;
    input [127:0] x;
    input [1:0] part;
    input [`TRI_SEW_W-1:0] width;
    integer n;
    reg [63:0] half;
    reg [31:0] quarter;
    begin
      slots   = 128'd0;
      half    = part[0] ? x[127:64] : x[63:0];
      quarter = x[{part, 5'd0}+:32];
      for (n = 0; n < 4; n = n + 1) begin
        case (width)
          `TRI_SEW_8:  slots[n*32+:32] = {24'd0, quarter[n*8+:8]};
          `TRI_SEW_16: slots[n*32+:32] = {16'd0, half[n*16+:16]};
          default:     slots[n*32+:32] = x[n*32+:32];
        endcase
      end
    end
  endfunction

  wire [`TRI_VEC_VL_W-1:0] elem_base = {1'b0, step_reg, 2'd0};
  wire [127:0] v0_shifted = v0_data >> elem_base;
  /* verilator lint_off UNUSEDSIGNAL */  // a slot group uses four mask bits
  wire unused_mask = ^v0_shifted[127:4];
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [  3:0] active;
  integer j;

  always @(*) begin
    for (j = 0; j < 4; j = j + 1) begin
      active[j] = ({1'b0, elem_base} + j[8:0] >= {1'b0, vstart_reg}) &&
          ({1'b0, elem_base} + j[8:0] < {1'b0, vl_reg}) && (~mask_en_reg || v0_shifted[j]);
    end
  end

  wire [127:0] operand_a = slots(rd_a_data, part_s, sew_reg);
  wire [127:0] operand_b = use_vs1_reg ? slots(rd_b_data, part_s, sew_reg) : {4{scalar_reg}};
  wire [127:0] operand_d = vd_read_reg ? slots(rd_d_data, part_d, dest_sew) : 128'd0;
  wire         last_for_dest = last_step || (part_d == ((2'd1 << shift_d) - 2'd1));

  // OPERAND STAGE
  reg                        x_valid_reg;
  reg                        x_div_reg;
  reg [               127:0] x_a_reg;
  reg [               127:0] x_b_reg;
  reg [               127:0] x_d_reg;
  reg [                 3:0] x_active_reg;
  reg [          META_W-1:0] x_meta_reg;
  reg [                 5:0] x_funct6_reg;
  reg [                 2:0] x_funct3_reg;
  reg [      `TRI_SEW_W-1:0] x_sew_reg;
  reg [                 1:0] x_vxrm_reg;

  reg [                 2:0] mul_count_reg;
  reg                        div_pending_reg;
  wire                       div_ready;
  wire                       div_take = x_valid_reg && x_div_reg && div_ready;
  wire                       mul_issue = x_valid_reg && ~x_div_reg;
  wire                       mul_valid;
  wire                       div_valid;

  wire mul_inflight = mul_issue || (mul_count_reg != 3'd0);
  wire div_inflight = (x_valid_reg && x_div_reg) || div_pending_reg;

  // A divide step waits until the previous one has returned.
  wire fire = busy_reg && sb_ok && (~div_reg || (~x_valid_reg && ~div_pending_reg));
  wire follow = ~busy_reg || (fire && last_step && ~div_reg);

  assign s_ready = follow && (s_div ? (~busy_reg && ~mul_inflight && ~div_inflight) :
                                      (~div_inflight && ~(busy_reg && div_reg)));
  assign sb_entry = entry_reg;
  assign sb_rd_b = use_vs1_reg;
  assign sb_rd_v0 = mask_en_reg;
  assign rel_rd_a = fire && ((part_s == ((2'd1 << shift_s) - 2'd1)) || last_step);
  assign rel_rd_b = rel_rd_a && use_vs1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      step_reg <= {STEP_W{1'b0}};
    end else if (s_valid && s_ready) begin
      busy_reg <= 1'b1;
      step_reg <= s_vstart[STEP_W+1:2];
    end else if (fire) begin
      busy_reg <= ~last_step;
      step_reg <= step_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      div_reg     <= 1'b0;
      entry_reg   <= {`TRI_VEC_QUEUE_W{1'b0}};
      funct6_reg  <= 6'd0;
      funct3_reg  <= 3'd0;
      wide_reg    <= 1'b0;
      vd_read_reg <= 1'b0;
      use_vs1_reg <= 1'b0;
      mask_en_reg <= 1'b0;
      sew_reg     <= `TRI_SEW_8;
      vl_reg      <= {`TRI_VEC_VL_W{1'b0}};
      vstart_reg  <= {`TRI_VEC_VL_W{1'b0}};
      vd_reg      <= {`TRI_VEC_REG_W{1'b0}};
      vs2_reg     <= {`TRI_VEC_REG_W{1'b0}};
      vs1_reg     <= {`TRI_VEC_REG_W{1'b0}};
      scalar_reg  <= 32'd0;
      vxrm_reg    <= 2'd0;
      last_reg    <= {STEP_W{1'b0}};
    end else if (s_valid && s_ready) begin
      div_reg     <= s_div;
      entry_reg   <= s_entry;
      funct6_reg  <= s_funct6;
      funct3_reg  <= s_funct3;
      wide_reg    <= s_wide;
      vd_read_reg <= s_vd_read;
      use_vs1_reg <= s_use_vs1;
      mask_en_reg <= s_mask_en;
      sew_reg     <= s_sew;
      vl_reg      <= s_vl;
      vstart_reg  <= s_vstart;
      vd_reg      <= s_vd;
      vs2_reg     <= s_vs2;
      vs1_reg     <= s_vs1;
      scalar_reg  <= s_scalar;
      vxrm_reg    <= s_vxrm;
      last_reg    <= load_vl_last[STEP_W+1:2];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      x_valid_reg     <= 1'b0;
      x_div_reg       <= 1'b0;
      div_pending_reg <= 1'b0;
      mul_count_reg   <= 3'd0;
    end else begin
      if (fire) begin
        x_valid_reg <= 1'b1;
        x_div_reg   <= div_reg;
      end else if (mul_issue || div_take) begin
        x_valid_reg <= 1'b0;
      end
      if (div_take) begin
        div_pending_reg <= 1'b1;
      end else if (div_valid) begin
        div_pending_reg <= 1'b0;
      end
      mul_count_reg <= mul_count_reg + {2'd0, mul_issue} - {2'd0, mul_valid};
    end
  end

  always @(posedge clk) begin
    if (fire) begin
      x_a_reg      <= operand_a;
      x_b_reg      <= operand_b;
      x_d_reg      <= operand_d;
      x_active_reg <= active;
      x_funct6_reg <= funct6_reg;
      x_funct3_reg <= funct3_reg;
      x_sew_reg    <= sew_reg;
      x_vxrm_reg   <= vxrm_reg;
      x_meta_reg   <= {entry_reg, rd_d_reg, part_d, dest_sew, active, last_for_dest, last_step};
    end
  end

  // MULTIPLIER
  // Each multiplier group is tagged with the slot of its write-back description.
  reg  [         1:0] mul_tag_reg;
  reg  [  META_W-1:0] mul_meta_reg [0:MUL_SLOTS-1];
  wire [         3:0] mul_sat;
  wire [       127:0] mul_result;
  wire [`TRI_VEC_TAG_W-1:0] mul_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      mul_tag_reg <= 2'd0;
    end else if (mul_issue) begin
      mul_tag_reg <= mul_tag_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (mul_issue) begin
      mul_meta_reg[mul_tag_reg] <= x_meta_reg;
    end
  end

  tri_vec_mul u_mul (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (mul_issue),
      .s_funct6(x_funct6_reg),
      .s_funct3(x_funct3_reg),
      .s_sew   (x_sew_reg),
      .s_vxrm  (x_vxrm_reg),
      .s_vs2   (x_a_reg),
      .s_vs1   (x_b_reg),
      .s_vd    (x_d_reg),
      .s_active(x_active_reg),
      .s_tag   ({6'd0, mul_tag_reg}),
      .m_valid (mul_valid),
      .m_result(mul_result),
      .m_sat   (mul_sat),
      .m_tag   (mul_tag)
  );

  // DIVIDER
  reg  [META_W-1:0] div_meta_reg;
  wire [     127:0] div_result;
  wire [`TRI_VEC_TAG_W-1:0] div_tag;

  always @(posedge clk) begin
    if (div_take) begin
      div_meta_reg <= x_meta_reg;
    end
  end

  tri_vec_div u_div (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (x_valid_reg && x_div_reg),
      .s_ready (div_ready),
      .s_funct6(x_funct6_reg),
      .s_funct3(x_funct3_reg),
      .s_sew   (x_sew_reg),
      .s_vs2   (x_a_reg),
      .s_vs1   (x_b_reg),
      .s_active(x_active_reg),
      .s_tag   ({`TRI_VEC_TAG_W{1'b0}}),
      .m_valid (div_valid),
      .m_result(div_result),
      .m_tag   (div_tag)
  );

  // WRITE
  wire [  META_W-1:0] w_meta = div_valid ? div_meta_reg : mul_meta_reg[mul_tag[1:0]];
  wire [       127:0] w_result = div_valid ? div_result : mul_result;
  wire [`TRI_VEC_QUEUE_W-1:0] w_entry;
  wire [`TRI_VEC_REG_W-1:0] w_reg;
  wire [         1:0] w_part;
  wire [`TRI_SEW_W-1:0] w_sew;
  wire [         3:0] w_active;
  wire                w_last_reg;
  wire                w_last_instr;

  assign {w_entry, w_reg, w_part, w_sew, w_active, w_last_reg, w_last_instr} = w_meta;

  integer k;
  always @(*) begin
    wr_data = 128'd0;
    wr_mask = 128'd0;
    for (k = 0; k < 4; k = k + 1) begin
      case (w_sew)
        `TRI_SEW_8: begin
          wr_data[{w_part, 5'd0}+k[6:0]*7'd8+:8] = w_result[k*32+:8];
          wr_mask[{w_part, 5'd0}+k[6:0]*7'd8+:8] = {8{w_active[k]}};
        end
        `TRI_SEW_16: begin
          wr_data[{w_part[0], 6'd0}+k[6:0]*7'd16+:16] = w_result[k*32+:16];
          wr_mask[{w_part[0], 6'd0}+k[6:0]*7'd16+:16] = {16{w_active[k]}};
        end
        default: begin
          wr_data[k*32+:32] = w_result[k*32+:32];
          wr_mask[k*32+:32] = {32{w_active[k]}};
        end
      endcase
    end
  end

  assign wr_valid     = mul_valid || div_valid;
  assign wr_reg       = w_reg;
  assign rel_wr       = wr_valid && w_last_reg;
  assign rel_wr_entry = w_entry;
  assign rel_wr_reg   = w_reg;
  assign done_valid   = wr_valid && w_last_instr;
  assign done_entry   = w_entry;
  assign sat          = mul_valid && (|mul_sat);
  assign busy         = busy_reg || x_valid_reg || div_pending_reg || (mul_count_reg != 3'd0);

  /* verilator lint_off UNUSEDSIGNAL */  // results return in order, so the tags are not needed
  wire unused_tags = ^{mul_tag[`TRI_VEC_TAG_W-1:2], div_tag};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
