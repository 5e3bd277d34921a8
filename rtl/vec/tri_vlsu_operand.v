// Register reads of the vector load-store unit into its check, issue and data copies.
`include "tri_vec_defs.vh"

module tri_vlsu_operand (
    input  wire                         clk,
    input  wire                         rst_n,
    // mask and index reads of the instruction the check walker holds
    input  wire                         check_launch,
    input  wire                         check_masked,
    input  wire                         check_indexed,
    input  wire                         check_store,
    input  wire [   `TRI_VEC_REG_W-1:0] check_vd,
    input  wire [   `TRI_VEC_REG_W-1:0] check_vs2,
    input  wire [                  2:0] check_fields,
    input  wire [                  1:0] check_field_regs_log,
    input  wire [                  3:0] check_data_regs,
    input  wire [                  3:0] check_index_regs,
    input  wire [ `TRI_VLSU_SLOT_W-1:0] check_slot,
    input  wire                         check_front,
    // data reads of the instruction in the sequencer
    input  wire                         start,
    input  wire                         start_store,
    input  wire [   `TRI_VEC_REG_W-1:0] start_vd,
    input  wire [                  2:0] start_fields,
    input  wire [                  1:0] start_field_regs_log,
    input  wire [                  3:0] start_data_regs,
    input  wire [ `TRI_VLSU_SLOT_W-1:0] data_slot,
    // register read port
    output wire [ `TRI_VLSU_SLOT_W-1:0] m_rd_slot,
    output wire                         m_rd_valid,
    input  wire                         s_rd_grant,
    output wire [   `TRI_VEC_REG_W-1:0] m_rd_reg,
    output wire                         m_rd_last,
    input  wire [        `TRI_VLEN-1:0] s_rd_data,
    // copies of the checked instruction
    output wire [        `TRI_VLEN-1:0] check_mask,
    output wire                         check_mask_valid,
    output wire [`TRI_VLSU_GROUP_W-1:0] check_index_copy,
    output wire [                  7:0] check_index_valid,
    output wire                         check_index_done,
    output wire                         check_reads_done,
    // copies of the instruction in the sequencer
    output wire [        `TRI_VLEN-1:0] mask,
    output wire                         mask_valid,
    output wire [`TRI_VLSU_GROUP_W-1:0] index_copy,
    output wire [                  7:0] index_valid,
    output wire [`TRI_VLSU_GROUP_W-1:0] data_copy,
    output wire [                  7:0] data_valid,
    output wire                         reads_done
);

  localparam integer GroupRegs = `TRI_VLSU_GROUP_REGS;
  localparam integer VLEN = `TRI_VLEN;
  localparam integer RW = `TRI_VEC_REG_W;

  // ---------------------------------------------------------------------------------------
  // MASK AND INDEX READS
  // ---------------------------------------------------------------------------------------
  localparam [1:0] PhaseMask = 2'd0;
  localparam [1:0] PhaseIndex = 2'd1;
  localparam [1:0] PhaseIdle = 2'd3;

  reg  [   1:0] check_phase_reg;
  reg  [   1:0] check_phase_next;
  reg  [   2:0] check_count_reg;
  reg  [   2:0] check_count_next;
  reg  [RW-1:0] check_reg_reg;
  reg  [RW-1:0] check_reg_next;
  reg           check_last_reg;
  reg           check_last_next;
  reg  [RW-1:0] vs2_reg;
  reg  [RW-1:0] vd_reg;
  reg  [   5:0] data_end_reg;
  reg           data_reads_reg;
  reg           index_reads_reg;
  reg  [   2:0] last_index_reg;
  reg           index_done_reg;

  wire          check_grant;

  // An index register that the same instruction also reads as store data is not read for the
  // last time here, so that its later data read keeps it from younger writers.
  wire [   4:0] launch_data_span = {1'b0, {1'b0, check_fields} + 4'd1} << check_field_regs_log;
  wire [   5:0] launch_data_end = {1'b0, check_vd} + {1'b0, launch_data_span};
  wire          launch_data_reads = check_store && (check_data_regs != 4'd0);
  wire          launch_index_reads = check_indexed && (check_index_regs != 4'd0);

  wire [RW-1:0] cur_vs2 = check_launch ? check_vs2 : vs2_reg;
  wire [RW-1:0] cur_vd = check_launch ? check_vd : vd_reg;
  wire [   5:0] cur_data_end = check_launch ? launch_data_end : data_end_reg;
  wire          cur_data_reads = check_launch ? launch_data_reads : data_reads_reg;
  wire          cur_index_reads = check_launch ? launch_index_reads : index_reads_reg;

  function automatic in_data(input [RW-1:0] r);
    begin
      in_data = cur_data_reads && (r >= cur_vd) && ({1'b0, r} < cur_data_end);
    end
  endfunction

  always @(*) begin
    check_phase_next = check_phase_reg;
    check_count_next = check_count_reg;
    if (check_launch) begin
      check_count_next = 3'd0;
      check_phase_next = check_masked ? PhaseMask : launch_index_reads ? PhaseIndex : PhaseIdle;
    end else if (check_grant && check_phase_reg == PhaseMask) begin
      check_count_next = 3'd0;
      check_phase_next = index_reads_reg ? PhaseIndex : PhaseIdle;
    end else if (check_grant && check_phase_reg == PhaseIndex) begin
      check_count_next = check_count_reg + 3'd1;
      if (check_count_reg == last_index_reg) begin
        check_count_next = 3'd0;
        check_phase_next = PhaseIdle;
      end
    end
    if (check_phase_next == PhaseMask) begin
      check_reg_next  = {RW{1'b0}};
      check_last_next = ~(cur_index_reads && cur_vs2 == {RW{1'b0}}) && ~in_data({RW{1'b0}});
    end else begin
      check_reg_next  = cur_vs2 + {2'b00, check_count_next};
      check_last_next = ~in_data(cur_vs2 + {2'b00, check_count_next});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      check_phase_reg <= PhaseIdle;
      check_count_reg <= 3'd0;
      check_reg_reg   <= {RW{1'b0}};
      check_last_reg  <= 1'b0;
      vs2_reg         <= {RW{1'b0}};
      vd_reg          <= {RW{1'b0}};
      data_end_reg    <= 6'd0;
      data_reads_reg  <= 1'b0;
      index_reads_reg <= 1'b0;
      last_index_reg  <= 3'd0;
      index_done_reg  <= 1'b0;
    end else begin
      check_phase_reg <= check_phase_next;
      check_count_reg <= check_count_next;
      check_reg_reg   <= check_reg_next;
      check_last_reg  <= check_last_next;
      if (check_launch) begin
        vs2_reg         <= check_vs2;
        vd_reg          <= check_vd;
        data_end_reg    <= launch_data_end;
        data_reads_reg  <= launch_data_reads;
        index_reads_reg <= launch_index_reads;
        last_index_reg  <= check_index_regs[2:0] - 3'd1;
        index_done_reg  <= ~launch_index_reads;
      end else if (check_grant && check_phase_reg == PhaseIndex &&
                   check_count_reg == last_index_reg) begin
        index_done_reg <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // DATA READS
  // ---------------------------------------------------------------------------------------
  // Data registers are read register by register across the fields, so that the fields of the
  // first elements arrive first.
  reg           data_busy_reg;
  reg  [   2:0] data_count_reg;
  reg  [   2:0] data_field_reg;
  reg  [RW-1:0] data_vd_reg;
  reg  [RW-1:0] data_rd_reg;
  reg  [   2:0] data_fields_reg;
  reg  [   1:0] data_field_regs_log_reg;
  reg  [   2:0] last_data_reg;

  wire          data_grant;
  wire [   2:0] data_offset = (data_field_reg << data_field_regs_log_reg) + data_count_reg;
  wire          field_wrap = (data_field_reg == data_fields_reg);
  wire [   2:0] field_after = field_wrap ? 3'd0 : data_field_reg + 3'd1;
  wire [   2:0] count_after = field_wrap ? data_count_reg + 3'd1 : data_count_reg;
  wire [   2:0] offset_after = (field_after << data_field_regs_log_reg) + count_after;

  always @(posedge clk) begin
    if (!rst_n) begin
      data_busy_reg           <= 1'b0;
      data_count_reg          <= 3'd0;
      data_field_reg          <= 3'd0;
      data_vd_reg             <= {RW{1'b0}};
      data_rd_reg             <= {RW{1'b0}};
      data_fields_reg         <= 3'd0;
      data_field_regs_log_reg <= 2'd0;
      last_data_reg           <= 3'd0;
    end else if (start) begin
      data_busy_reg           <= start_store && (start_data_regs != 4'd0);
      data_count_reg          <= 3'd0;
      data_field_reg          <= 3'd0;
      data_vd_reg             <= start_vd;
      data_rd_reg             <= start_vd;
      data_fields_reg         <= start_fields;
      data_field_regs_log_reg <= start_field_regs_log;
      last_data_reg           <= start_data_regs[2:0] - 3'd1;
    end else if (data_grant) begin
      data_field_reg <= field_after;
      data_count_reg <= count_after;
      data_rd_reg    <= data_vd_reg + {2'b00, offset_after};
      if (field_wrap && data_count_reg == last_data_reg) begin
        data_busy_reg <= 1'b0;
      end
    end
  end

  // PORT
  // The data of the instruction in the sequencer waits for its own mask and index reads, and
  // otherwise the two streams take turns, so that neither a data read that waits for an older
  // writer nor a check read that does can hold up the other.
  reg turn_reg;

  wire check_want = (check_phase_reg != PhaseIdle);
  wire data_want = data_busy_reg && ~(check_front && check_want);
  wire pick_data = data_want && (~check_want || turn_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_reg <= 1'b0;
    end else if (check_want && data_want) begin
      turn_reg <= ~turn_reg;
    end
  end

  assign check_grant = s_rd_grant && check_want && ~pick_data;
  assign data_grant  = s_rd_grant && pick_data;

  assign m_rd_valid  = check_want || data_want;
  assign m_rd_reg    = pick_data ? data_rd_reg : check_reg_reg;
  assign m_rd_last   = pick_data || check_last_reg;
  assign m_rd_slot   = pick_data ? data_slot : check_slot;

  // ---------------------------------------------------------------------------------------
  // COPIES
  // ---------------------------------------------------------------------------------------
  // The check copies belong to the checked instruction. The issue copies take them over at the
  // start, together with a read granted in that cycle, and take the later reads of the same
  // instruction directly. The copies carry no reset, because every use is qualified by its
  // valid bit.
  wire               grant_mask = check_grant && (check_phase_reg == PhaseMask);
  wire               grant_index = check_grant && (check_phase_reg == PhaseIndex);
  wire               take_over = start && ~check_launch;
  wire               follow = check_front && ~start;

  reg     [VLEN-1:0] check_mask_reg;
  reg                check_mask_valid_reg;
  reg     [VLEN-1:0] check_index_reg                                         [0:GroupRegs-1];
  reg     [     7:0] check_index_valid_reg;
  reg     [VLEN-1:0] mask_reg;
  reg                mask_valid_reg;
  reg     [VLEN-1:0] index_reg                                               [0:GroupRegs-1];
  reg     [     7:0] index_valid_reg;
  reg     [VLEN-1:0] data_reg                                                [0:GroupRegs-1];
  reg     [     7:0] data_valid_reg;
  reg     [     7:0] index_grant_bits;
  integer            g;

  always @(*) begin
    index_grant_bits = 8'd0;
    index_grant_bits[check_count_reg] = grant_index;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      check_mask_valid_reg  <= 1'b0;
      check_index_valid_reg <= 8'd0;
      mask_valid_reg        <= 1'b0;
      index_valid_reg       <= 8'd0;
      data_valid_reg        <= 8'd0;
    end else begin
      if (check_launch) begin
        check_mask_valid_reg  <= 1'b0;
        check_index_valid_reg <= 8'd0;
      end else begin
        check_mask_valid_reg  <= check_mask_valid_reg | grant_mask;
        check_index_valid_reg <= check_index_valid_reg | index_grant_bits;
      end
      if (start && check_launch) begin
        mask_valid_reg  <= 1'b0;
        index_valid_reg <= 8'd0;
      end else if (take_over) begin
        mask_valid_reg  <= check_mask_valid_reg | grant_mask;
        index_valid_reg <= check_index_valid_reg | index_grant_bits;
      end else if (follow) begin
        mask_valid_reg  <= mask_valid_reg | grant_mask;
        index_valid_reg <= index_valid_reg | index_grant_bits;
      end
      if (start) begin
        data_valid_reg <= 8'd0;
      end else if (data_grant) begin
        data_valid_reg[data_offset] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (grant_mask) begin
      check_mask_reg <= s_rd_data;
    end
    if (take_over) begin
      mask_reg <= grant_mask ? s_rd_data : check_mask_reg;
    end else if (follow && grant_mask) begin
      mask_reg <= s_rd_data;
    end
    for (g = 0; g < GroupRegs; g = g + 1) begin
      if (index_grant_bits[g]) begin
        check_index_reg[g] <= s_rd_data;
      end
      if (take_over) begin
        index_reg[g] <= index_grant_bits[g] ? s_rd_data : check_index_reg[g];
      end else if (follow && index_grant_bits[g]) begin
        index_reg[g] <= s_rd_data;
      end
      if (data_grant && data_offset == g[2:0]) begin
        data_reg[g] <= s_rd_data;
      end
    end
  end

  genvar k;
  generate
    for (k = 0; k < GroupRegs; k = k + 1) begin : g_copy
      assign check_index_copy[k*VLEN+:VLEN] = check_index_reg[k];
      assign index_copy[k*VLEN+:VLEN]       = index_reg[k];
      assign data_copy[k*VLEN+:VLEN]        = data_reg[k];
    end
  endgenerate

  assign check_mask        = check_mask_reg;
  assign check_mask_valid  = check_mask_valid_reg;
  assign check_index_valid = check_index_valid_reg;
  assign check_index_done  = index_done_reg;
  assign check_reads_done  = ~check_want;
  assign mask              = mask_reg;
  assign mask_valid        = mask_valid_reg;
  assign index_valid       = index_valid_reg;
  assign data_valid        = data_valid_reg;
  assign reads_done        = ~data_busy_reg;

endmodule
