// Register reads of the vector load-store unit into its check copies and its issue copies.
`include "tri_vec_defs.vh"

module tri_vlsu_operand (
    input  wire                         clk,
    input  wire                         rst_n,
    // mask and index reads for the checks or a probe
    input  wire                         check_launch,
    input  wire                         check_masked,
    input  wire                         check_indexed,
    input  wire [   `TRI_VEC_REG_W-1:0] check_vs2,
    input  wire [                  3:0] check_index_regs,
    input  wire [ `TRI_VLSU_SLOT_W-1:0] check_slot,
    // reads of the instruction in the sequencer
    input  wire                         start,
    input  wire                         masked,
    input  wire                         indexed,
    input  wire                         store,
    input  wire [   `TRI_VEC_REG_W-1:0] vd,
    input  wire [   `TRI_VEC_REG_W-1:0] vs2,
    input  wire [                  2:0] fields,
    input  wire [                  1:0] field_regs_log,
    input  wire [                  3:0] data_regs,
    input  wire [                  3:0] index_regs,
    input  wire [ `TRI_VLSU_SLOT_W-1:0] issue_slot,
    // register read port
    output wire [ `TRI_VLSU_SLOT_W-1:0] m_rd_slot,
    output wire                         m_rd_valid,
    input  wire                         s_rd_grant,
    output wire [   `TRI_VEC_REG_W-1:0] m_rd_reg,
    output wire                         m_rd_last,
    input  wire [        `TRI_VLEN-1:0] s_rd_data,
    // check copies
    output wire [        `TRI_VLEN-1:0] check_mask,
    output wire                         check_mask_valid,
    output wire [`TRI_VLSU_GROUP_W-1:0] check_index_copy,
    output wire [                  7:0] check_index_valid,
    output wire                         check_reads_done,
    // issue copies
    output wire [        `TRI_VLEN-1:0] mask,
    output wire                         mask_valid,
    output wire [`TRI_VLSU_GROUP_W-1:0] index_copy,
    output wire [                  7:0] index_valid,
    output wire [`TRI_VLSU_GROUP_W-1:0] data_copy,
    output wire [                  7:0] data_valid,
    output wire                         index_done,
    output wire                         reads_done
);

  localparam integer GroupRegs = `TRI_VLSU_GROUP_REGS;
  localparam integer VLEN = `TRI_VLEN;
  localparam integer RW = `TRI_VEC_REG_W;

  // READ PHASES
  localparam [1:0] PhaseMask = 2'd0;
  localparam [1:0] PhaseIndex = 2'd1;
  localparam [1:0] PhaseData = 2'd2;
  localparam [1:0] PhaseIdle = 2'd3;

  wire check_grant;
  wire issue_grant;

  // ---------------------------------------------------------------------------------------
  // CHECK READS
  // ---------------------------------------------------------------------------------------
  // None of these reads is the instruction's last read of its register, because the
  // sequencer reads the same registers again at the start, so younger writers keep off them
  // in between.
  reg  [                 1:0] check_phase_reg;
  reg  [                 2:0] check_count_reg;
  reg  [              RW-1:0] check_vs2_reg;
  reg  [              RW-1:0] check_reg_reg;
  reg  [                 2:0] check_last_index_reg;
  reg                         check_index_reads_reg;
  reg  [`TRI_VLSU_SLOT_W-1:0] check_slot_reg;

  wire                       check_index_reads = check_indexed && (check_index_regs != 4'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      check_phase_reg       <= PhaseIdle;
      check_count_reg       <= 3'd0;
      check_vs2_reg         <= {RW{1'b0}};
      check_reg_reg         <= {RW{1'b0}};
      check_last_index_reg  <= 3'd0;
      check_index_reads_reg <= 1'b0;
      check_slot_reg        <= {`TRI_VLSU_SLOT_W{1'b0}};
    end else if (check_launch) begin
      check_phase_reg       <= check_masked ? PhaseMask : check_index_reads ? PhaseIndex : PhaseIdle;
      check_count_reg       <= 3'd0;
      check_vs2_reg         <= check_vs2;
      check_reg_reg         <= check_masked ? {RW{1'b0}} : check_vs2;
      check_last_index_reg  <= check_index_regs[2:0] - 3'd1;
      check_index_reads_reg <= check_index_reads;
      check_slot_reg        <= check_slot;
    end else if (check_grant) begin
      if (check_phase_reg == PhaseMask) begin
        check_phase_reg <= check_index_reads_reg ? PhaseIndex : PhaseIdle;
        check_reg_reg   <= check_vs2_reg;
      end else begin
        check_count_reg <= check_count_reg + 3'd1;
        check_reg_reg   <= check_reg_reg + {{(RW - 1) {1'b0}}, 1'b1};
        if (check_count_reg == check_last_index_reg) begin
          check_phase_reg <= PhaseIdle;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // ISSUE READS
  // ---------------------------------------------------------------------------------------
  reg  [               1:0] phase_reg;
  reg  [               1:0] phase_next;
  reg  [               2:0] count_reg;
  reg  [               2:0] count_next;
  reg  [               2:0] field_reg;
  reg  [               2:0] field_next;
  reg                       last_next;
  reg                       last_reg;
  reg  [          RW-1:0] reg_next;
  reg  [          RW-1:0] reg_reg;
  reg                       index_done_reg;

  // GROUP MEMBERSHIP
  // A register read again later in the list is not its last read.
  wire [               4:0] data_span = {1'b0, {1'b0, fields} + 4'd1} << field_regs_log;
  wire [               5:0] data_end = {1'b0, vd} + {1'b0, data_span};
  wire                      data_reads = store && (data_regs != 4'd0);
  wire                      index_reads = indexed && (index_regs != 4'd0);

  function automatic in_data(input [4:0] r);
    begin
      in_data = data_reads && (r >= vd) && ({1'b0, r} < data_end);
    end
  endfunction

  // NEXT READ
  // Data registers are read register by register across the fields, so that the fields of the
  // first elements arrive first.
  wire [2:0] last_count_index = index_regs[2:0] - 3'd1;
  wire [2:0] last_count_data = data_regs[2:0] - 3'd1;
  wire       from_mask = (phase_reg == PhaseMask);
  wire       from_index = (phase_reg == PhaseIndex);

  always @(*) begin
    phase_next = phase_reg;
    count_next = count_reg;
    field_next = field_reg;
    if (start || (from_mask && issue_grant)) begin
      count_next = 3'd0;
      field_next = 3'd0;
      if (start && masked) begin
        phase_next = PhaseMask;
      end else if (index_reads) begin
        phase_next = PhaseIndex;
      end else if (data_reads) begin
        phase_next = PhaseData;
      end else begin
        phase_next = PhaseIdle;
      end
    end else if (from_index && issue_grant) begin
      count_next = count_reg + 3'd1;
      if (count_reg == last_count_index) begin
        count_next = 3'd0;
        phase_next = data_reads ? PhaseData : PhaseIdle;
      end
    end else if ((phase_reg == PhaseData) && issue_grant) begin
      field_next = field_reg + 3'd1;
      if (field_reg == fields) begin
        field_next = 3'd0;
        count_next = count_reg + 3'd1;
        if (count_reg == last_count_data) begin
          phase_next = PhaseIdle;
        end
      end
    end
  end

  wire [2:0] data_offset_next = (field_next << field_regs_log) + count_next;

  always @(*) begin
    case (phase_next)
      PhaseMask: begin
        reg_next  = {RW{1'b0}};
        last_next = ~(index_reads && vs2 == 5'd0) && ~in_data(5'd0);
      end
      PhaseIndex: begin
        reg_next  = vs2 + {2'b00, count_next};
        last_next = ~in_data(vs2 + {2'b00, count_next});
      end
      default: begin
        reg_next  = vd + {2'b00, data_offset_next};
        last_next = 1'b1;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= PhaseIdle;
      count_reg <= 3'd0;
      field_reg <= 3'd0;
      reg_reg   <= {RW{1'b0}};
      last_reg  <= 1'b0;
    end else begin
      phase_reg <= phase_next;
      count_reg <= count_next;
      field_reg <= field_next;
      reg_reg   <= reg_next;
      last_reg  <= last_next;
    end
  end

  // PORT
  // The two streams take turns, so that neither a read that waits for an older writer nor a
  // probe can hold up the other. The sequencer's reads of an instruction wait for that
  // instruction's check reads, which must see the same register values.
  reg turn_reg;

  wire check_want = (check_phase_reg != PhaseIdle);
  wire issue_want = (phase_reg != PhaseIdle) && ~(check_want && check_slot_reg == issue_slot);
  wire pick_issue = issue_want && (~check_want || turn_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_reg <= 1'b0;
    end else if (check_want && issue_want) begin
      turn_reg <= ~turn_reg;
    end
  end

  assign check_grant = s_rd_grant && check_want && ~pick_issue;
  assign issue_grant = s_rd_grant && pick_issue;

  assign m_rd_valid  = check_want || issue_want;
  assign m_rd_reg    = pick_issue ? reg_reg : check_reg_reg;
  assign m_rd_last   = pick_issue && last_reg;
  assign m_rd_slot   = pick_issue ? issue_slot : check_slot_reg;
  assign reads_done  = (phase_reg == PhaseIdle);

  // ---------------------------------------------------------------------------------------
  // COPIES
  // ---------------------------------------------------------------------------------------
  // The copies carry no reset, because every use is qualified by its valid bit.
  wire               check_grant_mask = check_grant && (check_phase_reg == PhaseMask);
  wire               check_grant_index = check_grant && (check_phase_reg == PhaseIndex);
  wire               grant_mask = issue_grant && from_mask;
  wire               grant_index = issue_grant && from_index;
  wire               grant_data = issue_grant && (phase_reg == PhaseData);
  wire    [     2:0] data_offset = (field_reg << field_regs_log) + count_reg;

  reg     [VLEN-1:0] check_mask_reg;
  reg                check_mask_valid_reg;
  reg     [VLEN-1:0] check_index_reg                                         [0:GroupRegs-1];
  reg     [     7:0] check_index_valid_reg;
  reg     [VLEN-1:0] mask_reg;
  reg                mask_valid_reg;
  reg     [VLEN-1:0] index_reg                                               [0:GroupRegs-1];
  reg     [VLEN-1:0] data_reg                                                [0:GroupRegs-1];
  reg     [     7:0] index_valid_reg;
  reg     [     7:0] data_valid_reg;
  integer            g;

  always @(posedge clk) begin
    if (!rst_n) begin
      check_mask_valid_reg  <= 1'b0;
      check_index_valid_reg <= 8'd0;
      mask_valid_reg        <= 1'b0;
      index_valid_reg       <= 8'd0;
      data_valid_reg        <= 8'd0;
      index_done_reg        <= 1'b0;
    end else begin
      if (check_launch) begin
        check_mask_valid_reg  <= 1'b0;
        check_index_valid_reg <= 8'd0;
      end else begin
        if (check_grant_mask) begin
          check_mask_valid_reg <= 1'b1;
        end
        if (check_grant_index) begin
          check_index_valid_reg[check_count_reg] <= 1'b1;
        end
      end
      if (start) begin
        mask_valid_reg  <= 1'b0;
        index_valid_reg <= 8'd0;
        data_valid_reg  <= 8'd0;
        index_done_reg  <= ~index_reads;
      end else begin
        if (grant_mask) begin
          mask_valid_reg <= 1'b1;
        end
        if (grant_index) begin
          index_valid_reg[count_reg] <= 1'b1;
        end
        if (grant_data) begin
          data_valid_reg[data_offset] <= 1'b1;
        end
        if (grant_index && count_reg == last_count_index) begin
          index_done_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (check_grant_mask) begin
      check_mask_reg <= s_rd_data;
    end
    if (grant_mask) begin
      mask_reg <= s_rd_data;
    end
    for (g = 0; g < GroupRegs; g = g + 1) begin
      if (check_grant_index && check_count_reg == g[2:0]) begin
        check_index_reg[g] <= s_rd_data;
      end
      if (grant_index && count_reg == g[2:0]) begin
        index_reg[g] <= s_rd_data;
      end
      if (grant_data && data_offset == g[2:0]) begin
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
  assign check_reads_done  = ~check_want;
  assign mask              = mask_reg;
  assign mask_valid        = mask_valid_reg;
  assign index_valid       = index_valid_reg;
  assign data_valid        = data_valid_reg;
  assign index_done        = index_done_reg;

endmodule
