// Zve32x vector unit: issue, register file, ALU, multiply-divide and permutation units.
`include "tri_vec_defs.vh"

module tri_vec (
    input wire clk,
    input wire rst_n,

    // CORE
    input  wire        s_vec_req_valid,
    input  wire [31:0] s_vec_req_instr,
    input  wire [31:0] s_vec_req_rs1,
    input  wire [31:0] s_vec_req_rs2,
    input  wire [31:0] s_vec_req_vtype,
    input  wire [31:0] s_vec_req_vl,
    input  wire [31:0] s_vec_req_vstart,
    input  wire [ 1:0] s_vec_req_vxrm,
    input  wire        s_vec_req_checked,
    output wire        s_vec_credit,
    output wire        s_vec_rsp_valid,
    output wire [31:0] s_vec_rsp_data,
    output wire        s_vec_sat,
    output wire        s_vec_idle,

    // LOAD-STORE UNIT
    // The hand-over of a vector memory instruction as it enters the queue, and its issue
    output wire                         m_vlsu_req_valid,
    output wire [                 31:0] m_vlsu_req_instr,
    output wire [                 31:0] m_vlsu_req_rs1,
    output wire [                 31:0] m_vlsu_req_rs2,
    output wire [                 31:0] m_vlsu_req_vtype,
    output wire [  `TRI_VEC_VL_W-1:0]   m_vlsu_req_vl,
    output wire [  `TRI_VEC_VL_W-1:0]   m_vlsu_req_vstart,
    output wire                         m_vlsu_req_checked,
    output wire                         m_vlsu_issue,
    input  wire [                  1:0] s_vlsu_rd_slot,
    input  wire [                  1:0] s_vlsu_wr_slot,
    input  wire [                  1:0] s_vlsu_done_slot,
    input  wire                         s_vlsu_rd_valid,
    output wire                         s_vlsu_rd_grant,
    input  wire [ `TRI_VEC_REG_W-1:0]   s_vlsu_rd_reg,
    input  wire                         s_vlsu_rd_last,
    output wire [      `TRI_VLEN-1:0]   s_vlsu_rd_data,
    input  wire                         s_vlsu_wr_valid,
    output wire                         s_vlsu_wr_grant,
    input  wire [ `TRI_VEC_REG_W-1:0]   s_vlsu_wr_reg,
    input  wire [      `TRI_VLEN-1:0]   s_vlsu_wr_data,
    input  wire [`TRI_VEC_BYTES-1:0]    s_vlsu_wr_be,
    input  wire                         s_vlsu_wr_last,
    input  wire                         s_vlsu_done
);

  localparam integer QW = `TRI_VEC_QUEUE_W;
  localparam integer RW = `TRI_VEC_REG_W;
  localparam integer VLEN = `TRI_VLEN;
  localparam integer NUM_REGS = `TRI_VEC_NUM_REGS;
  localparam integer SEQ_W = 8;
  localparam integer TAGS = 8;

  // READ AND WRITE PORTS OF THE REGISTER FILE
  localparam integer RD_ALU_A = 0;
  localparam integer RD_ALU_B = 1;
  localparam integer RD_MD_A = 2;
  localparam integer RD_MD_B = 3;
  localparam integer RD_MD_D = 4;
  localparam integer RD_PERM = 5;
  localparam integer RD_VLSU = 6;
  localparam integer READS = 7;
  localparam integer WRITES = 4;

  genvar lane;

  // ---------------------------------------------------------------------------------------
  // ISSUE
  // ---------------------------------------------------------------------------------------
  wire [              31:0] cand_instr;
  wire [    `TRI_SEW_W-1:0] cand_sew;
  wire [               2:0] cand_vlmul;
  wire [ `TRI_VEC_VL_W-1:0] cand_vl;
  wire [ `TRI_VEC_VL_W-1:0] cand_vstart;
  wire [               1:0] cand_vxrm;
  wire [`TRI_VALU_OP_W-1:0] dec_alu_op;
  wire [  `TRI_VFORM_W-1:0] dec_form;
  wire                      dec_use_vs2;
  wire                      dec_use_vs1;
  wire                      dec_ext_signed;
  wire                      dec_mask_en;
  wire                      dec_v0_data;
  wire                      dec_fxp;
  wire                      dec_md_div;
  wire                      dec_md_wide;
  wire                      dec_md_vd_read;
  wire [ `TRI_VEC_VL_W-1:0] dec_vl;
  wire [              31:0] dec_scalar;

  wire          to_alu;
  wire          alu_ready;
  wire [QW-1:0] alu_number;
  wire [QW-1:0] alu_sb_entry;
  wire          alu_sb_rd_a;
  wire          alu_sb_rd_b;
  wire          alu_sb_rd_v0;
  wire [RW-1:0] alu_sb_wr_reg;
  wire [RW-1:0] alu_rd_a_reg;
  wire [RW-1:0] alu_rd_b_reg;
  wire          alu_sb_ok;
  wire          alu_rel_rd_a;
  wire          alu_rel_rd_b;
  wire          alu_rel_wr;
  wire [QW-1:0] alu_rel_wr_entry;
  wire [RW-1:0] alu_rel_wr_reg;
  wire          alu_done;
  wire [QW-1:0] alu_done_entry;
  wire          alu_sat;
  wire          alu_busy;

  wire          to_md;
  wire          md_ready;
  wire [QW-1:0] md_number;
  wire [QW-1:0] md_sb_entry;
  wire          md_sb_rd_b;
  wire          md_sb_rd_v0;
  wire [RW-1:0] md_rd_a_reg;
  wire [RW-1:0] md_rd_b_reg;
  wire [RW-1:0] md_rd_d_reg;
  wire          md_sb_ok;
  wire          md_rel_rd_a;
  wire          md_rel_rd_b;
  wire          md_rel_wr;
  wire [QW-1:0] md_rel_wr_entry;
  wire [RW-1:0] md_rel_wr_reg;
  wire          md_done;
  wire [QW-1:0] md_done_entry;
  wire          md_sat;
  wire          md_busy;

  wire          to_perm;
  wire          perm_ready;
  wire          perm_rd_valid;
  wire [RW-1:0] perm_rd_reg;
  wire          perm_rd_last;
  wire          perm_rd_grant;
  wire          perm_wr_valid;
  wire [RW-1:0] perm_wr_reg;
  wire          perm_wr_grant;
  wire          perm_scalar_valid;
  wire [  31:0] perm_scalar_data;
  wire          perm_done;

  /* verilator lint_off UNUSEDSIGNAL */  // trace wires are read by bound monitors
  wire [   WRITES*SEQ_W-1:0] trace_wr_seq;
  wire [             TAGS:0] trace_done_valid;
  wire [(TAGS+1)*SEQ_W-1:0]  trace_done_seq;
  /* verilator lint_on UNUSEDSIGNAL */

  tri_vec_issue u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_vec_req_valid   (s_vec_req_valid),
      .s_vec_req_instr   (s_vec_req_instr),
      .s_vec_req_rs1     (s_vec_req_rs1),
      .s_vec_req_vtype   (s_vec_req_vtype),
      .s_vec_req_vl      (s_vec_req_vl),
      .s_vec_req_vstart  (s_vec_req_vstart),
      .s_vec_req_vxrm    (s_vec_req_vxrm),
      .s_vec_credit      (s_vec_credit),
      .s_vec_rsp_valid   (s_vec_rsp_valid),
      .s_vec_rsp_data    (s_vec_rsp_data),
      .s_vec_sat         (s_vec_sat),
      .s_vec_idle        (s_vec_idle),
      .cand_instr        (cand_instr),
      .cand_sew          (cand_sew),
      .cand_vlmul        (cand_vlmul),
      .cand_vl           (cand_vl),
      .cand_vstart       (cand_vstart),
      .cand_vxrm         (cand_vxrm),
      .dec_alu_op        (dec_alu_op),
      .dec_form          (dec_form),
      .dec_use_vs2       (dec_use_vs2),
      .dec_use_vs1       (dec_use_vs1),
      .dec_ext_signed    (dec_ext_signed),
      .dec_mask_en       (dec_mask_en),
      .dec_v0_data       (dec_v0_data),
      .dec_fxp           (dec_fxp),
      .dec_md_div        (dec_md_div),
      .dec_md_wide       (dec_md_wide),
      .dec_md_vd_read    (dec_md_vd_read),
      .dec_vl            (dec_vl),
      .dec_scalar        (dec_scalar),
      .m_alu_valid       (to_alu),
      .m_alu_ready       (alu_ready),
      .m_alu_entry       (alu_number),
      .alu_sb_entry      (alu_sb_entry),
      .alu_sb_rd_a       (alu_sb_rd_a),
      .alu_sb_rd_b       (alu_sb_rd_b),
      .alu_sb_rd_v0      (alu_sb_rd_v0),
      .alu_sb_wr_reg     (alu_sb_wr_reg),
      .alu_rd_a_reg      (alu_rd_a_reg),
      .alu_rd_b_reg      (alu_rd_b_reg),
      .alu_sb_ok         (alu_sb_ok),
      .alu_rel_rd_a      (alu_rel_rd_a),
      .alu_rel_rd_b      (alu_rel_rd_b),
      .alu_rel_wr        (alu_rel_wr),
      .alu_rel_wr_entry  (alu_rel_wr_entry),
      .alu_rel_wr_reg    (alu_rel_wr_reg),
      .alu_done          (alu_done),
      .alu_done_entry    (alu_done_entry),
      .alu_sat           (alu_sat),
      .alu_busy          (alu_busy),
      .m_md_valid        (to_md),
      .m_md_ready        (md_ready),
      .m_md_entry        (md_number),
      .md_sb_entry       (md_sb_entry),
      .md_sb_rd_b        (md_sb_rd_b),
      .md_sb_rd_v0       (md_sb_rd_v0),
      .md_rd_a_reg       (md_rd_a_reg),
      .md_rd_b_reg       (md_rd_b_reg),
      .md_rd_d_reg       (md_rd_d_reg),
      .md_sb_ok          (md_sb_ok),
      .md_rel_rd_a       (md_rel_rd_a),
      .md_rel_rd_b       (md_rel_rd_b),
      .md_rel_wr         (md_rel_wr),
      .md_rel_wr_entry   (md_rel_wr_entry),
      .md_rel_wr_reg     (md_rel_wr_reg),
      .md_done           (md_done),
      .md_done_entry     (md_done_entry),
      .md_sat            (md_sat),
      .md_busy           (md_busy),
      .m_perm_valid      (to_perm),
      .m_perm_ready      (perm_ready),
      .perm_rd_valid     (perm_rd_valid),
      .perm_rd_reg       (perm_rd_reg),
      .perm_rd_last      (perm_rd_last),
      .perm_rd_grant     (perm_rd_grant),
      .perm_wr_valid     (perm_wr_valid),
      .perm_wr_reg       (perm_wr_reg),
      .perm_wr_grant     (perm_wr_grant),
      .perm_scalar_valid (perm_scalar_valid),
      .perm_scalar_data  (perm_scalar_data),
      .perm_done         (perm_done),
      .m_vlsu_req_valid  (m_vlsu_req_valid),
      .m_vlsu_issue      (m_vlsu_issue),
      .s_vlsu_rd_slot    (s_vlsu_rd_slot),
      .s_vlsu_wr_slot    (s_vlsu_wr_slot),
      .s_vlsu_done_slot  (s_vlsu_done_slot),
      .s_vlsu_rd_valid   (s_vlsu_rd_valid),
      .s_vlsu_rd_grant   (s_vlsu_rd_grant),
      .s_vlsu_rd_reg     (s_vlsu_rd_reg),
      .s_vlsu_rd_last    (s_vlsu_rd_last),
      .s_vlsu_wr_valid   (s_vlsu_wr_valid),
      .s_vlsu_wr_grant   (s_vlsu_wr_grant),
      .s_vlsu_wr_reg     (s_vlsu_wr_reg),
      .s_vlsu_wr_last    (s_vlsu_wr_last),
      .s_vlsu_done       (s_vlsu_done),
      .trace_wr_seq      (trace_wr_seq),
      .trace_done_valid  (trace_done_valid),
      .trace_done_seq    (trace_done_seq)
  );

  // ---------------------------------------------------------------------------------------
  // REGISTER FILE
  // ---------------------------------------------------------------------------------------
  wire [    READS*RW-1:0] rf_rd_reg;
  wire [  READS*VLEN-1:0] rf_rd_data;
  wire [        VLEN-1:0] rf_v0;
  wire [      WRITES-1:0] rf_wr_valid;
  wire [   WRITES*RW-1:0] rf_wr_reg;
  wire [ WRITES*VLEN-1:0] rf_wr_data;
  wire [ WRITES*VLEN-1:0] rf_wr_mask;
  wire [NUM_REGS*VLEN-1:0] rf_state;

  tri_vec_regfile #(
      .READS (READS),
      .WRITES(WRITES)
  ) u_regfile (
      .clk     (clk),
      .rst_n   (rst_n),
      .rd_reg  (rf_rd_reg),
      .rd_data (rf_rd_data),
      .v0      (rf_v0),
      .wr_valid(rf_wr_valid),
      .wr_reg  (rf_wr_reg),
      .wr_data (rf_wr_data),
      .wr_mask (rf_wr_mask),
      .state   (rf_state)
  );

  // ---------------------------------------------------------------------------------------
  // ALU
  // ---------------------------------------------------------------------------------------
  wire          alu_wr_valid;
  wire [RW-1:0] alu_wr_reg;
  wire [VLEN-1:0] alu_wr_data;
  wire [VLEN-1:0] alu_wr_mask;

  tri_vec_alu_seq u_alu (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (to_alu),
      .s_ready     (alu_ready),
      .s_entry     (alu_number),
      .s_funct6    (cand_instr[`TRI_VFUNCT6_LSB+:6]),
      .s_funct3    (cand_instr[`TRI_VFUNCT3_LSB+:3]),
      .s_op        (dec_alu_op),
      .s_form      (dec_form),
      .s_use_vs2   (dec_use_vs2),
      .s_use_vs1   (dec_use_vs1),
      .s_ext_signed(dec_ext_signed),
      .s_mask_en   (dec_mask_en),
      .s_v0_data   (dec_v0_data),
      .s_fxp       (dec_fxp),
      .s_sew       (cand_sew),
      .s_vl        (dec_vl),
      .s_vstart    (cand_vstart),
      .s_vd        (cand_instr[`TRI_VVD_LSB+:RW]),
      .s_vs2       (cand_instr[`TRI_VVS2_LSB+:RW]),
      .s_vs1       (cand_instr[`TRI_VVS1_LSB+:RW]),
      .s_scalar    (dec_scalar),
      .s_vxrm      (cand_vxrm),
      .rd_a_reg    (alu_rd_a_reg),
      .rd_a_data   (rf_rd_data[RD_ALU_A*VLEN+:VLEN]),
      .rd_b_reg    (alu_rd_b_reg),
      .rd_b_data   (rf_rd_data[RD_ALU_B*VLEN+:VLEN]),
      .v0_data     (rf_v0),
      .sb_entry    (alu_sb_entry),
      .sb_rd_a     (alu_sb_rd_a),
      .sb_rd_b     (alu_sb_rd_b),
      .sb_rd_v0    (alu_sb_rd_v0),
      .sb_wr_reg   (alu_sb_wr_reg),
      .sb_ok       (alu_sb_ok),
      .rel_rd_a    (alu_rel_rd_a),
      .rel_rd_b    (alu_rel_rd_b),
      .rel_wr      (alu_rel_wr),
      .rel_wr_entry(alu_rel_wr_entry),
      .rel_wr_reg  (alu_rel_wr_reg),
      .done_valid  (alu_done),
      .done_entry  (alu_done_entry),
      .wr_valid    (alu_wr_valid),
      .wr_reg      (alu_wr_reg),
      .wr_data     (alu_wr_data),
      .wr_mask     (alu_wr_mask),
      .sat         (alu_sat),
      .busy        (alu_busy)
  );

  // ---------------------------------------------------------------------------------------
  // MULTIPLY AND DIVIDE
  // ---------------------------------------------------------------------------------------
  wire          md_wr_valid;
  wire [RW-1:0] md_wr_reg;
  wire [VLEN-1:0] md_wr_data;
  wire [VLEN-1:0] md_wr_mask;

  tri_vec_md_seq u_md (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (to_md),
      .s_ready     (md_ready),
      .s_entry     (md_number),
      .s_funct6    (cand_instr[`TRI_VFUNCT6_LSB+:6]),
      .s_funct3    (cand_instr[`TRI_VFUNCT3_LSB+:3]),
      .s_div       (dec_md_div),
      .s_wide      (dec_md_wide),
      .s_vd_read   (dec_md_vd_read),
      .s_use_vs1   (dec_use_vs1),
      .s_mask_en   (dec_mask_en),
      .s_sew       (cand_sew),
      .s_vl        (dec_vl),
      .s_vstart    (cand_vstart),
      .s_vd        (cand_instr[`TRI_VVD_LSB+:RW]),
      .s_vs2       (cand_instr[`TRI_VVS2_LSB+:RW]),
      .s_vs1       (cand_instr[`TRI_VVS1_LSB+:RW]),
      .s_scalar    (dec_scalar),
      .s_vxrm      (cand_vxrm),
      .rd_a_reg    (md_rd_a_reg),
      .rd_a_data   (rf_rd_data[RD_MD_A*VLEN+:VLEN]),
      .rd_b_reg    (md_rd_b_reg),
      .rd_b_data   (rf_rd_data[RD_MD_B*VLEN+:VLEN]),
      .rd_d_reg    (md_rd_d_reg),
      .rd_d_data   (rf_rd_data[RD_MD_D*VLEN+:VLEN]),
      .v0_data     (rf_v0),
      .sb_entry    (md_sb_entry),
      .sb_rd_b     (md_sb_rd_b),
      .sb_rd_v0    (md_sb_rd_v0),
      .sb_ok       (md_sb_ok),
      .rel_rd_a    (md_rel_rd_a),
      .rel_rd_b    (md_rel_rd_b),
      .rel_wr      (md_rel_wr),
      .rel_wr_entry(md_rel_wr_entry),
      .rel_wr_reg  (md_rel_wr_reg),
      .done_valid  (md_done),
      .done_entry  (md_done_entry),
      .wr_valid    (md_wr_valid),
      .wr_reg      (md_wr_reg),
      .wr_data     (md_wr_data),
      .wr_mask     (md_wr_mask),
      .sat         (md_sat),
      .busy        (md_busy)
  );

  // ---------------------------------------------------------------------------------------
  // PERMUTATION UNIT
  // ---------------------------------------------------------------------------------------
  wire [VLEN-1:0] perm_wr_data;
  wire [`TRI_VEC_BYTES-1:0] perm_wr_be;

  tri_vec_perm u_perm (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (to_perm),
      .s_ready       (perm_ready),
      .s_instr       (cand_instr),
      .s_sew         (cand_sew),
      .s_lmul        (cand_vlmul),
      .s_vl          (cand_vl),
      .s_vstart      (cand_vstart),
      .s_scalar      (dec_scalar),
      .m_rd_valid    (perm_rd_valid),
      .s_rd_grant    (perm_rd_grant),
      .m_rd_reg      (perm_rd_reg),
      .m_rd_last     (perm_rd_last),
      .s_rd_data     (rf_rd_data[RD_PERM*VLEN+:VLEN]),
      .m_wr_valid    (perm_wr_valid),
      .s_wr_grant    (perm_wr_grant),
      .m_wr_reg      (perm_wr_reg),
      .m_wr_data     (perm_wr_data),
      .m_wr_be       (perm_wr_be),
      .m_scalar_valid(perm_scalar_valid),
      .m_scalar_data (perm_scalar_data),
      .m_done        (perm_done)
  );

  // ---------------------------------------------------------------------------------------
  // LOAD-STORE UNIT PORT
  // ---------------------------------------------------------------------------------------
  assign m_vlsu_req_instr   = s_vec_req_instr;
  assign m_vlsu_req_rs1     = s_vec_req_rs1;
  assign m_vlsu_req_rs2     = s_vec_req_rs2;
  assign m_vlsu_req_vtype   = s_vec_req_vtype;
  assign m_vlsu_req_vl      = s_vec_req_vl[`TRI_VEC_VL_W-1:0];
  assign m_vlsu_req_vstart  = s_vec_req_vstart[`TRI_VEC_VL_W-1:0];
  assign m_vlsu_req_checked = s_vec_req_checked;
  assign s_vlsu_rd_data    = rf_rd_data[RD_VLSU*VLEN+:VLEN];

  // REGISTER FILE CONNECTIONS
  wire [`TRI_VEC_BYTES*8-1:0] vlsu_wr_mask;
  wire [`TRI_VEC_BYTES*8-1:0] perm_wr_mask;

  generate
    for (lane = 0; lane < `TRI_VEC_BYTES; lane = lane + 1) begin : g_byte_mask
      assign vlsu_wr_mask[lane*8+:8] = {8{s_vlsu_wr_be[lane]}};
      assign perm_wr_mask[lane*8+:8] = {8{perm_wr_be[lane]}};
    end
  endgenerate

  assign rf_rd_reg = {s_vlsu_rd_reg, perm_rd_reg, md_rd_d_reg, md_rd_b_reg, md_rd_a_reg,
                      alu_rd_b_reg, alu_rd_a_reg};
  assign rf_wr_valid = {s_vlsu_wr_grant, perm_wr_grant, md_wr_valid, alu_wr_valid};
  assign rf_wr_reg = {s_vlsu_wr_reg, perm_wr_reg, md_wr_reg, alu_wr_reg};
  assign rf_wr_data = {s_vlsu_wr_data, perm_wr_data, md_wr_data, alu_wr_data};
  assign rf_wr_mask = {vlsu_wr_mask, perm_wr_mask, md_wr_mask, alu_wr_mask};

  // ---------------------------------------------------------------------------------------
  // TRACE
  // ---------------------------------------------------------------------------------------
  // Per write port: the register written, its whole value after the write, and the dispatch
  // number of the instruction that wrote it.
  /* verilator lint_off UNUSEDSIGNAL */  // trace wires are read by bound monitors
  wire [    WRITES*VLEN-1:0] trace_wr_value;
  wire [         WRITES-1:0] trace_wr_valid = rf_wr_valid;
  wire [      WRITES*RW-1:0] trace_wr_reg = rf_wr_reg;
  wire [NUM_REGS*VLEN-1:0]   trace_regs = rf_state;
  /* verilator lint_on UNUSEDSIGNAL */

  tri_vec_trace #(
      .WRITES(WRITES)
  ) u_trace (
      .regs    (rf_state),
      .wr_reg  (rf_wr_reg),
      .wr_data (rf_wr_data),
      .wr_mask (rf_wr_mask),
      .wr_value(trace_wr_value)
  );

endmodule
