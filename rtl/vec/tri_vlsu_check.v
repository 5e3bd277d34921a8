// Fast range check and element check of the vector load-store unit.
`include "tri_defs.vh"

module tri_vlsu_check #(
    parameter integer        TILE_ID     = 0,
    parameter         [31:0] WINDOW_BASE = `TRI_WINDOW_BASE_DEFAULT,
    parameter integer        ENABLE_PMP  = 1
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    // protection and mapping state
    input  wire [                              63:0] pmp_cfg,
    input  wire [                             255:0] pmp_addr,
    input  wire                                      pmp_machine,
    input  wire [`TRI_NUM_REGIONS*`TRI_REGION_W-1:0] region_cfg,
    input  wire                                      store,
    input  wire [                               1:0] eew_log,
    // byte range of the instruction
    input  wire                                      range_valid,
    input  wire                                      range_empty,
    input  wire                                      range_wrap,
    input  wire                                      range_aligned,
    input  wire                                      range_indexed,
    input  wire [                              31:0] range_low,
    input  wire [                              31:0] range_high,
    output wire                                      fast_valid,
    output wire                                      fast_pass,
    // element in the sequencer
    input  wire [                              31:0] elem_addr,
    output wire [                   `TRI_DEST_W-1:0] elem_dest,
    output wire [                  `TRI_INDEX_W-1:0] elem_index,
    output wire                                      elem_misaligned,
    output wire                                      elem_fault
);

  localparam integer Regions = 8;

  // ADDRESS MATCHING MODES
  localparam [1:0] ModeOff = 2'd0;
  localparam [1:0] ModeTor = 2'd1;
  localparam [1:0] ModeNa4 = 2'd2;

  // CONFIGURATION FIELDS
  localparam integer CfgR = 0;
  localparam integer CfgW = 1;
  localparam integer CfgMode = 3;
  localparam integer CfgL = 7;

  // SCRATCHPAD PART OF THE WINDOW
  localparam integer SpmTopW = 32 - `TRI_SPM_OFS_W;
  localparam [SpmTopW-1:0] SpmTop = {WINDOW_BASE[31:`TRI_WINDOW_OFS_W], 1'b0};

  wire    [        2:0] access = store ? (3'b001 << CfgW) : (3'b001 << CfgR);

  // FAST CHECK, STAGE 1
  // Each entry reports whether it contains the range and whether it overlaps it at all.
  wire    [       31:0] low_word = {2'b00, range_low[31:2]};
  wire    [       31:0] high_word = {2'b00, range_high[31:2]};

  reg     [Regions-1:0] contains;
  reg     [Regions-1:0] overlaps;
  reg     [       31:0] lower;
  reg     [       31:0] upper;
  reg     [       31:0] napot_mask;
  reg     [        1:0] mode;
  integer               r;

  always @(*) begin
    for (r = 0; r < Regions; r = r + 1) begin
      mode       = pmp_cfg[r*8+CfgMode+:2];
      upper      = pmp_addr[r*32+:32];
      lower      = (r == 0) ? 32'd0 : pmp_addr[(r-1)*32+:32];
      napot_mask = upper ^ (upper + 32'd1);
      case (mode)
        ModeOff: begin
          contains[r] = 1'b0;
          overlaps[r] = 1'b0;
        end
        ModeTor: begin
          contains[r] = (low_word >= lower) && (high_word < upper);
          overlaps[r] = (low_word < upper) && (high_word >= lower) && (lower < upper);
        end
        ModeNa4: begin
          contains[r] = (low_word == upper) && (high_word == upper);
          overlaps[r] = (low_word <= upper) && (high_word >= upper);
        end
        default: begin
          contains[r] = (((low_word ^ upper) & ~napot_mask) == 32'd0) &&
              (((high_word ^ upper) & ~napot_mask) == 32'd0);
          overlaps[r] = (low_word <= (upper | napot_mask)) && (high_word >= (upper & ~napot_mask));
        end
      endcase
    end
  end

  reg stage_valid_reg;
  reg stage_simple_reg;
  reg stage_spm_reg;
  reg stage_empty_reg;
  reg [Regions-1:0] contains_reg;
  reg [Regions-1:0] overlaps_reg;

  wire in_spm = (range_low[31:`TRI_SPM_OFS_W] == SpmTop) && (range_high[31:`TRI_SPM_OFS_W] == SpmTop);

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg  <= 1'b0;
      stage_simple_reg <= 1'b0;
      stage_spm_reg    <= 1'b0;
      stage_empty_reg  <= 1'b0;
      contains_reg     <= {Regions{1'b0}};
      overlaps_reg     <= {Regions{1'b0}};
    end else begin
      stage_valid_reg <= range_valid;
      if (range_valid) begin
        stage_simple_reg <= ~range_wrap && range_aligned && ~range_indexed;
        stage_spm_reg    <= in_spm;
        stage_empty_reg  <= range_empty;
        contains_reg     <= contains;
        overlaps_reg     <= overlaps;
      end
    end
  end

  // FAST CHECK, STAGE 2
  // The lowest overlapping entry decides, and it must hold the whole range.
  reg pmp_pass;
  reg [7:0] winner_cfg;

  always @(*) begin
    pmp_pass   = pmp_machine;
    winner_cfg = 8'd0;
    for (r = Regions - 1; r >= 0; r = r - 1) begin
      if (overlaps_reg[r]) begin
        winner_cfg = pmp_cfg[r*8+:8];
        pmp_pass = contains_reg[r] && ((pmp_machine && ~winner_cfg[CfgL]) ||
            ((winner_cfg[CfgR+:3] & access) == access));
      end
    end
    if (ENABLE_PMP == 0) begin
      pmp_pass = 1'b1;
    end
  end

  reg fast_valid_reg;
  reg fast_pass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fast_valid_reg <= 1'b0;
      fast_pass_reg  <= 1'b0;
    end else begin
      fast_valid_reg <= stage_valid_reg;
      fast_pass_reg  <= stage_empty_reg || (stage_simple_reg && stage_spm_reg && pmp_pass);
    end
  end

  assign fast_valid = fast_valid_reg;
  assign fast_pass  = fast_pass_reg;

  // ELEMENT CHECK
  wire [1:0] size_mask = (2'd1 << eew_log) - 2'd1;
  wire       pmp_fault;

  tri_xbar_core_map #(
      .TILE_ID    (TILE_ID),
      .WINDOW_BASE(WINDOW_BASE)
  ) u_map (
      .addr      (elem_addr),
      .region_cfg(region_cfg),
      .dest      (elem_dest),
      .index     (elem_index)
  );

  tri_pmp #(
      .ENABLE(ENABLE_PMP)
  ) u_pmp (
      .pmp_cfg (pmp_cfg),
      .pmp_addr(pmp_addr),
      .addr    (elem_addr[31:2]),
      .machine (pmp_machine),
      .access  (access),
      .fault   (pmp_fault)
  );

  assign elem_misaligned = (elem_addr[1:0] & size_mask) != 2'b00;
  assign elem_fault = pmp_fault || (elem_dest == `TRI_DEST_FAULT) || (elem_dest == `TRI_DEST_REG);

  /* verilator lint_off UNUSEDSIGNAL */  // PMP compares words, and only the L bit and permissions of the winner matter
  wire unused_check = ^{winner_cfg[6:3], mode, range_low[1:0], range_high[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
