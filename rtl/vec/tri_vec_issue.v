// Vector issue: instruction queue, decode, in-flight tags, scoreboard and core responses.
`include "tri_vec_defs.vh"

module tri_vec_issue (
    input wire clk,
    input wire rst_n,

    // CORE
    input  wire        s_vec_req_valid,
    input  wire [31:0] s_vec_req_instr,
    input  wire [31:0] s_vec_req_rs1,
    input  wire [31:0] s_vec_req_vtype,
    input  wire [31:0] s_vec_req_vl,
    input  wire [31:0] s_vec_req_vstart,
    input  wire [ 1:0] s_vec_req_vxrm,
    output wire        s_vec_credit,
    output wire        s_vec_rsp_valid,
    output wire [31:0] s_vec_rsp_data,
    output wire        s_vec_sat,
    output wire        s_vec_idle,

    // DECODED HEAD INSTRUCTION
    output wire [               31:0] cand_instr,
    output wire [   `TRI_SEW_W-1:0] cand_sew,
    output wire [                2:0] cand_vlmul,
    output wire [  `TRI_VEC_VL_W-1:0] cand_vl,
    output wire [  `TRI_VEC_VL_W-1:0] cand_vstart,
    output wire [                1:0] cand_vxrm,
    output wire [ `TRI_VALU_OP_W-1:0] dec_alu_op,
    output wire [   `TRI_VFORM_W-1:0] dec_form,
    output wire                       dec_use_vs2,
    output wire                       dec_use_vs1,
    output wire                       dec_ext_signed,
    output wire                       dec_mask_en,
    output wire                       dec_v0_data,
    output wire                       dec_fxp,
    output wire                       dec_md_div,
    output wire                       dec_md_wide,
    output wire                       dec_md_vd_read,
    output wire [  `TRI_VEC_VL_W-1:0] dec_vl,
    output wire [               31:0] dec_scalar,

    // ALU
    output wire                       m_alu_valid,
    input  wire                       m_alu_ready,
    output wire [`TRI_VEC_QUEUE_W-1:0] m_alu_entry,
    input  wire [`TRI_VEC_QUEUE_W-1:0] alu_sb_entry,
    input  wire                       alu_sb_rd_a,
    input  wire                       alu_sb_rd_b,
    input  wire                       alu_sb_rd_v0,
    input  wire [ `TRI_VEC_REG_W-1:0] alu_sb_wr_reg,
    input  wire [ `TRI_VEC_REG_W-1:0] alu_rd_a_reg,
    input  wire [ `TRI_VEC_REG_W-1:0] alu_rd_b_reg,
    output wire                       alu_sb_ok,
    input  wire                       alu_rel_rd_a,
    input  wire                       alu_rel_rd_b,
    input  wire                       alu_rel_wr,
    input  wire [`TRI_VEC_QUEUE_W-1:0] alu_rel_wr_entry,
    input  wire [ `TRI_VEC_REG_W-1:0] alu_rel_wr_reg,
    input  wire                       alu_done,
    input  wire [`TRI_VEC_QUEUE_W-1:0] alu_done_entry,
    input  wire                       alu_sat,
    input  wire                       alu_busy,

    // MULTIPLY AND DIVIDE
    output wire                       m_md_valid,
    input  wire                       m_md_ready,
    output wire [`TRI_VEC_QUEUE_W-1:0] m_md_entry,
    input  wire [`TRI_VEC_QUEUE_W-1:0] md_sb_entry,
    input  wire                       md_sb_rd_b,
    input  wire                       md_sb_rd_v0,
    input  wire [ `TRI_VEC_REG_W-1:0] md_rd_a_reg,
    input  wire [ `TRI_VEC_REG_W-1:0] md_rd_b_reg,
    input  wire [ `TRI_VEC_REG_W-1:0] md_rd_d_reg,
    output wire                       md_sb_ok,
    input  wire                       md_rel_rd_a,
    input  wire                       md_rel_rd_b,
    input  wire                       md_rel_wr,
    input  wire [`TRI_VEC_QUEUE_W-1:0] md_rel_wr_entry,
    input  wire [ `TRI_VEC_REG_W-1:0] md_rel_wr_reg,
    input  wire                       md_done,
    input  wire [`TRI_VEC_QUEUE_W-1:0] md_done_entry,
    input  wire                       md_sat,
    input  wire                       md_busy,

    // PERMUTATION UNIT
    output wire                       m_perm_valid,
    input  wire                       m_perm_ready,
    input  wire                       perm_rd_valid,
    input  wire [ `TRI_VEC_REG_W-1:0] perm_rd_reg,
    input  wire                       perm_rd_last,
    output wire                       perm_rd_grant,
    input  wire                       perm_wr_valid,
    input  wire [ `TRI_VEC_REG_W-1:0] perm_wr_reg,
    output wire                       perm_wr_grant,
    input  wire                       perm_scalar_valid,
    input  wire [               31:0] perm_scalar_data,
    input  wire                       perm_done,

    // LOAD-STORE UNIT
    // A vector memory instruction is handed over with the core's request, in the cycle it
    // enters the queue, and issued later in queue order.
    output wire                         m_vlsu_req_valid,
    output wire                         m_vlsu_issue,
    input  wire [                  1:0] s_vlsu_rd_slot,
    input  wire [                  1:0] s_vlsu_wr_slot,
    input  wire [                  1:0] s_vlsu_done_slot,
    input  wire                         s_vlsu_rd_valid,
    output wire                         s_vlsu_rd_grant,
    input  wire [ `TRI_VEC_REG_W-1:0]   s_vlsu_rd_reg,
    input  wire                         s_vlsu_rd_last,
    input  wire                         s_vlsu_wr_valid,
    output wire                         s_vlsu_wr_grant,
    input  wire [ `TRI_VEC_REG_W-1:0]   s_vlsu_wr_reg,
    input  wire                         s_vlsu_wr_last,
    input  wire                         s_vlsu_done,

    // TRACE
    output wire [ 4*8-1:0] trace_wr_seq,
    output wire [     8:0] trace_done_valid,
    output wire [ 9*8-1:0] trace_done_seq
);

  localparam integer DEPTH = `TRI_VEC_QUEUE_ENTRIES;
  localparam integer QW = `TRI_VEC_QUEUE_ENTRY_W;
  localparam integer RW = `TRI_VEC_REG_W;
  localparam integer NUM_REGS = `TRI_VEC_NUM_REGS;
  localparam integer SEQ_W = 8;
  localparam integer TAGS = 8;
  localparam integer TAG_W = 3;

  // WRITE PORTS OF THE REGISTER FILE
  localparam integer WR_ALU = 0;
  localparam integer WR_MD = 1;
  localparam integer WR_PERM = 2;
  localparam integer WR_VLSU = 3;
  localparam integer WRITES = 4;

  genvar e;
  integer i;
  integer k;

  // ---------------------------------------------------------------------------------------
  // INSTRUCTION QUEUE
  // ---------------------------------------------------------------------------------------
  // An entry holds its instruction from dispatch until the instruction issues to its unit.
  reg [          31:0] q_instr_reg  [0:DEPTH-1];
  reg [          31:0] q_rs1_reg    [0:DEPTH-1];
  reg [           4:0] q_vtype_reg  [0:DEPTH-1];
  reg [`TRI_VEC_VL_W-1:0] q_vl_reg  [0:DEPTH-1];
  reg [`TRI_VEC_VL_W-1:0] q_vstart_reg[0:DEPTH-1];
  reg [           1:0] q_vxrm_reg   [0:DEPTH-1];
  reg [  NUM_REGS-1:0] q_write_reg  [0:DEPTH-1];
  reg [     DEPTH-1:0] q_valid_reg;
  reg [        QW-1:0] head_reg;
  reg [        QW-1:0] tail_reg;
  reg [     SEQ_W-1:0] issue_seq_reg;  // dispatch number of the head entry

  wire issue_fire;
  wire issue_no_work;

  // The registers an entry will write, decoded as it enters. A vector memory instruction that
  // has been handed over but not issued reads its mask and index registers once no older
  // entry and no tag has them left to write.
  wire [`TRI_VEC_UNIT_W-1:0] in_unit;
  wire [       NUM_REGS-1:0] in_write;

  /* verilator lint_off PINCONNECTEMPTY */  // only the unit and the writes are needed here
  tri_vec_decode u_in_decode (
      .instr      (s_vec_req_instr),
      .vlmul      (s_vec_req_vtype[`TRI_VTYPE_VLMUL_LSB+:3]),
      .sew        (s_vec_req_vtype[`TRI_VTYPE_VSEW_LSB+:`TRI_SEW_W]),
      .vl         (s_vec_req_vl[`TRI_VEC_VL_W-1:0]),
      .vstart     (s_vec_req_vstart[`TRI_VEC_VL_W-1:0]),
      .rs1        (s_vec_req_rs1),
      .unit       (in_unit),
      .alu_op     (),
      .form       (),
      .use_vs2    (),
      .use_vs1    (),
      .ext_signed (),
      .mask_en    (),
      .v0_data    (),
      .fxp        (),
      .md_div     (),
      .md_wide    (),
      .md_vd_read (),
      .vl_eff     (),
      .scalar     (),
      .pend_write (in_write),
      .pend_read  (),
      .no_work    (),
      .src_overlap()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk) begin
    if (s_vec_req_valid) begin
      q_instr_reg[tail_reg]  <= s_vec_req_instr;
      q_rs1_reg[tail_reg]    <= s_vec_req_rs1;
      q_vtype_reg[tail_reg]  <= s_vec_req_vtype[4:0];
      q_vl_reg[tail_reg]     <= s_vec_req_vl[`TRI_VEC_VL_W-1:0];
      q_vstart_reg[tail_reg] <= s_vec_req_vstart[`TRI_VEC_VL_W-1:0];
      q_vxrm_reg[tail_reg]   <= s_vec_req_vxrm;
      q_write_reg[tail_reg]  <= in_write;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      q_valid_reg   <= {DEPTH{1'b0}};
      head_reg      <= {QW{1'b0}};
      tail_reg      <= {QW{1'b0}};
      issue_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      if (issue_fire) begin
        q_valid_reg[head_reg] <= 1'b0;
        head_reg              <= head_reg + 1'b1;
        issue_seq_reg         <= issue_seq_reg + 1'b1;
      end
      if (s_vec_req_valid) begin
        q_valid_reg[tail_reg] <= 1'b1;
        tail_reg              <= tail_reg + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // DECODE OF THE NEXT INSTRUCTION TO ISSUE
  // ---------------------------------------------------------------------------------------
  wire [ 4:0] cand_vtype = q_vtype_reg[head_reg];
  wire cand_valid = q_valid_reg[head_reg];

  assign cand_instr  = q_instr_reg[head_reg];
  assign cand_vl     = q_vl_reg[head_reg];
  assign cand_vstart = q_vstart_reg[head_reg];
  assign cand_sew    = cand_vtype[`TRI_VTYPE_VSEW_LSB+:`TRI_SEW_W];
  assign cand_vlmul  = cand_vtype[`TRI_VTYPE_VLMUL_LSB+:3];
  assign cand_vxrm   = q_vxrm_reg[head_reg];

  wire [`TRI_VEC_UNIT_W-1:0] dec_unit;
  wire [               31:0] dec_pend_write;
  wire [               31:0] dec_pend_read;
  wire                       dec_no_work;
  wire                       dec_src_overlap;

  tri_vec_decode u_decode (
      .instr      (cand_instr),
      .vlmul     (cand_vlmul),
      .sew       (cand_sew),
      .vl        (cand_vl),
      .vstart    (cand_vstart),
      .rs1       (q_rs1_reg[head_reg]),
      .unit      (dec_unit),
      .alu_op    (dec_alu_op),
      .form      (dec_form),
      .use_vs2   (dec_use_vs2),
      .use_vs1   (dec_use_vs1),
      .ext_signed(dec_ext_signed),
      .mask_en   (dec_mask_en),
      .v0_data   (dec_v0_data),
      .fxp       (dec_fxp),
      .md_div    (dec_md_div),
      .md_wide   (dec_md_wide),
      .md_vd_read(dec_md_vd_read),
      .vl_eff    (dec_vl),
      .scalar    (dec_scalar),
      .pend_write(dec_pend_write),
      .pend_read (dec_pend_read),
      .no_work    (dec_no_work),
      .src_overlap(dec_src_overlap)
  );

  // ---------------------------------------------------------------------------------------
  // IN-FLIGHT TAGS
  // ---------------------------------------------------------------------------------------
  // An instruction takes a free tag when it issues and gives it back when its unit reports
  // it done. The row of a tag holds the tags that were in flight at its issue, which are
  // exactly the older instructions still running, because issue is in program order.
  reg  [   TAGS-1:0] tag_held_reg;
  reg  [   TAGS-1:0] tag_older_reg [0:TAGS-1];
  reg  [  SEQ_W-1:0] tag_seq_reg   [0:TAGS-1];
  wire [   TAGS-1:0] tag_release;
  reg  [  TAG_W-1:0] new_tag;
  reg                tag_free;

  function [TAGS-1:0] tag_one_hot;
    input [TAG_W-1:0] tag;
    begin
      tag_one_hot      = {TAGS{1'b0}};
      tag_one_hot[tag] = 1'b1;
    end
  endfunction

  // Lowest free tag
  always @(*) begin
    new_tag  = {TAG_W{1'b0}};
    tag_free = 1'b0;
    for (i = TAGS - 1; i >= 0; i = i - 1) begin
      if (!tag_held_reg[i]) begin
        new_tag  = i[TAG_W-1:0];
        tag_free = 1'b1;
      end
    end
  end

  // ISSUE
  wire alu_ready = m_alu_ready;
  wire md_ready = m_md_ready;
  wire perm_ready = m_perm_ready;

  // The ALU and the multiply-divide sequencer number their instructions modulo four, as
  // tri_vlsu numbers its slots, and every number and slot remembers its tag.
  localparam integer SLOTS = 4;
  localparam integer SLOT_W = 2;

  reg  [SLOT_W-1:0] alu_number_reg;
  reg  [ TAG_W-1:0] alu_tag_reg       [0:SLOTS-1];
  reg  [       2:0] alu_count_reg;
  reg  [SLOT_W-1:0] md_number_reg;
  reg  [ TAG_W-1:0] md_tag_reg        [0:SLOTS-1];
  reg  [       2:0] md_count_reg;
  reg               perm_busy_reg;
  reg  [ TAG_W-1:0] perm_tag_reg;
  reg  [SLOT_W-1:0] vlsu_slot_reg;
  reg  [ TAG_W-1:0] vlsu_slot_tag_reg [0:SLOTS-1];
  reg  [       2:0] vlsu_count_reg;
  wire [ TAG_W-1:0] vlsu_rd_tag = vlsu_slot_tag_reg[s_vlsu_rd_slot];
  wire [ TAG_W-1:0] vlsu_wr_tag = vlsu_slot_tag_reg[s_vlsu_wr_slot];
  wire [ TAG_W-1:0] vlsu_done_tag = vlsu_slot_tag_reg[s_vlsu_done_slot];
  wire              vlsu_busy = vlsu_count_reg != 3'd0;

  // The load-store unit numbers its slots in hand-over order, which is also issue order. A
  // slot keeps the queue entry of its instruction until the instruction issues.
  reg  [SLOT_W-1:0] vlsu_in_slot_reg;
  reg  [ SLOTS-1:0] vlsu_issued_reg;
  reg  [    QW-1:0] vlsu_entry_reg    [0:SLOTS-1];
  wire              vlsu_in = s_vec_req_valid && (in_unit == `TRI_VEC_UNIT_VLSU);

  wire to_alu = cand_valid && ~dec_no_work && (dec_unit == `TRI_VEC_UNIT_ALU) && tag_free &&
      (alu_count_reg != 3'd4);
  wire to_md = cand_valid && ~dec_no_work && (dec_unit == `TRI_VEC_UNIT_MD) && tag_free &&
      (md_count_reg != 3'd4);
  wire to_perm = cand_valid && (dec_unit == `TRI_VEC_UNIT_PERM) && tag_free && ~perm_busy_reg;
  // The load-store unit already holds the instruction, so it needs only a tag.
  wire to_vlsu = cand_valid && (dec_unit == `TRI_VEC_UNIT_VLSU) && tag_free;
  wire alu_take = to_alu && alu_ready;
  wire md_take = to_md && md_ready;
  wire perm_take = to_perm && perm_ready;
  wire vlsu_take = to_vlsu;
  wire tag_take = alu_take || md_take || perm_take || vlsu_take;

  assign issue_no_work = cand_valid && dec_no_work;
  assign issue_fire = issue_no_work || tag_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      alu_number_reg <= {SLOT_W{1'b0}};
      alu_count_reg  <= 3'd0;
      md_number_reg  <= {SLOT_W{1'b0}};
      md_count_reg   <= 3'd0;
      perm_busy_reg  <= 1'b0;
      perm_tag_reg   <= {TAG_W{1'b0}};
      vlsu_slot_reg  <= {SLOT_W{1'b0}};
      vlsu_count_reg <= 3'd0;
      vlsu_in_slot_reg <= {SLOT_W{1'b0}};
      vlsu_issued_reg  <= {SLOTS{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        alu_tag_reg[i]       <= {TAG_W{1'b0}};
        md_tag_reg[i]        <= {TAG_W{1'b0}};
        vlsu_slot_tag_reg[i] <= {TAG_W{1'b0}};
        vlsu_entry_reg[i]    <= {QW{1'b0}};
      end
    end else begin
      if (alu_take) begin
        alu_tag_reg[alu_number_reg] <= new_tag;
        alu_number_reg <= alu_number_reg + 1'b1;
      end
      alu_count_reg <= alu_count_reg + {2'd0, alu_take} - {2'd0, alu_done};
      if (md_take) begin
        md_tag_reg[md_number_reg] <= new_tag;
        md_number_reg <= md_number_reg + 1'b1;
      end
      md_count_reg <= md_count_reg + {2'd0, md_take} - {2'd0, md_done};
      if (perm_take) begin
        perm_busy_reg <= 1'b1;
        perm_tag_reg  <= new_tag;
      end else if (perm_done) begin
        perm_busy_reg <= 1'b0;
      end
      if (vlsu_take) begin
        vlsu_slot_tag_reg[vlsu_slot_reg] <= new_tag;
        vlsu_slot_reg <= vlsu_slot_reg + 1'b1;
      end
      vlsu_count_reg <= vlsu_count_reg + {2'd0, vlsu_take} - {2'd0, s_vlsu_done};
      if (vlsu_in) begin
        vlsu_entry_reg[vlsu_in_slot_reg] <= tail_reg;
        vlsu_in_slot_reg <= vlsu_in_slot_reg + 1'b1;
      end
      if (s_vlsu_done) begin
        vlsu_issued_reg[s_vlsu_done_slot] <= 1'b0;
      end
      if (vlsu_take) begin
        vlsu_issued_reg[vlsu_slot_reg] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // SCOREBOARD
  // ---------------------------------------------------------------------------------------
  // Each tag keeps the registers it still has to write and still has to read. A unit working
  // for tag t reads register r once no older tag has r left to write, and writes r once no
  // older tag has r left to read or write.
  reg  [NUM_REGS-1:0] pend_write_reg[0:TAGS-1];
  reg  [NUM_REGS-1:0] pend_read_reg [0:TAGS-1];
  reg  [NUM_REGS-1:0] older_write   [0:TAGS-1];
  reg  [NUM_REGS-1:0] older_any     [0:TAGS-1];
  reg  [NUM_REGS-1:0] clear_write   [0:TAGS-1];
  reg  [NUM_REGS-1:0] clear_read    [0:TAGS-1];

  // A tag that is not held has empty masks, so its bit in a row needs no further check
  always @(*) begin
    for (i = 0; i < TAGS; i = i + 1) begin
      older_write[i] = {NUM_REGS{1'b0}};
      older_any[i]   = {NUM_REGS{1'b0}};
      for (k = 0; k < TAGS; k = k + 1) begin
        if (tag_older_reg[i][k]) begin
          older_write[i] = older_write[i] | pend_write_reg[k];
          older_any[i]   = older_any[i] | pend_write_reg[k] | pend_read_reg[k];
        end
      end
    end
  end

  // Unit requests
  wire [TAG_W-1:0] alu_sb_tag = alu_tag_reg[alu_sb_entry];
  wire [TAG_W-1:0] md_sb_tag = md_tag_reg[md_sb_entry];

  wire [NUM_REGS-1:0] alu_ow = older_write[alu_sb_tag];
  wire [NUM_REGS-1:0] alu_oa = older_any[alu_sb_tag];
  wire [NUM_REGS-1:0] md_ow = older_write[md_sb_tag];
  wire [NUM_REGS-1:0] md_oa = older_any[md_sb_tag];
  wire [NUM_REGS-1:0] perm_ow = older_write[perm_tag_reg];
  wire [NUM_REGS-1:0] perm_oa = older_any[perm_tag_reg];
  wire [NUM_REGS-1:0] vlsu_ow = older_write[vlsu_rd_tag];
  wire [NUM_REGS-1:0] vlsu_oa = older_any[vlsu_wr_tag];

  assign alu_sb_ok = ~(alu_sb_rd_a && alu_ow[alu_rd_a_reg]) && ~(alu_sb_rd_b && alu_ow[alu_rd_b_reg]) &&
      ~(alu_sb_rd_v0 && alu_ow[0]) && ~alu_oa[alu_sb_wr_reg];
  assign md_sb_ok = ~md_ow[md_rd_a_reg] && ~(md_sb_rd_b && md_ow[md_rd_b_reg]) &&
      ~(md_sb_rd_v0 && md_ow[0]) && ~md_oa[md_rd_d_reg];
  assign perm_rd_grant = perm_rd_valid && perm_busy_reg && ~perm_ow[perm_rd_reg];
  assign perm_wr_grant = perm_wr_valid && perm_busy_reg && ~perm_oa[perm_wr_reg];

  // A read for a slot that has not issued yet comes from the unit's element check or its
  // probe. Every tag is older then, and so is every queue entry ahead of the slot's entry.
  wire              rd_issued = vlsu_issued_reg[s_vlsu_rd_slot];
  wire [    QW-1:0] rd_age = vlsu_entry_reg[s_vlsu_rd_slot] - head_reg;
  reg  [    QW-1:0] entry_age;
  reg  [NUM_REGS-1:0] ahead_write;

  always @(*) begin
    ahead_write = {NUM_REGS{1'b0}};
    for (i = 0; i < TAGS; i = i + 1) begin
      ahead_write = ahead_write | pend_write_reg[i];
    end
    for (i = 0; i < DEPTH; i = i + 1) begin
      entry_age = i[QW-1:0] - head_reg;
      if (q_valid_reg[i] && (entry_age < rd_age)) begin
        ahead_write = ahead_write | q_write_reg[i];
      end
    end
  end

  assign s_vlsu_rd_grant = s_vlsu_rd_valid &&
      (rd_issued ? ~vlsu_ow[s_vlsu_rd_reg] : ~ahead_write[s_vlsu_rd_reg]);
  assign s_vlsu_wr_grant = s_vlsu_wr_valid && vlsu_busy && ~vlsu_oa[s_vlsu_wr_reg];

  // Releases
  wire [TAG_W-1:0] alu_wr_tag = alu_tag_reg[alu_rel_wr_entry];
  wire [TAG_W-1:0] alu_done_tag = alu_tag_reg[alu_done_entry];
  wire [TAG_W-1:0] md_wr_tag = md_tag_reg[md_rel_wr_entry];
  wire [TAG_W-1:0] md_done_tag = md_tag_reg[md_done_entry];

  function [NUM_REGS-1:0] one_hot;
    input [RW-1:0] index;
    begin
      one_hot        = {NUM_REGS{1'b0}};
      one_hot[index] = 1'b1;
    end
  endfunction

  // A source group may contain v0. Its read reservation stays until done when the steps
  // still to come need v0 as mask or carry, and so do all reads of overlapping source groups.
  reg [TAGS-1:0] hold_reads_reg;

  wire alu_release_a = ((alu_rd_a_reg != {RW{1'b0}}) || ~alu_sb_rd_v0) && ~hold_reads_reg[alu_sb_tag];
  wire alu_release_b = ((alu_rd_b_reg != {RW{1'b0}}) || ~alu_sb_rd_v0) && ~hold_reads_reg[alu_sb_tag];
  wire md_release_a = ((md_rd_a_reg != {RW{1'b0}}) || ~md_sb_rd_v0) && ~hold_reads_reg[md_sb_tag];
  wire md_release_b = ((md_rd_b_reg != {RW{1'b0}}) || ~md_sb_rd_v0) && ~hold_reads_reg[md_sb_tag];

  generate
    for (e = 0; e < TAGS; e = e + 1) begin : g_clear
      wire [TAG_W-1:0] tag = e[TAG_W-1:0];

      always @(*) begin
        clear_write[e] = {NUM_REGS{1'b0}};
        clear_read[e]  = {NUM_REGS{1'b0}};
        if (alu_rel_wr && (alu_wr_tag == tag)) begin
          clear_write[e] = clear_write[e] | one_hot(alu_rel_wr_reg);
        end
        if (md_rel_wr && (md_wr_tag == tag)) begin
          clear_write[e] = clear_write[e] | one_hot(md_rel_wr_reg);
        end
        if (s_vlsu_wr_grant && s_vlsu_wr_last && (vlsu_wr_tag == tag)) begin
          clear_write[e] = clear_write[e] | one_hot(s_vlsu_wr_reg);
        end
        // The permutation unit writes every destination register exactly once
        if (perm_wr_grant && (perm_tag_reg == tag)) begin
          clear_write[e] = clear_write[e] | one_hot(perm_wr_reg);
        end
        if (alu_rel_rd_a && alu_release_a && (alu_sb_tag == tag)) begin
          clear_read[e] = clear_read[e] | one_hot(alu_rd_a_reg);
        end
        if (alu_rel_rd_b && alu_release_b && (alu_sb_tag == tag)) begin
          clear_read[e] = clear_read[e] | one_hot(alu_rd_b_reg);
        end
        if (md_rel_rd_a && md_release_a && (md_sb_tag == tag)) begin
          clear_read[e] = clear_read[e] | one_hot(md_rd_a_reg);
        end
        if (md_rel_rd_b && md_release_b && (md_sb_tag == tag)) begin
          clear_read[e] = clear_read[e] | one_hot(md_rd_b_reg);
        end
        if (s_vlsu_rd_grant && s_vlsu_rd_last && (vlsu_rd_tag == tag)) begin
          clear_read[e] = clear_read[e] | one_hot(s_vlsu_rd_reg);
        end
        if (perm_rd_grant && perm_rd_last && (perm_tag_reg == tag)) begin
          clear_read[e] = clear_read[e] | one_hot(perm_rd_reg);
        end
      end
    end
  endgenerate

  // Done releases the tag and everything it still holds
  wire [TAGS-1:0] release_alu = {TAGS{alu_done}} & tag_one_hot(alu_done_tag);
  wire [TAGS-1:0] release_md = {TAGS{md_done}} & tag_one_hot(md_done_tag);
  wire [TAGS-1:0] release_perm = {TAGS{perm_done}} & tag_one_hot(perm_tag_reg);
  wire [TAGS-1:0] release_vlsu = {TAGS{s_vlsu_done}} & tag_one_hot(vlsu_done_tag);
  assign tag_release = release_alu | release_md | release_perm | release_vlsu;

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_held_reg   <= {TAGS{1'b0}};
      hold_reads_reg <= {TAGS{1'b0}};
      for (i = 0; i < TAGS; i = i + 1) begin
        tag_older_reg[i] <= {TAGS{1'b0}};
        tag_seq_reg[i]   <= {SEQ_W{1'b0}};
      end
    end else begin
      for (i = 0; i < TAGS; i = i + 1) begin
        tag_older_reg[i] <= tag_older_reg[i] & ~tag_release;
      end
      tag_held_reg <= (tag_held_reg & ~tag_release) | ({TAGS{tag_take}} & tag_one_hot(new_tag));
      if (tag_take) begin
        tag_older_reg[new_tag]  <= tag_held_reg & ~tag_release;
        tag_seq_reg[new_tag]    <= issue_seq_reg;
        hold_reads_reg[new_tag] <= dec_src_overlap;
      end
    end
  end

  generate
    for (e = 0; e < TAGS; e = e + 1) begin : g_sb
      always @(posedge clk) begin
        if (!rst_n) begin
          pend_write_reg[e] <= {NUM_REGS{1'b0}};
          pend_read_reg[e]  <= {NUM_REGS{1'b0}};
        end else if (tag_release[e]) begin
          pend_write_reg[e] <= {NUM_REGS{1'b0}};
          pend_read_reg[e]  <= {NUM_REGS{1'b0}};
        end else if (tag_take && (new_tag == e[TAG_W-1:0])) begin
          pend_write_reg[e] <= dec_pend_write;
          pend_read_reg[e]  <= dec_pend_read;
        end else begin
          pend_write_reg[e] <= pend_write_reg[e] & ~clear_write[e];
          pend_read_reg[e]  <= pend_read_reg[e] & ~clear_read[e];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // UNIT AND LOAD-STORE UNIT PORTS
  // ---------------------------------------------------------------------------------------
  assign m_alu_valid  = to_alu;
  assign m_alu_entry  = alu_number_reg;
  assign m_md_valid   = to_md;
  assign m_md_entry   = md_number_reg;
  assign m_perm_valid = to_perm;

  assign m_vlsu_req_valid = vlsu_in;
  assign m_vlsu_issue     = vlsu_take;

  // ---------------------------------------------------------------------------------------
  // CORE RESPONSES
  // ---------------------------------------------------------------------------------------
  // Vector memory instructions hold no credit
  reg        credit_reg;
  reg        rsp_valid_reg;
  reg [31:0] rsp_data_reg;
  reg        sat_reg;
  reg        idle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg    <= 1'b0;
      rsp_valid_reg <= 1'b0;
      rsp_data_reg  <= 32'd0;
      sat_reg       <= 1'b0;
      idle_reg      <= 1'b1;
    end else begin
      credit_reg    <= issue_fire && ~vlsu_take;
      rsp_valid_reg <= perm_scalar_valid;
      rsp_data_reg  <= perm_scalar_valid ? perm_scalar_data : rsp_data_reg;
      sat_reg       <= alu_sat || md_sat;
      idle_reg      <= ~|q_valid_reg && ~|tag_held_reg && ~s_vec_req_valid && ~alu_busy && ~md_busy && ~perm_busy_reg &&
          ~vlsu_busy && ~perm_scalar_valid && ~alu_sat && ~md_sat;
    end
  end

  assign s_vec_credit    = credit_reg;
  assign s_vec_rsp_valid = rsp_valid_reg;
  assign s_vec_rsp_data  = rsp_data_reg;
  assign s_vec_sat       = sat_reg;
  assign s_vec_idle      = idle_reg && ~rsp_valid_reg && ~sat_reg;

  // ---------------------------------------------------------------------------------------
  // TRACE
  // ---------------------------------------------------------------------------------------
  // Per write port the dispatch number of the instruction that wrote it. Lane t of the done
  // trace ends the instruction of tag t, and the last lane one with nothing to do at issue.
  wire [TAG_W-1:0] wr_tag[0:WRITES-1];

  assign trace_done_valid = {issue_no_work, tag_release};

  generate
    for (e = 0; e < TAGS; e = e + 1) begin : g_trace_done
      assign trace_done_seq[e*SEQ_W+:SEQ_W] = tag_seq_reg[e];
    end
  endgenerate
  assign trace_done_seq[TAGS*SEQ_W+:SEQ_W] = issue_seq_reg;

  assign wr_tag[WR_ALU]  = alu_wr_tag;
  assign wr_tag[WR_MD]   = md_wr_tag;
  assign wr_tag[WR_PERM] = perm_tag_reg;
  assign wr_tag[WR_VLSU] = vlsu_wr_tag;

  generate
    for (e = 0; e < WRITES; e = e + 1) begin : g_trace_write
      assign trace_wr_seq[e*SEQ_W+:SEQ_W] = tag_seq_reg[wr_tag[e]];
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */  // vl and vstart never exceed 128, vsew bit 2 is 0 with
                                          // SEW 32 at most, and the tail and mask policies
                                          // do not change issue
  wire unused_req = ^{s_vec_req_vtype[31:5], s_vec_req_vl[31:`TRI_VEC_VL_W],
                      s_vec_req_vstart[31:`TRI_VEC_VL_W]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
