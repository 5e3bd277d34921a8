// Register reads of one vector memory instruction into the unit's mask, index and data copies.
`include "tri_vec_defs.vh"

module tri_vlsu_operand (
    input  wire                         clk,
    input  wire                         rst_n,
    // instruction, held while it runs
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
    // register read port
    output wire                         m_rd_valid,
    input  wire                         s_rd_grant,
    output wire [   `TRI_VEC_REG_W-1:0] m_rd_reg,
    output wire                         m_rd_last,
    input  wire [        `TRI_VLEN-1:0] s_rd_data,
    // copies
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

  // READ PHASES
  localparam [1:0] PhaseMask = 2'd0;
  localparam [1:0] PhaseIndex = 2'd1;
  localparam [1:0] PhaseData = 2'd2;
  localparam [1:0] PhaseIdle = 2'd3;

  reg  [               1:0] phase_reg;
  reg  [               1:0] phase_next;
  reg  [               2:0] count_reg;
  reg  [               2:0] count_next;
  reg  [               2:0] field_reg;
  reg  [               2:0] field_next;
  reg                       last_next;
  reg                       last_reg;
  reg  [`TRI_VEC_REG_W-1:0] reg_next;
  reg  [`TRI_VEC_REG_W-1:0] reg_reg;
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
    if (start || (from_mask && s_rd_grant)) begin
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
    end else if (from_index && s_rd_grant) begin
      count_next = count_reg + 3'd1;
      if (count_reg == last_count_index) begin
        count_next = 3'd0;
        phase_next = data_reads ? PhaseData : PhaseIdle;
      end
    end else if ((phase_reg == PhaseData) && s_rd_grant) begin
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
        reg_next  = {`TRI_VEC_REG_W{1'b0}};
        last_next = ~(index_reads && vs2 == 5'd0) && ~in_data(5'd0);
      end
      PhaseIndex: begin
        reg_next  = vs2 + {2'b00, count_next};
        last_next = ~in_data(vs2 +{2'b00, count_next});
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
      reg_reg   <= {`TRI_VEC_REG_W{1'b0}};
      last_reg  <= 1'b0;
    end else begin
      phase_reg <= phase_next;
      count_reg <= count_next;
      field_reg <= field_next;
      reg_reg   <= reg_next;
      last_reg  <= last_next;
    end
  end

  assign m_rd_valid = (phase_reg != PhaseIdle);
  assign m_rd_reg   = reg_reg;
  assign m_rd_last  = last_reg;
  assign reads_done = (phase_reg == PhaseIdle);

  // COPIES
  wire               grant_mask = s_rd_grant && from_mask;
  wire               grant_index = s_rd_grant && from_index;
  wire               grant_data = s_rd_grant && (phase_reg == PhaseData);
  wire    [     2:0] data_offset = (field_reg << field_regs_log) + count_reg;

  reg     [VLEN-1:0] mask_reg;
  reg                mask_valid_reg;
  reg     [VLEN-1:0] index_reg                                               [0:GroupRegs-1];
  reg     [VLEN-1:0] data_reg                                                [0:GroupRegs-1];
  reg     [     7:0] index_valid_reg;
  reg     [     7:0] data_valid_reg;
  integer            g;

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_valid_reg  <= 1'b0;
      index_valid_reg <= 8'd0;
      data_valid_reg  <= 8'd0;
      index_done_reg  <= 1'b0;
    end else if (start) begin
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

  // The copies carry no reset, because every use is qualified by its valid bit.
  always @(posedge clk) begin
    if (grant_mask) begin
      mask_reg <= s_rd_data;
    end
    for (g = 0; g < GroupRegs; g = g + 1) begin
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
      assign index_copy[k*VLEN+:VLEN] = index_reg[k];
      assign data_copy[k*VLEN+:VLEN]  = data_reg[k];
    end
  endgenerate

  assign mask        = mask_reg;
  assign mask_valid  = mask_valid_reg;
  assign index_valid = index_valid_reg;
  assign data_valid  = data_valid_reg;
  assign index_done  = index_done_reg;

endmodule
