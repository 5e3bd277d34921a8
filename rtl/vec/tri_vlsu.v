// Vector load-store unit of one hart, between its tri_vec and the tile crossbar.
`include "tri_defs.vh"
`include "tri_vec_defs.vh"

module tri_vlsu #(
    parameter         [31:0] WINDOW_BASE = `TRI_WINDOW_BASE_DEFAULT,
    parameter integer        ENABLE_PMP  = 1
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    // the hart's number, fixed by the tile: the request source and the tile
    input  wire [                   `TRI_HART_W-1:0] hart_id,
    // instruction handed over by tri_vec as it enters tri_vec's queue, and its later issue
    input  wire                                      s_req_valid,
    output wire                                      s_req_ready,
    input  wire [                              31:0] s_req_instr,
    input  wire [                              31:0] s_req_rs1,
    input  wire [                              31:0] s_req_rs2,
    input  wire [                              31:0] s_req_vtype,
    input  wire [                 `TRI_VEC_VL_W-1:0] s_req_vl,
    input  wire [                 `TRI_VEC_VL_W-1:0] s_req_vstart,
    input  wire                                      s_req_checked,
    input  wire                                      s_issue,
    // register read
    output wire [              `TRI_VLSU_SLOT_W-1:0] m_rd_slot,
    output wire                                      m_rd_valid,
    input  wire                                      s_rd_grant,
    output wire [                `TRI_VEC_REG_W-1:0] m_rd_reg,
    output wire                                      m_rd_last,
    input  wire [                     `TRI_VLEN-1:0] s_rd_data,
    // register write
    output wire                                      m_wr_valid,
    input  wire                                      s_wr_grant,
    output wire [                `TRI_VEC_REG_W-1:0] m_wr_reg,
    output wire [                     `TRI_VLEN-1:0] m_wr_data,
    output wire [                `TRI_VEC_BYTES-1:0] m_wr_be,
    output wire                                      m_wr_last,
    output wire [              `TRI_VLSU_SLOT_W-1:0] m_wr_slot,
    output wire                                      m_done,
    output wire [              `TRI_VLSU_SLOT_W-1:0] m_done_slot,
    // reports to the core
    output wire                                      m_check_valid,
    output wire                                      m_check_fault,
    output wire                                      m_check_trim,
    output wire                                      m_check_misaligned,
    output wire [                              31:0] m_check_vstart,
    output wire [                              31:0] m_check_tval,
    output wire                                      m_done_valid,
    output wire                                      m_range_valid,
    output wire                                      m_range_store,
    output wire                                      m_range_indexed,
    output wire [                              31:0] m_range_first,
    output wire [                              31:0] m_range_last,
    input  wire                                      s_probe_valid,
    input  wire [                              29:0] s_probe_word,
    input  wire                                      s_probe_store,
    output wire                                      m_probe_done,
    output wire                                      m_probe_hit,
    // protection and mapping state
    input  wire [                              63:0] pmp_cfg,
    input  wire [                             255:0] pmp_addr,
    input  wire                                      pmp_machine,
    input  wire [`TRI_NUM_REGIONS*`TRI_REGION_W-1:0] region_cfg,
    // the hart runs a command program
    input  wire                                      debug_mode,
    // crossbar
    output wire                                      m_mem_req_valid,
    input  wire                                      m_mem_req_ready,
    output wire [                   `TRI_DEST_W-1:0] m_mem_req_dest,
    output wire [                    `TRI_REQ_W-1:0] m_mem_req,
    input  wire [           `TRI_VLSU_RSP_LANES-1:0] s_mem_rsp_valid,
    input  wire [`TRI_VLSU_RSP_LANES*`TRI_RSP_W-1:0] s_mem_rsp,
    output wire                                      buserr_valid,
    output wire [                              31:0] buserr_addr
);

  wire [`TRI_TILE_W-1:0] tile_id = hart_id[`TRI_HART_W-1:`TRI_HART_W-`TRI_TILE_W];
  wire [`TRI_SRC_W-1:0] source = `TRI_SRC_VLSU_BASE + {{(`TRI_SRC_W - `TRI_HART_W) {1'b0}}, hart_id};
  localparam integer VLW = `TRI_VEC_VL_W;
  localparam integer RW = `TRI_VEC_REG_W;
  localparam integer Slots = `TRI_VLSU_SLOTS;
  localparam integer SlotW = `TRI_VLSU_SLOT_W;
  localparam integer CountW = `TRI_VLSU_TAG_W + 1;
  localparam integer StepW = VLW + 1;
  localparam integer VtypeW = 5;

  // ---------------------------------------------------------------------------------------
  // WAITING INSTRUCTIONS
  // ---------------------------------------------------------------------------------------
  // An accepted instruction waits in the entry of its slot until it starts. The n-th
  // instruction since reset takes slot n mod 4, as tri_vec numbers them, and no more than four
  // are accepted and not yet done, so a slot is free again before it is reused. An entry
  // also keeps the verdict of the element checks, whether the range was reported and whether
  // tri_vec has issued it. tri_vec issues the accepted instructions in slot order, and one
  // starts only once it is issued.
  reg  [       Slots-1:0] wait_valid_reg;
  reg  [       Slots-1:0] wait_issued_reg;
  reg  [       Slots-1:0] wait_checked_reg;
  reg  [       Slots-1:0] wait_walked_reg;
  reg  [       Slots-1:0] wait_stop_reg;
  reg  [       Slots-1:0] wait_range_reg;
  reg  [            31:0] wait_instr_reg                    [0:Slots-1];
  reg  [            31:0] wait_rs1_reg                      [0:Slots-1];
  reg  [            31:0] wait_rs2_reg                      [0:Slots-1];
  reg  [      VtypeW-1:0] wait_vtype_reg                    [0:Slots-1];
  reg  [         VLW-1:0] wait_vl_reg                       [0:Slots-1];
  reg  [         VLW-1:0] wait_vstart_reg                   [0:Slots-1];
  reg  [       StepW-1:0] wait_count_reg                    [0:Slots-1];

  reg  [       SlotW-1:0] accept_slot_reg;
  reg  [       SlotW-1:0] issue_slot_reg;
  reg  [             2:0] pending_reg;
  reg                     stage_valid_reg;
  reg  [       SlotW-1:0] stage_slot_reg;
  reg                     stage_checked_reg;
  reg                     stage_indexed_reg;
  reg                     stage_store_reg;

  wire                    accept = s_req_valid && s_req_ready;
  wire                    done_now;
  wire                    start_now;
  wire [       SlotW-1:0] start_slot;
  wire                    check_report;
  wire                    check_range;
  wire [       SlotW-1:0] check_slot;
  wire [       StepW-1:0] checked_count;
  wire                    check_stop;

  // Nothing is taken while the unit is in reset.
  assign s_req_ready = (pending_reg != 3'd4) && rst_n;

  integer i;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_valid_reg    <= {Slots{1'b0}};
      wait_issued_reg   <= {Slots{1'b0}};
      wait_checked_reg  <= {Slots{1'b0}};
      wait_walked_reg   <= {Slots{1'b0}};
      wait_stop_reg     <= {Slots{1'b0}};
      wait_range_reg    <= {Slots{1'b0}};
      accept_slot_reg   <= {SlotW{1'b0}};
      issue_slot_reg    <= {SlotW{1'b0}};
      pending_reg       <= 3'd0;
      stage_valid_reg   <= 1'b0;
      stage_slot_reg    <= {SlotW{1'b0}};
      stage_checked_reg <= 1'b0;
      stage_indexed_reg <= 1'b0;
      stage_store_reg   <= 1'b0;
      for (i = 0; i < Slots; i = i + 1) begin
        wait_instr_reg[i]  <= 32'd0;
        wait_rs1_reg[i]    <= 32'd0;
        wait_rs2_reg[i]    <= 32'd0;
        wait_vtype_reg[i]  <= {VtypeW{1'b0}};
        wait_vl_reg[i]     <= {VLW{1'b0}};
        wait_vstart_reg[i] <= {VLW{1'b0}};
        wait_count_reg[i]  <= {StepW{1'b0}};
      end
    end else begin
      if (accept) begin
        accept_slot_reg <= accept_slot_reg + {{(SlotW - 1) {1'b0}}, 1'b1};
      end
      if (s_issue) begin
        issue_slot_reg <= issue_slot_reg + {{(SlotW - 1) {1'b0}}, 1'b1};
      end
      pending_reg       <= pending_reg + {2'b00, accept} - {2'b00, done_now};
      stage_valid_reg   <= accept;
      stage_slot_reg    <= accept_slot_reg;
      stage_checked_reg <= s_req_checked;
      stage_indexed_reg <= s_req_instr[`TRI_VMOP_LSB];
      stage_store_reg   <= (s_req_instr[6:0] == `TRI_OPC_STORE_FP);
      for (i = 0; i < Slots; i = i + 1) begin
        if (accept && accept_slot_reg == i[SlotW-1:0]) begin
          wait_valid_reg[i]   <= 1'b1;
          wait_issued_reg[i]  <= 1'b0;
          wait_checked_reg[i] <= s_req_checked;
          wait_walked_reg[i]  <= s_req_checked;
          wait_stop_reg[i]    <= 1'b0;
          wait_range_reg[i]   <= 1'b0;
          wait_instr_reg[i]   <= s_req_instr;
          wait_rs1_reg[i]     <= s_req_rs1;
          wait_rs2_reg[i]     <= s_req_rs2;
          wait_vtype_reg[i]   <= s_req_vtype[VtypeW-1:0];
          wait_vl_reg[i]      <= s_req_vl;
          wait_vstart_reg[i]  <= s_req_vstart;
        end else begin
          if (start_now && start_slot == i[SlotW-1:0]) begin
            wait_valid_reg[i] <= 1'b0;
          end
          if (s_issue && issue_slot_reg == i[SlotW-1:0]) begin
            wait_issued_reg[i] <= 1'b1;
          end
          if (check_report && check_slot == i[SlotW-1:0]) begin
            wait_walked_reg[i] <= 1'b1;
            wait_stop_reg[i]   <= check_stop;
            wait_count_reg[i]  <= checked_count;
          end
          if ((stage_valid_reg && ~stage_indexed_reg && stage_slot_reg == i[SlotW-1:0]) ||
              (check_range && check_slot == i[SlotW-1:0])) begin
            wait_range_reg[i] <= 1'b1;
          end
        end
      end
    end
  end

  wire [Slots-1:0] wait_indexed;
  wire [Slots-1:0] wait_store;

  genvar w;
  generate
    for (w = 0; w < Slots; w = w + 1) begin : g_wait
      assign wait_indexed[w] = wait_instr_reg[w][`TRI_VMOP_LSB];
      assign wait_store[w]   = (wait_instr_reg[w][6:0] == `TRI_OPC_STORE_FP);
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // INSTRUCTION
  // ---------------------------------------------------------------------------------------
  // The sequencer starts the entry of the next slot in turn.
  reg  [    SlotW-1:0] tail_slot_reg;

  wire [         31:0] head_instr = wait_instr_reg[tail_slot_reg];
  wire [         31:0] head_rs1 = wait_rs1_reg[tail_slot_reg];
  wire [         31:0] head_rs2 = wait_rs2_reg[tail_slot_reg];
  wire [      VLW-1:0] head_vstart = wait_vstart_reg[tail_slot_reg];

  assign start_slot = tail_slot_reg;

  wire                 dec_store;
  wire                 dec_masked;
  wire                 dec_strided;
  wire                 dec_indexed;
  wire                 dec_fault_first;
  wire                 dec_packing;
  wire [          2:0] dec_fields;
  wire [          1:0] dec_eew_log;
  wire [          1:0] dec_index_eew_log;
  wire [          1:0] dec_field_regs_log;
  wire [      VLW-1:0] dec_evl;
  wire [          3:0] dec_data_regs;
  wire [          3:0] dec_index_regs;

  tri_vlsu_decode u_decode (
      .instr         (head_instr),
      .vtype         ({{(32 - VtypeW) {1'b0}}, wait_vtype_reg[tail_slot_reg]}),
      .vl            (wait_vl_reg[tail_slot_reg]),
      .base_low      (head_rs1[1:0]),
      .store         (dec_store),
      .masked        (dec_masked),
      .strided       (dec_strided),
      .indexed       (dec_indexed),
      .fault_first   (dec_fault_first),
      .packing       (dec_packing),
      .fields        (dec_fields),
      .eew_log       (dec_eew_log),
      .index_eew_log (dec_index_eew_log),
      .field_regs_log(dec_field_regs_log),
      .evl           (dec_evl),
      .data_regs     (dec_data_regs),
      .index_regs    (dec_index_regs)
  );

  reg            front_reg;
  reg            start_reg;
  reg            checked_reg;
  reg            store_reg;
  reg            masked_reg;
  reg            strided_reg;
  reg            indexed_reg;
  reg            packing_reg;
  reg  [    2:0] fields_reg;
  reg  [    1:0] eew_log_reg;
  reg  [    1:0] index_eew_log_reg;
  reg  [    1:0] field_regs_log_reg;
  reg  [VLW-1:0] evl_reg;
  reg  [VLW-1:0] vstart_reg;
  reg  [    3:0] data_regs_reg;
  reg  [    3:0] index_regs_reg;
  reg  [ RW-1:0] vd_reg;
  reg  [ RW-1:0] vs2_reg;
  reg  [   31:0] base_reg;
  reg  [   31:0] stride_reg;

  wire           release_now;
  wire           stop_end;

  // The sequencer holds one instruction from its start until it is released, or until its
  // stop has drained the check stage.
  always @(posedge clk) begin
    if (!rst_n) begin
      front_reg <= 1'b0;
      start_reg <= 1'b0;
    end else begin
      start_reg <= start_now;
      if (start_now) begin
        front_reg <= 1'b1;
      end else if (release_now || stop_end) begin
        front_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      checked_reg        <= 1'b0;
      store_reg          <= 1'b0;
      masked_reg         <= 1'b0;
      strided_reg        <= 1'b0;
      indexed_reg        <= 1'b0;
      packing_reg        <= 1'b0;
      fields_reg         <= 3'd0;
      eew_log_reg        <= 2'd0;
      index_eew_log_reg  <= 2'd0;
      field_regs_log_reg <= 2'd0;
      evl_reg            <= {VLW{1'b0}};
      vstart_reg         <= {VLW{1'b0}};
      data_regs_reg      <= 4'd0;
      index_regs_reg     <= 4'd0;
      vd_reg             <= {RW{1'b0}};
      vs2_reg            <= {RW{1'b0}};
      base_reg           <= 32'd0;
      stride_reg         <= 32'd0;
    end else if (start_now) begin
      checked_reg        <= wait_checked_reg[tail_slot_reg];
      store_reg          <= dec_store;
      masked_reg         <= dec_masked;
      strided_reg        <= dec_strided;
      indexed_reg        <= dec_indexed;
      packing_reg        <= dec_packing;
      fields_reg         <= dec_fields;
      eew_log_reg        <= dec_eew_log;
      index_eew_log_reg  <= dec_index_eew_log;
      field_regs_log_reg <= dec_field_regs_log;
      evl_reg            <= dec_evl;
      vstart_reg         <= head_vstart;
      data_regs_reg      <= dec_data_regs;
      index_regs_reg     <= dec_index_regs;
      vd_reg             <= head_instr[`TRI_VVD_LSB+:RW];
      vs2_reg            <= head_instr[`TRI_VVS2_LSB+:RW];
      base_reg           <= head_rs1;
      stride_reg         <= head_rs2;
    end
  end

  // The operand reads and the first step start from the decoder in the start cycle, and from
  // the instruction registers after it.
  wire cur_masked = start_now ? dec_masked : masked_reg;
  wire cur_indexed = start_now ? dec_indexed : indexed_reg;
  wire cur_store = start_now ? dec_store : store_reg;
  wire [RW-1:0] cur_vd = start_now ? head_instr[`TRI_VVD_LSB+:RW] : vd_reg;
  wire [RW-1:0] cur_vs2 = start_now ? head_instr[`TRI_VVS2_LSB+:RW] : vs2_reg;
  wire [2:0] cur_fields = start_now ? dec_fields : fields_reg;
  wire [1:0] cur_field_regs_log = start_now ? dec_field_regs_log : field_regs_log_reg;
  wire [3:0] cur_data_regs = start_now ? dec_data_regs : data_regs_reg;
  wire [3:0] cur_index_regs = start_now ? dec_index_regs : index_regs_reg;

  wire launch_some = (head_vstart < dec_evl);
  wire launch_direct = launch_some && ~dec_indexed && (head_vstart == {VLW{1'b0}});
  wire launch_pending = launch_some && ~launch_direct;

  // ---------------------------------------------------------------------------------------
  // CHECK SELECTION
  // ---------------------------------------------------------------------------------------
  // The check walker takes an unchecked instruction from its entry in the cycle after it is
  // accepted, or later while the walker or a probe still uses the check copies. The core
  // sends nothing after an unchecked instruction until its check report, so at most one waits.
  // A probe points the selection at the waiting instruction whose copies it loads and scans.
  reg              launch_wait_reg;
  reg  [SlotW-1:0] launch_slot_reg;
  reg              check_busy_reg;
  reg  [SlotW-1:0] check_slot_reg;
  reg              owner_valid_reg;
  reg  [SlotW-1:0] owner_slot_reg;

  wire             probe_busy;
  wire             probe_reload;
  wire [SlotW-1:0] probe_slot;
  wire             check_reads_done;

  wire             launch_ready = (stage_valid_reg && ~stage_checked_reg) || launch_wait_reg;
  wire [SlotW-1:0] launch_slot = launch_wait_reg ? launch_slot_reg : stage_slot_reg;
  wire             copies_free = ~check_busy_reg && check_reads_done;
  wire             probe_quiet = ~s_probe_valid && ~probe_busy;
  wire             check_launch = launch_ready && copies_free && probe_quiet;
  wire             reload_launch = probe_reload && copies_free;
  wire [SlotW-1:0] select_slot = probe_busy ? probe_slot : launch_slot;

  wire             sel_store;
  wire             sel_masked;
  wire             sel_strided;
  wire             sel_indexed;
  wire             sel_fault_first;
  wire             sel_packing;
  wire [      2:0] sel_fields;
  wire [      1:0] sel_eew_log;
  wire [      1:0] sel_index_eew_log;
  wire [      1:0] sel_field_regs_log;
  wire [  VLW-1:0] sel_evl;
  wire [      3:0] sel_data_regs;
  wire [      3:0] sel_index_regs;
  wire [     31:0] sel_instr = wait_instr_reg[select_slot];
  wire [     31:0] sel_rs1 = wait_rs1_reg[select_slot];
  wire [  VLW-1:0] sel_vstart = wait_vstart_reg[select_slot];

  tri_vlsu_decode u_select_decode (
      .instr         (sel_instr),
      .vtype         ({{(32 - VtypeW) {1'b0}}, wait_vtype_reg[select_slot]}),
      .vl            (wait_vl_reg[select_slot]),
      .base_low      (sel_rs1[1:0]),
      .store         (sel_store),
      .masked        (sel_masked),
      .strided       (sel_strided),
      .indexed       (sel_indexed),
      .fault_first   (sel_fault_first),
      .packing       (sel_packing),
      .fields        (sel_fields),
      .eew_log       (sel_eew_log),
      .index_eew_log (sel_index_eew_log),
      .field_regs_log(sel_field_regs_log),
      .evl           (sel_evl),
      .data_regs     (sel_data_regs),
      .index_regs    (sel_index_regs)
  );

  wire sel_some = (sel_vstart < sel_evl);
  wire sel_direct = sel_some && ~sel_indexed && (sel_vstart == {VLW{1'b0}});

  // ---------------------------------------------------------------------------------------
  // OPERANDS
  // ---------------------------------------------------------------------------------------
  wire [`TRI_VLEN-1:0] check_mask;
  wire check_mask_valid;
  wire [`TRI_VLSU_GROUP_W-1:0] check_index_copy;
  wire [7:0] check_index_valid;
  wire [`TRI_VLEN-1:0] mask;
  wire mask_valid;
  wire [`TRI_VLSU_GROUP_W-1:0] index_copy;
  wire [7:0] index_valid;
  wire [`TRI_VLSU_GROUP_W-1:0] data_copy;
  wire [7:0] data_valid;
  wire index_done;
  wire reads_done;

  reg [SlotW-1:0] front_slot_reg;

  tri_vlsu_operand u_operand (
      .clk              (clk),
      .rst_n            (rst_n),
      .check_launch     (check_launch || reload_launch),
      .check_masked     (sel_masked),
      .check_indexed    (sel_indexed),
      .check_vs2        (sel_instr[`TRI_VVS2_LSB+:RW]),
      .check_index_regs (sel_index_regs),
      .check_slot       (select_slot),
      .start            (start_now),
      .masked           (cur_masked),
      .indexed          (cur_indexed),
      .store            (cur_store),
      .vd               (cur_vd),
      .vs2              (cur_vs2),
      .fields           (cur_fields),
      .field_regs_log   (cur_field_regs_log),
      .data_regs        (cur_data_regs),
      .index_regs       (cur_index_regs),
      .issue_slot       (front_slot_reg),
      .m_rd_slot        (m_rd_slot),
      .m_rd_valid       (m_rd_valid),
      .s_rd_grant       (s_rd_grant),
      .m_rd_reg         (m_rd_reg),
      .m_rd_last        (m_rd_last),
      .s_rd_data        (s_rd_data),
      .check_mask       (check_mask),
      .check_mask_valid (check_mask_valid),
      .check_index_copy (check_index_copy),
      .check_index_valid(check_index_valid),
      .check_reads_done (check_reads_done),
      .mask             (mask),
      .mask_valid       (mask_valid),
      .index_copy       (index_copy),
      .index_valid      (index_valid),
      .data_copy        (data_copy),
      .data_valid       (data_valid),
      .index_done       (index_done),
      .reads_done       (reads_done)
  );

  // ---------------------------------------------------------------------------------------
  // ADDRESS GENERATION
  // ---------------------------------------------------------------------------------------
  wire           kill;
  wire           issue_ready;
  wire           step_allowed;
  wire           step_fire;
  wire           step_valid;
  wire [   31:0] step_addr;
  wire [   31:0] step_first_addr;
  wire [    2:0] step_reg;
  wire [    3:0] step_reg_offset;
  wire [    2:0] step_bytes;
  wire [    3:0] step_be;
  wire [   31:0] step_wdata;
  wire           step_reg_last;
  wire           seq_done;
  wire           seq_last;

  tri_vlsu_agen u_agen (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start_reg),
      .launch         (start_now),
      .launch_direct  (launch_direct),
      .launch_pending (launch_pending),
      .launch_addr    (head_rs1),
      .launch_elem    (head_vstart),
      .kill           (kill),
      .base           (base_reg),
      .stride         (stride_reg),
      .vstart         (vstart_reg),
      .evl            (evl_reg),
      .store          (store_reg),
      .masked         (masked_reg),
      .strided        (strided_reg),
      .indexed        (indexed_reg),
      .packing        (packing_reg),
      .fields         (fields_reg),
      .eew_log        (eew_log_reg),
      .index_eew_log  (index_eew_log_reg),
      .field_regs_log (field_regs_log_reg),
      .mask           (mask),
      .mask_valid     (mask_valid),
      .index_copy     (index_copy),
      .index_valid    (index_valid),
      .data_copy      (data_copy),
      .data_valid     (data_valid),
      .step_allowed   (step_allowed),
      .issue_ready    (issue_ready),
      .step_fire      (step_fire),
      .step_valid     (step_valid),
      .step_addr      (step_addr),
      .step_first_addr(step_first_addr),
      .step_reg       (step_reg),
      .step_reg_offset(step_reg_offset),
      .step_bytes     (step_bytes),
      .step_be        (step_be),
      .step_wdata     (step_wdata),
      .step_reg_last  (step_reg_last),
      .seq_done       (seq_done),
      .seq_last       (seq_last)
  );

  // ---------------------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------------------
  // The check walker runs from the launch of an unchecked access, on its own copy of the steps,
  // and lets the issue walker take only the steps it has found clean and the step it stopped
  // at. A checked access is not walked. The entry, and once it has started the sequencer,
  // keeps the verdict after the walker has moved on.
  reg check_indexed_reg;
  reg check_trim_first_reg;
  reg report_sent_reg;
  reg check_range_sent_reg;

  wire checks_done;
  wire fault_misaligned;
  wire [VLW-1:0] fault_elem;
  wire [31:0] fault_addr;
  wire check_store;

  tri_vlsu_precheck #(
      .WINDOW_BASE(WINDOW_BASE),
      .ENABLE_PMP (ENABLE_PMP)
  ) u_precheck (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tile_id              (tile_id),
      .pmp_cfg              (pmp_cfg),
      .pmp_addr             (pmp_addr),
      .pmp_machine          (pmp_machine),
      .region_cfg           (region_cfg),
      .launch               (check_launch),
      .launch_direct        (sel_direct),
      .launch_pending       (sel_some && ~sel_direct),
      .launch_addr          (sel_rs1),
      .launch_stride        (wait_rs2_reg[select_slot]),
      .launch_elem          (sel_vstart),
      .launch_evl           (sel_evl),
      .launch_store         (sel_store),
      .launch_masked        (sel_masked),
      .launch_strided       (sel_strided),
      .launch_indexed       (sel_indexed),
      .launch_packing       (sel_packing),
      .launch_fields        (sel_fields),
      .launch_eew_log       (sel_eew_log),
      .launch_index_eew_log (sel_index_eew_log),
      .launch_field_regs_log(sel_field_regs_log),
      .mask                 (check_mask),
      .mask_valid           (check_mask_valid),
      .index_copy           (check_index_copy),
      .index_valid          (check_index_valid),
      .checked_count        (checked_count),
      .stop                 (check_stop),
      .checks_done          (checks_done),
      .fault_misaligned     (fault_misaligned),
      .fault_elem           (fault_elem),
      .fault_addr           (fault_addr),
      .store                (check_store)
  );

  // An indexed access reports its range, the whole address space, as soon as its index
  // registers are in the check copies, and its check report waits for that.
  assign check_range = check_busy_reg && check_indexed_reg && ~check_range_sent_reg &&
      check_reads_done;
  assign check_report = check_busy_reg && ~report_sent_reg && (checks_done || check_stop) &&
      (~check_indexed_reg || check_range_sent_reg);
  assign check_slot = check_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      launch_wait_reg      <= 1'b0;
      launch_slot_reg      <= {SlotW{1'b0}};
      check_busy_reg       <= 1'b0;
      check_slot_reg       <= {SlotW{1'b0}};
      check_indexed_reg    <= 1'b0;
      check_trim_first_reg <= 1'b0;
      report_sent_reg      <= 1'b0;
      check_range_sent_reg <= 1'b0;
      owner_valid_reg      <= 1'b0;
      owner_slot_reg       <= {SlotW{1'b0}};
    end else begin
      if (check_launch) begin
        launch_wait_reg <= 1'b0;
      end else if (stage_valid_reg && ~stage_checked_reg) begin
        launch_wait_reg <= 1'b1;
        launch_slot_reg <= stage_slot_reg;
      end
      if (check_launch) begin
        check_busy_reg       <= 1'b1;
        check_slot_reg       <= launch_slot;
        check_indexed_reg    <= sel_indexed;
        check_trim_first_reg <= sel_fault_first;
        report_sent_reg      <= 1'b0;
        check_range_sent_reg <= 1'b0;
      end else begin
        if (check_report) begin
          report_sent_reg <= 1'b1;
        end
        if (check_range) begin
          check_range_sent_reg <= 1'b1;
        end
        if (report_sent_reg) begin
          check_busy_reg <= 1'b0;
        end
      end
      if (check_launch || reload_launch) begin
        owner_valid_reg <= 1'b1;
        owner_slot_reg  <= select_slot;
      end
    end
  end

  // ISSUE PERMISSION
  // Until its verdict is known, the instruction in the sequencer is the one the check walker
  // runs on, and its live step count paces the issue walker.
  reg  [StepW-1:0] issue_count_reg;
  reg  [StepW-1:0] front_count_reg;
  reg              front_stop_reg;
  reg              front_walked_reg;

  wire             head_verdict = check_report && (check_slot == tail_slot_reg);
  wire             front_verdict = check_report && (check_slot == front_slot_reg) && front_reg;
  wire [StepW-1:0] allowed_count = front_walked_reg ? front_count_reg : checked_count;
  wire             allowed_stop = front_walked_reg ? front_stop_reg : check_stop;
  wire             issue_fault = allowed_stop && (issue_count_reg == allowed_count);
  wire             issue_allowed = (issue_count_reg < allowed_count) || issue_fault;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_count_reg  <= {StepW{1'b0}};
      front_count_reg  <= {StepW{1'b0}};
      front_stop_reg   <= 1'b0;
      front_walked_reg <= 1'b0;
    end else if (start_now) begin
      issue_count_reg  <= {StepW{1'b0}};
      front_walked_reg <= wait_walked_reg[tail_slot_reg] || head_verdict;
      front_count_reg  <= head_verdict ? checked_count : wait_count_reg[tail_slot_reg];
      front_stop_reg   <= head_verdict ? check_stop : wait_stop_reg[tail_slot_reg];
    end else begin
      if (step_fire) begin
        issue_count_reg <= issue_count_reg + {{(StepW - 1) {1'b0}}, 1'b1};
      end
      if (front_verdict) begin
        front_walked_reg <= 1'b1;
        front_count_reg  <= checked_count;
        front_stop_reg   <= check_stop;
      end
    end
  end

  assign step_allowed = checked_reg || issue_allowed;

  // MAPPING
  wire [ `TRI_DEST_W-1:0] elem_dest;
  wire [`TRI_INDEX_W-1:0] elem_index;

  tri_xbar_core_map #(
      .WINDOW_BASE(WINDOW_BASE)
  ) u_map (
      .tile_id   (tile_id),
      .addr      (step_addr),
      .region_cfg(region_cfg),
      .dest      (elem_dest),
      .index     (elem_index)
  );

  // ---------------------------------------------------------------------------------------
  // SLOTS
  // ---------------------------------------------------------------------------------------
  // One slot per instruction in flight, taken in turn at the start. A slot counts the tags
  // of its instruction that are still in use and reports done once it is released and its
  // count is zero. The oldest slot reports first.
  reg [SlotW-1:0] head_slot_reg;
  reg [Slots-1:0] slot_valid_reg;
  reg [Slots-1:0] slot_released_reg;
  reg [CountW-1:0] slot_count_reg[0:Slots-1];

  // ---------------------------------------------------------------------------------------
  // CHECK STAGE
  // ---------------------------------------------------------------------------------------
  // A step is held here with its mapping and the slot and kind of its instruction. It
  // allocates a tag and moves to the request register, or, when the check walker stopped at
  // it, it stops the instruction.
  reg c_valid_reg;
  reg c_store_reg;
  reg [SlotW-1:0] c_slot_reg;
  reg c_fault_reg;
  reg [31:0] c_addr_reg;
  reg [`TRI_DEST_W-1:0] c_dest_reg;
  reg [`TRI_INDEX_W-1:0] c_index_reg;
  reg [RW-1:0] c_reg_reg;
  reg [3:0] c_reg_offset_reg;
  reg [2:0] c_bytes_reg;
  reg [3:0] c_be_reg;
  reg [31:0] c_wdata_reg;
  reg c_reg_last_reg;

  reg q_valid_reg;
  reg [`TRI_DEST_W-1:0] q_dest_reg;
  reg [`TRI_REQ_W-1:0] q_req_reg;

  wire alloc_ready;
  wire [`TRI_VLSU_TAG_W-1:0] alloc_tag;

  wire c_stop = c_valid_reg && c_fault_reg;
  wire q_free = ~q_valid_reg || m_mem_req_ready;
  wire c_issue = c_valid_reg && ~c_stop && q_free && alloc_ready;

  // The last step of a released instruction may still wait in the check stage.
  assign done_now = slot_valid_reg[head_slot_reg] && slot_released_reg[head_slot_reg] &&
      (slot_count_reg[head_slot_reg] == {CountW{1'b0}}) &&
      ~(c_valid_reg && (c_slot_reg == head_slot_reg));
  assign kill = c_stop;
  assign issue_ready = ~c_valid_reg || c_issue;

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg      <= 1'b0;
      c_store_reg      <= 1'b0;
      c_slot_reg       <= {SlotW{1'b0}};
      c_fault_reg      <= 1'b0;
      c_addr_reg       <= 32'd0;
      c_dest_reg       <= `TRI_DEST_BANK;
      c_index_reg      <= {`TRI_INDEX_W{1'b0}};
      c_reg_reg        <= {RW{1'b0}};
      c_reg_offset_reg <= 4'd0;
      c_bytes_reg      <= 3'd0;
      c_be_reg         <= 4'd0;
      c_wdata_reg      <= 32'd0;
      c_reg_last_reg   <= 1'b0;
    end else if (step_valid) begin
      c_valid_reg      <= 1'b1;
      c_store_reg      <= store_reg;
      c_slot_reg       <= front_slot_reg;
      c_fault_reg      <= issue_fault && ~checked_reg;
      c_addr_reg       <= step_first_addr;
      c_dest_reg       <= elem_dest;
      c_index_reg      <= elem_index;
      c_reg_reg        <= vd_reg + {2'b00, step_reg};
      c_reg_offset_reg <= step_reg_offset;
      c_bytes_reg      <= step_bytes;
      c_be_reg         <= step_be;
      c_wdata_reg      <= step_wdata;
      c_reg_last_reg   <= step_reg_last;
    end else if (c_issue || c_stop) begin
      c_valid_reg <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // REQUEST REGISTER
  // ---------------------------------------------------------------------------------------
  wire [`TRI_REQ_W-1:0] request;
  wire [`TRI_TAG_W-1:0] debug_tag = {{(`TRI_TAG_W - 1) {1'b0}}, debug_mode} << `TRI_TAG_DEBUG_BIT;

  // A command program's instructions are the only ones in the unit while it runs, because
  // the hart halts only once every older vector access has completed.
  assign request[`TRI_REQ_TAG_LSB+:`TRI_TAG_W] = {
    {(`TRI_TAG_W - `TRI_VLSU_TAG_W) {1'b0}}, alloc_tag
  } | debug_tag;
  assign request[`TRI_REQ_SRC_LSB+:`TRI_SRC_W] = source;
  assign request[`TRI_REQ_CLS_LSB] = `TRI_CLS_BULK;
  assign request[`TRI_REQ_DATA_LSB+:32] = c_store_reg ? c_wdata_reg : 32'd0;
  assign request[`TRI_REQ_BE_LSB+:4] = c_be_reg;
  assign request[`TRI_REQ_INDEX_LSB+:`TRI_INDEX_W] = c_index_reg;
  assign request[`TRI_REQ_OP_LSB+:`TRI_OP_W] = c_store_reg ? `TRI_OP_WRITE : `TRI_OP_READ;

  always @(posedge clk) begin
    if (!rst_n) begin
      q_valid_reg <= 1'b0;
      q_dest_reg  <= `TRI_DEST_BANK;
      q_req_reg   <= {`TRI_REQ_W{1'b0}};
    end else if (c_issue) begin
      q_valid_reg <= 1'b1;
      q_dest_reg  <= c_dest_reg;
      q_req_reg   <= request;
    end else if (m_mem_req_ready) begin
      q_valid_reg <= 1'b0;
    end
  end

  assign m_mem_req_valid = q_valid_reg;
  assign m_mem_req_dest  = q_dest_reg;
  assign m_mem_req       = q_req_reg;

  // ---------------------------------------------------------------------------------------
  // RESPONSES
  // ---------------------------------------------------------------------------------------
  wire             rsp_empty;
  wire             store_free_valid;
  wire [SlotW-1:0] store_free_slot;
  wire             probe_match;

  tri_vlsu_rsp u_rsp (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_ready      (alloc_ready),
      .alloc_tag        (alloc_tag),
      .alloc_valid      (c_issue),
      .alloc_load       (~c_store_reg),
      .alloc_reg        (c_reg_reg),
      .alloc_reg_offset (c_reg_offset_reg),
      .alloc_word_offset(c_addr_reg[1:0]),
      .alloc_bytes      (c_bytes_reg),
      .alloc_reg_last   (c_reg_last_reg),
      .alloc_slot       (c_slot_reg),
      .alloc_addr       (c_addr_reg[31:2]),
      .s_mem_rsp_valid  (s_mem_rsp_valid),
      .s_mem_rsp        (s_mem_rsp),
      .m_wr_valid       (m_wr_valid),
      .s_wr_grant       (s_wr_grant),
      .m_wr_reg         (m_wr_reg),
      .m_wr_data        (m_wr_data),
      .m_wr_be          (m_wr_be),
      .m_wr_last        (m_wr_last),
      .m_wr_slot        (m_wr_slot),
      .store_free_valid (store_free_valid),
      .store_free_slot  (store_free_slot),
      .empty            (rsp_empty),
      .buserr_valid     (buserr_valid),
      .buserr_addr      (buserr_addr),
      .probe_word       (s_probe_word),
      .probe_store      (s_probe_store),
      .probe_match      (probe_match)
  );

  // ---------------------------------------------------------------------------------------
  // REPORTS
  // ---------------------------------------------------------------------------------------
  // Every instruction sends exactly one check report and one range, in program order. A
  // checked instruction reports clean, and one that is not indexed its range, in the cycle
  // after it is accepted. The check walker reports the rest. The range is always the whole
  // address space: the core keeps the range it computed for a unit-stride or strided access,
  // and asks the probe about an indexed one.
  reg stopped_reg;
  reg range_sent_reg;
  reg check_valid_reg;
  reg check_fault_reg;
  reg check_trim_reg;
  reg check_misaligned_reg;
  reg [VLW-1:0] check_vstart_reg;
  reg [31:0] check_tval_reg;
  reg range_reg;
  reg range_store_reg;
  reg range_indexed_reg;

  wire running = front_reg && ~start_reg;
  wire done_stopped = stopped_reg && (head_slot_reg == front_slot_reg);
  wire trims = check_trim_first_reg && (fault_elem != {VLW{1'b0}});
  wire stage_report = stage_valid_reg && stage_checked_reg;
  wire stage_range = stage_valid_reg && ~stage_indexed_reg;
  wire range_front = (stage_range && stage_slot_reg == front_slot_reg) ||
      (check_range && check_slot == front_slot_reg);
  wire head_range = wait_range_reg[tail_slot_reg] ||
      (stage_range && stage_slot_reg == tail_slot_reg) ||
      (check_range && check_slot == tail_slot_reg);
  wire head_launched = wait_walked_reg[tail_slot_reg] ||
      (check_busy_reg && check_slot_reg == tail_slot_reg) ||
      (check_launch && launch_slot == tail_slot_reg);

  // The next instruction starts once tri_vec has issued it, in the cycle the current one sends
  // its last step on, once its reads and range are through. A stopped instruction blocks the
  // start until its done.
  assign release_now = front_reg && ~stopped_reg && ~c_stop && (seq_done || seq_last) &&
      reads_done && (range_sent_reg || (running && range_front));
  assign stop_end = front_reg && stopped_reg && seq_done && ~c_valid_reg && reads_done &&
      range_sent_reg;
  assign start_now = wait_valid_reg[tail_slot_reg] && wait_issued_reg[tail_slot_reg] &&
      head_launched && (~front_reg || release_now) && ~stopped_reg && probe_quiet;

  always @(posedge clk) begin
    if (!rst_n) begin
      stopped_reg    <= 1'b0;
      range_sent_reg <= 1'b0;
    end else if (start_now) begin
      stopped_reg    <= 1'b0;
      range_sent_reg <= head_range;
    end else begin
      if (c_stop) begin
        stopped_reg <= 1'b1;
      end else if (done_now && done_stopped) begin
        stopped_reg <= 1'b0;
      end
      if (front_reg && range_front) begin
        range_sent_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      check_valid_reg      <= 1'b0;
      check_fault_reg      <= 1'b0;
      check_trim_reg       <= 1'b0;
      check_misaligned_reg <= 1'b0;
      check_vstart_reg     <= {VLW{1'b0}};
      check_tval_reg       <= 32'd0;
      range_reg            <= 1'b0;
      range_store_reg      <= 1'b0;
      range_indexed_reg    <= 1'b0;
    end else begin
      check_valid_reg <= stage_report || check_report;
      range_reg       <= stage_range || check_range;
      if (stage_report) begin
        check_fault_reg      <= 1'b0;
        check_trim_reg       <= 1'b0;
        check_misaligned_reg <= 1'b0;
        check_vstart_reg     <= {VLW{1'b0}};
        check_tval_reg       <= 32'd0;
      end else if (check_report) begin
        check_fault_reg      <= check_stop && ~trims;
        check_trim_reg       <= check_stop && trims;
        check_misaligned_reg <= fault_misaligned;
        check_vstart_reg     <= fault_elem;
        check_tval_reg       <= fault_addr;
      end
      if (stage_range) begin
        range_store_reg   <= stage_store_reg;
        range_indexed_reg <= 1'b0;
      end else if (check_range) begin
        range_store_reg   <= check_store;
        range_indexed_reg <= 1'b1;
      end
    end
  end

  // SLOT UPDATE
  wire    [SlotW-1:0] one_slot = {{(SlotW - 1) {1'b0}}, 1'b1};
  wire                wr_fire = m_wr_valid && s_wr_grant;
  integer             k;

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_slot_reg     <= {SlotW{1'b0}};
      head_slot_reg     <= {SlotW{1'b0}};
      front_slot_reg    <= {SlotW{1'b0}};
      slot_valid_reg    <= {Slots{1'b0}};
      slot_released_reg <= {Slots{1'b0}};
      for (k = 0; k < Slots; k = k + 1) begin
        slot_count_reg[k] <= {CountW{1'b0}};
      end
    end else begin
      if (start_now) begin
        tail_slot_reg  <= tail_slot_reg + one_slot;
        front_slot_reg <= tail_slot_reg;
      end
      if (done_now) begin
        head_slot_reg <= head_slot_reg + one_slot;
      end
      for (k = 0; k < Slots; k = k + 1) begin
        if (start_now && tail_slot_reg == k[SlotW-1:0]) begin
          slot_valid_reg[k]    <= 1'b1;
          slot_released_reg[k] <= 1'b0;
        end else begin
          if (done_now && head_slot_reg == k[SlotW-1:0]) begin
            slot_valid_reg[k] <= 1'b0;
          end
          if ((release_now || stop_end) && front_slot_reg == k[SlotW-1:0]) begin
            slot_released_reg[k] <= 1'b1;
          end
        end
        slot_count_reg[k] <= slot_count_reg[k] +
            {{(CountW - 1) {1'b0}}, c_issue && (c_slot_reg == k[SlotW-1:0])} -
            {{(CountW - 1) {1'b0}}, store_free_valid && (store_free_slot == k[SlotW-1:0])} -
            {{(CountW - 1) {1'b0}}, wr_fire && (m_wr_slot == k[SlotW-1:0])};
      end
    end
  end

  assign m_done             = done_now;
  assign m_done_slot        = head_slot_reg;
  assign m_done_valid       = done_now;
  assign m_check_valid      = check_valid_reg;
  assign m_check_fault      = check_fault_reg;
  assign m_check_trim       = check_trim_reg;
  assign m_check_misaligned = check_misaligned_reg;
  assign m_check_vstart     = {{(32 - VLW) {1'b0}}, check_vstart_reg};
  assign m_check_tval       = check_tval_reg;
  assign m_range_valid      = range_reg;
  assign m_range_store      = range_store_reg;
  assign m_range_indexed    = range_indexed_reg;
  assign m_range_first      = 32'd0;
  assign m_range_last       = 32'hFFFF_FFFF;

  // ---------------------------------------------------------------------------------------
  // PROBE
  // ---------------------------------------------------------------------------------------
  // Every request of a released instruction is in the check stage or holds a tag, so the
  // scan covers the instruction in the sequencer and the indexed instructions still waiting.
  wire c_match = c_valid_reg && (c_addr_reg[31:2] == s_probe_word) &&
      (s_probe_store || c_store_reg);

  tri_vlsu_probe u_probe (
      .clk                 (clk),
      .rst_n               (rst_n),
      .front_hold          (front_reg && indexed_reg && range_sent_reg),
      .front_ready         (index_done),
      .front_store         (store_reg),
      .front_base          (base_reg),
      .front_index_copy    (index_copy),
      .front_index_regs    (index_regs_reg),
      .front_index_eew_log (index_eew_log_reg),
      .front_eew_log       (eew_log_reg),
      .front_fields        (fields_reg),
      .front_vstart        (vstart_reg),
      .front_evl           (evl_reg),
      .front_masked        (masked_reg),
      .front_mask          (mask),
      .waiting_hold        (wait_valid_reg & wait_indexed & wait_range_reg),
      .waiting_store       (wait_store),
      .copies_valid        (owner_valid_reg),
      .copies_slot         (owner_slot_reg),
      .copies_ready        (check_reads_done && ~check_launch && ~reload_launch),
      .reload              (probe_reload),
      .target_slot         (probe_slot),
      .target_base         (sel_rs1),
      .target_index_copy   (check_index_copy),
      .target_index_regs   (sel_index_regs),
      .target_index_eew_log(sel_index_eew_log),
      .target_eew_log      (sel_eew_log),
      .target_fields       (sel_fields),
      .target_vstart       (sel_vstart),
      .target_evl          (sel_evl),
      .target_masked       (sel_masked),
      .target_mask         (check_mask),
      .finishing           (done_now),
      .flight_hit          (probe_match || c_match),
      .busy                (probe_busy),
      .s_probe_valid       (s_probe_valid),
      .s_probe_word        (s_probe_word),
      .s_probe_store       (s_probe_store),
      .m_probe_done        (m_probe_done),
      .m_probe_hit         (m_probe_hit)
  );

  /* verilator lint_off UNUSEDSIGNAL */  // the slot counts decide done, the unit test reads empty,
                                          // and fault-only-first is the check walker's
  wire unused_empty = rsp_empty;
  wire unused_decode = ^{sel_data_regs, dec_fault_first, s_req_vtype[31:VtypeW]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
