// Vector load-store unit of one hart, between its tri_vec and the tile crossbar.
`include "tri_defs.vh"
`include "tri_vec_defs.vh"

module tri_vlsu #(
    parameter integer        HART_ID     = 0,
    parameter         [31:0] WINDOW_BASE = `TRI_WINDOW_BASE_DEFAULT,
    parameter integer        ENABLE_PMP  = 1
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    // instruction from tri_vec
    input  wire                                      s_req_valid,
    output wire                                      s_req_ready,
    input  wire [                              31:0] s_req_instr,
    input  wire [                              31:0] s_req_rs1,
    input  wire [                              31:0] s_req_rs2,
    input  wire [                              31:0] s_req_vtype,
    input  wire [                 `TRI_VEC_VL_W-1:0] s_req_vl,
    input  wire [                 `TRI_VEC_VL_W-1:0] s_req_vstart,
    // register read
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
    output wire                                      m_done,
    // reports to the core
    output wire                                      m_clean_valid,
    output wire                                      m_done_valid,
    output wire                                      m_done_fault,
    output wire                                      m_done_trim,
    output wire                                      m_done_misaligned,
    output wire                                      m_done_store,
    output wire [                              31:0] m_done_vstart,
    output wire [                              31:0] m_done_tval,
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

  localparam integer TILE_ID = HART_ID / `TRI_CORES_PER_TILE;
  localparam [`TRI_SRC_W-1:0] Source = `TRI_SRC_VLSU_BASE + HART_ID[`TRI_SRC_W-1:0];
  localparam integer VLW = `TRI_VEC_VL_W;
  localparam integer RW = `TRI_VEC_REG_W;

  // ---------------------------------------------------------------------------------------
  // INSTRUCTION
  // ---------------------------------------------------------------------------------------
  wire           dec_store;
  wire           dec_masked;
  wire           dec_strided;
  wire           dec_indexed;
  wire           dec_fault_first;
  wire           dec_packing;
  wire [    2:0] dec_fields;
  wire [    1:0] dec_eew_log;
  wire [    1:0] dec_index_eew_log;
  wire [    1:0] dec_field_regs_log;
  wire [VLW-1:0] dec_evl;
  wire [    3:0] dec_data_regs;
  wire [    3:0] dec_index_regs;

  tri_vlsu_decode u_decode (
      .instr         (s_req_instr),
      .vtype         (s_req_vtype),
      .vl            (s_req_vl),
      .base_low      (s_req_rs1[1:0]),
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

  reg            busy_reg;
  reg            start_reg;
  reg            store_reg;
  reg            masked_reg;
  reg            strided_reg;
  reg            indexed_reg;
  reg            fault_first_reg;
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

  wire           accept = s_req_valid && ~busy_reg;
  wire           finish;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      start_reg <= 1'b0;
    end else begin
      start_reg <= accept;
      if (accept) begin
        busy_reg <= 1'b1;
      end else if (finish) begin
        busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      store_reg          <= 1'b0;
      masked_reg         <= 1'b0;
      strided_reg        <= 1'b0;
      indexed_reg        <= 1'b0;
      fault_first_reg    <= 1'b0;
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
    end else if (accept) begin
      store_reg          <= dec_store;
      masked_reg         <= dec_masked;
      strided_reg        <= dec_strided;
      indexed_reg        <= dec_indexed;
      fault_first_reg    <= dec_fault_first;
      packing_reg        <= dec_packing;
      fields_reg         <= dec_fields;
      eew_log_reg        <= dec_eew_log;
      index_eew_log_reg  <= dec_index_eew_log;
      field_regs_log_reg <= dec_field_regs_log;
      evl_reg            <= dec_evl;
      vstart_reg         <= s_req_vstart;
      data_regs_reg      <= dec_data_regs;
      index_regs_reg     <= dec_index_regs;
      vd_reg             <= s_req_instr[`TRI_VVD_LSB+:RW];
      vs2_reg            <= s_req_instr[`TRI_VVS2_LSB+:RW];
      base_reg           <= s_req_rs1;
      stride_reg         <= s_req_rs2;
    end
  end

  assign s_req_ready = ~busy_reg;

  // The operand reads and the first step start from the decoder in the accept cycle, and from
  // the instruction registers after it.
  wire cur_masked = accept ? dec_masked : masked_reg;
  wire cur_indexed = accept ? dec_indexed : indexed_reg;
  wire cur_store = accept ? dec_store : store_reg;
  wire [RW-1:0] cur_vd = accept ? s_req_instr[`TRI_VVD_LSB+:RW] : vd_reg;
  wire [RW-1:0] cur_vs2 = accept ? s_req_instr[`TRI_VVS2_LSB+:RW] : vs2_reg;
  wire [2:0] cur_fields = accept ? dec_fields : fields_reg;
  wire [1:0] cur_field_regs_log = accept ? dec_field_regs_log : field_regs_log_reg;
  wire [3:0] cur_data_regs = accept ? dec_data_regs : data_regs_reg;
  wire [3:0] cur_index_regs = accept ? dec_index_regs : index_regs_reg;

  wire launch_some = (s_req_vstart < dec_evl);
  wire launch_direct = launch_some && ~dec_indexed && (s_req_vstart == {VLW{1'b0}});
  wire launch_pending = launch_some && ~launch_direct;

  // ---------------------------------------------------------------------------------------
  // OPERANDS
  // ---------------------------------------------------------------------------------------
  wire [`TRI_VLEN-1:0] mask;
  wire mask_valid;
  wire [`TRI_VLSU_GROUP_W-1:0] index_copy;
  wire [7:0] index_valid;
  wire [`TRI_VLSU_GROUP_W-1:0] data_copy;
  wire [7:0] data_valid;
  wire index_done;
  wire reads_done;

  tri_vlsu_operand u_operand (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (accept),
      .masked        (cur_masked),
      .indexed       (cur_indexed),
      .store         (cur_store),
      .vd            (cur_vd),
      .vs2           (cur_vs2),
      .fields        (cur_fields),
      .field_regs_log(cur_field_regs_log),
      .data_regs     (cur_data_regs),
      .index_regs    (cur_index_regs),
      .m_rd_valid    (m_rd_valid),
      .s_rd_grant    (s_rd_grant),
      .m_rd_reg      (m_rd_reg),
      .m_rd_last     (m_rd_last),
      .s_rd_data     (s_rd_data),
      .mask          (mask),
      .mask_valid    (mask_valid),
      .index_copy    (index_copy),
      .index_valid   (index_valid),
      .data_copy     (data_copy),
      .data_valid    (data_valid),
      .index_done    (index_done),
      .reads_done    (reads_done)
  );

  // ---------------------------------------------------------------------------------------
  // ADDRESS GENERATION
  // ---------------------------------------------------------------------------------------
  wire           kill;
  wire           issue_ready;
  wire           step_valid;
  wire [   31:0] step_addr;
  wire [   31:0] step_first_addr;
  wire [VLW-1:0] step_first_elem;
  wire [    2:0] step_reg;
  wire [    3:0] step_reg_offset;
  wire [    2:0] step_bytes;
  wire [    3:0] step_be;
  wire [   31:0] step_wdata;
  wire           step_reg_last;
  wire           seq_done;
  wire           range_valid;
  wire           range_empty;
  wire           range_wrap;
  wire           range_aligned;
  wire [   31:0] range_low;
  wire [   31:0] range_high;

  tri_vlsu_agen u_agen (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start_reg),
      .launch         (accept),
      .launch_direct  (launch_direct),
      .launch_pending (launch_pending),
      .launch_addr    (s_req_rs1),
      .launch_elem    (s_req_vstart),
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
      .issue_ready    (issue_ready),
      .step_valid     (step_valid),
      .step_addr      (step_addr),
      .step_first_addr(step_first_addr),
      .step_first_elem(step_first_elem),
      .step_reg       (step_reg),
      .step_reg_offset(step_reg_offset),
      .step_bytes     (step_bytes),
      .step_be        (step_be),
      .step_wdata     (step_wdata),
      .step_reg_last  (step_reg_last),
      .seq_done       (seq_done),
      .range_valid    (range_valid),
      .range_empty    (range_empty),
      .range_wrap     (range_wrap),
      .range_aligned  (range_aligned),
      .range_low      (range_low),
      .range_high     (range_high)
  );

  // ---------------------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------------------
  wire                    fast_valid;
  wire                    fast_pass;
  wire [ `TRI_DEST_W-1:0] elem_dest;
  wire [`TRI_INDEX_W-1:0] elem_index;
  wire                    elem_misaligned;
  wire                    elem_fault;

  tri_vlsu_check #(
      .TILE_ID    (TILE_ID),
      .WINDOW_BASE(WINDOW_BASE),
      .ENABLE_PMP (ENABLE_PMP)
  ) u_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .pmp_cfg        (pmp_cfg),
      .pmp_addr       (pmp_addr),
      .pmp_machine    (pmp_machine),
      .region_cfg     (region_cfg),
      .store          (store_reg),
      .eew_log        (eew_log_reg),
      .range_valid    (range_valid),
      .range_empty    (range_empty),
      .range_wrap     (range_wrap),
      .range_aligned  (range_aligned),
      .range_indexed  (indexed_reg),
      .range_low      (range_low),
      .range_high     (range_high),
      .fast_valid     (fast_valid),
      .fast_pass      (fast_pass),
      .elem_addr      (step_addr),
      .elem_dest      (elem_dest),
      .elem_index     (elem_index),
      .elem_misaligned(elem_misaligned),
      .elem_fault     (elem_fault)
  );

  // ---------------------------------------------------------------------------------------
  // CHECK STAGE
  // ---------------------------------------------------------------------------------------
  // A step is held here with its check results. It allocates a tag and moves to the request
  // register, or it stops the instruction at its element.
  reg                        c_valid_reg;
  reg                        c_misaligned_reg;
  reg                        c_fault_reg;
  reg  [               31:0] c_addr_reg;
  reg  [            VLW-1:0] c_elem_reg;
  reg  [    `TRI_DEST_W-1:0] c_dest_reg;
  reg  [   `TRI_INDEX_W-1:0] c_index_reg;
  reg  [             RW-1:0] c_reg_reg;
  reg  [                3:0] c_reg_offset_reg;
  reg  [                2:0] c_bytes_reg;
  reg  [                3:0] c_be_reg;
  reg  [               31:0] c_wdata_reg;
  reg                        c_reg_last_reg;

  reg                        q_valid_reg;
  reg  [    `TRI_DEST_W-1:0] q_dest_reg;
  reg  [     `TRI_REQ_W-1:0] q_req_reg;

  wire                       alloc_ready;
  wire [`TRI_VLSU_TAG_W-1:0] alloc_tag;
  wire                       rsp_empty;

  wire                       c_stop = c_valid_reg && (c_misaligned_reg || c_fault_reg);
  wire                       q_free = ~q_valid_reg || m_mem_req_ready;
  wire                       c_issue = c_valid_reg && ~c_stop && q_free && alloc_ready;

  assign kill = c_stop;
  assign issue_ready = ~c_valid_reg || c_issue;

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg      <= 1'b0;
      c_misaligned_reg <= 1'b0;
      c_fault_reg      <= 1'b0;
      c_addr_reg       <= 32'd0;
      c_elem_reg       <= {VLW{1'b0}};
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
      c_misaligned_reg <= elem_misaligned;
      c_fault_reg      <= elem_fault;
      c_addr_reg       <= step_first_addr;
      c_elem_reg       <= step_first_elem;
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

  assign request[`TRI_REQ_TAG_LSB+:`TRI_TAG_W] = {
    {(`TRI_TAG_W - `TRI_VLSU_TAG_W) {1'b0}}, alloc_tag
  };
  assign request[`TRI_REQ_SRC_LSB+:`TRI_SRC_W] = Source;
  assign request[`TRI_REQ_CLS_LSB] = `TRI_CLS_BULK;
  assign request[`TRI_REQ_DATA_LSB+:32] = store_reg ? c_wdata_reg : 32'd0;
  assign request[`TRI_REQ_BE_LSB+:4] = c_be_reg;
  assign request[`TRI_REQ_INDEX_LSB+:`TRI_INDEX_W] = c_index_reg;
  assign request[`TRI_REQ_OP_LSB+:`TRI_OP_W] = store_reg ? `TRI_OP_WRITE : `TRI_OP_READ;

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
  tri_vlsu_rsp u_rsp (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_ready      (alloc_ready),
      .alloc_tag        (alloc_tag),
      .alloc_valid      (c_issue),
      .alloc_load       (~store_reg),
      .alloc_reg        (c_reg_reg),
      .alloc_reg_offset (c_reg_offset_reg),
      .alloc_word_offset(c_addr_reg[1:0]),
      .alloc_bytes      (c_bytes_reg),
      .alloc_reg_last   (c_reg_last_reg),
      .alloc_addr       (c_addr_reg[31:2]),
      .s_mem_rsp_valid  (s_mem_rsp_valid),
      .s_mem_rsp        (s_mem_rsp),
      .m_wr_valid       (m_wr_valid),
      .s_wr_grant       (s_wr_grant),
      .m_wr_reg         (m_wr_reg),
      .m_wr_data        (m_wr_data),
      .m_wr_be          (m_wr_be),
      .m_wr_last        (m_wr_last),
      .empty            (rsp_empty),
      .buserr_valid     (buserr_valid),
      .buserr_addr      (buserr_addr)
  );

  // ---------------------------------------------------------------------------------------
  // REPORTS
  // ---------------------------------------------------------------------------------------
  // Each instruction sends exactly one range and at most one clean before its done. The done
  // also waits for the fast check, so that no result of the setup outlives its instruction.
  reg stopped_reg;
  reg trim_reg;
  reg misaligned_reg;
  reg [VLW-1:0] fault_elem_reg;
  reg [31:0] fault_addr_reg;
  reg clean_sent_reg;
  reg range_sent_reg;
  reg fast_seen_reg;
  reg clean_reg;
  reg range_reg;
  reg [31:0] range_first_reg;
  reg [31:0] range_last_reg;

  wire running = busy_reg && ~start_reg;
  wire all_checked = running && seq_done && ~c_valid_reg && ~stopped_reg;
  wire clean_now = running && ~clean_sent_reg && ~stopped_reg && ~c_stop &&
      ((fast_valid && fast_pass) || all_checked);
  wire range_now = running && ~range_sent_reg && (indexed_reg ? index_done : range_valid);

  assign finish = running && seq_done && ~c_valid_reg && ~q_valid_reg && reads_done &&
      rsp_empty && (clean_sent_reg || stopped_reg) && range_sent_reg &&
      (fast_seen_reg || fast_valid);

  always @(posedge clk) begin
    if (!rst_n) begin
      stopped_reg    <= 1'b0;
      trim_reg       <= 1'b0;
      misaligned_reg <= 1'b0;
      fault_elem_reg <= {VLW{1'b0}};
      fault_addr_reg <= 32'd0;
      clean_sent_reg <= 1'b0;
      range_sent_reg <= 1'b0;
      fast_seen_reg  <= 1'b0;
    end else if (start_reg) begin
      stopped_reg    <= 1'b0;
      trim_reg       <= 1'b0;
      misaligned_reg <= 1'b0;
      fault_elem_reg <= {VLW{1'b0}};
      fault_addr_reg <= 32'd0;
      clean_sent_reg <= 1'b0;
      range_sent_reg <= 1'b0;
      fast_seen_reg  <= 1'b0;
    end else begin
      if (c_stop) begin
        stopped_reg    <= 1'b1;
        trim_reg       <= fault_first_reg && (c_elem_reg != {VLW{1'b0}});
        misaligned_reg <= c_misaligned_reg;
        fault_elem_reg <= c_elem_reg;
        fault_addr_reg <= c_addr_reg;
      end
      if (clean_now) begin
        clean_sent_reg <= 1'b1;
      end
      if (range_now) begin
        range_sent_reg <= 1'b1;
      end
      if (fast_valid) begin
        fast_seen_reg <= 1'b1;
      end
    end
  end

  // An indexed access reports the whole address space and leaves the real overlap to the
  // probe. A range that wraps does the same, and an access with no element reports none.
  wire [31:0] first_byte = (indexed_reg || range_wrap) ? 32'd0 :
                           range_empty ? 32'hFFFF_FFFF : range_low;
  wire [31:0] last_byte = (indexed_reg || range_wrap) ? 32'hFFFF_FFFF :
                          range_empty ? 32'd0 : range_high;

  always @(posedge clk) begin
    if (!rst_n) begin
      clean_reg       <= 1'b0;
      range_reg       <= 1'b0;
      range_first_reg <= 32'd0;
      range_last_reg  <= 32'd0;
    end else begin
      clean_reg <= clean_now;
      range_reg <= range_now;
      if (range_now) begin
        range_first_reg <= first_byte;
        range_last_reg  <= last_byte;
      end
    end
  end

  assign m_done            = finish;
  assign m_clean_valid     = clean_reg;
  assign m_done_valid      = finish;
  assign m_done_fault      = stopped_reg && ~trim_reg;
  assign m_done_trim       = trim_reg;
  assign m_done_misaligned = misaligned_reg;
  assign m_done_store      = store_reg;
  assign m_done_vstart     = {{(32 - VLW) {1'b0}}, fault_elem_reg};
  assign m_done_tval       = fault_addr_reg;
  assign m_range_valid     = range_reg;
  assign m_range_store     = store_reg;
  assign m_range_indexed   = indexed_reg;
  assign m_range_first     = range_first_reg;
  assign m_range_last      = range_last_reg;

  // ---------------------------------------------------------------------------------------
  // PROBE
  // ---------------------------------------------------------------------------------------
  tri_vlsu_probe u_probe (
      .clk          (clk),
      .rst_n        (rst_n),
      .hold         (running && indexed_reg && range_sent_reg),
      .hold_store   (store_reg),
      .finishing    (finish),
      .base         (base_reg),
      .index_copy   (index_copy),
      .index_regs   (index_regs_reg),
      .index_eew_log(index_eew_log_reg),
      .eew_log      (eew_log_reg),
      .fields       (fields_reg),
      .vstart       (vstart_reg),
      .evl          (evl_reg),
      .masked       (masked_reg),
      .mask         (mask),
      .s_probe_valid(s_probe_valid),
      .s_probe_word (s_probe_word),
      .s_probe_store(s_probe_store),
      .m_probe_done (m_probe_done),
      .m_probe_hit  (m_probe_hit)
  );

endmodule
