// Fast check of a vector access byte range against the scratchpad window and the PMP entries.
`include "tri_defs.vh"

module tri_core_vcheck #(
    parameter [31:0] WINDOW_BASE = `TRI_WINDOW_BASE_DEFAULT,
    parameter        ENABLE_PMP  = 1
) (
    input  wire [ 63:0] pmp_cfg,
    input  wire [255:0] pmp_addr,
    input  wire         machine,
    input  wire         store,
    input  wire         empty,
    input  wire         wrap,
    input  wire         aligned,
    input  wire [ 31:0] first,
    input  wire [ 31:0] last,
    output wire         pass
);

  localparam integer REGIONS = 8;

  // ADDRESS MATCHING MODES
  localparam [1:0] MODE_OFF = 2'd0;
  localparam [1:0] MODE_TOR = 2'd1;
  localparam [1:0] MODE_NA4 = 2'd2;

  // CONFIGURATION FIELDS
  localparam integer CFG_R = 0;
  localparam integer CFG_W = 1;
  localparam integer CFG_MODE = 3;
  localparam integer CFG_L = 7;

  // SCRATCHPAD PART OF THE WINDOW
  localparam integer SPM_TOP_W = 32 - `TRI_SPM_OFS_W;
  localparam [SPM_TOP_W-1:0] SPM_TOP = {WINDOW_BASE[31:`TRI_WINDOW_OFS_W], 1'b0};

  wire [2:0] access = store ? (3'b001 << CFG_W) : (3'b001 << CFG_R);
  wire [31:0] low_word = {2'b00, first[31:2]};
  wire [31:0] high_word = {2'b00, last[31:2]};

  // ENTRY MATCH
  // Each entry reports whether it holds the whole range and whether it touches any of it.
  reg [REGIONS-1:0] contains;
  reg [REGIONS-1:0] overlaps;
  reg [31:0] lower;
  reg [31:0] upper;
  reg [31:0] napot_mask;
  reg [1:0] mode;
  integer r;

  always @(*) begin
    for (r = 0; r < REGIONS; r = r + 1) begin
      mode       = pmp_cfg[r*8+CFG_MODE+:2];
      upper      = pmp_addr[r*32+:32];
      lower      = (r == 0) ? 32'd0 : pmp_addr[(r-1)*32+:32];
      napot_mask = upper ^ (upper + 32'd1);
      case (mode)
        MODE_OFF: begin
          contains[r] = 1'b0;
          overlaps[r] = 1'b0;
        end
        MODE_TOR: begin
          contains[r] = (low_word >= lower) && (high_word < upper);
          overlaps[r] = (low_word < upper) && (high_word >= lower) && (lower < upper);
        end
        MODE_NA4: begin
          contains[r] = (low_word == upper) && (high_word == upper);
          overlaps[r] = (low_word <= upper) && (high_word >= upper);
        end
        default: begin
          contains[r] = (low_word >= (upper & ~napot_mask)) && (high_word <= (upper | napot_mask));
          overlaps[r] = (low_word <= (upper | napot_mask)) && (high_word >= (upper & ~napot_mask));
        end
      endcase
    end
  end

  // PRIORITY AND PERMISSION
  // The lowest overlapping entry decides and must hold the whole range. At M privilege the
  // range also passes when no locked entry touches it, since unlocked and missing entries
  // allow everything there.
  reg entry_pass;
  reg locked_overlap;
  reg [7:0] winner_cfg;

  always @(*) begin
    entry_pass     = 1'b0;
    locked_overlap = 1'b0;
    winner_cfg     = 8'd0;
    for (r = REGIONS - 1; r >= 0; r = r - 1) begin
      if (overlaps[r]) begin
        winner_cfg = pmp_cfg[r*8+:8];
        entry_pass = contains[r] && ((machine && !winner_cfg[CFG_L]) ||
                                     ((winner_cfg[CFG_R+:3] & access) == access));
        if (winner_cfg[CFG_L]) locked_overlap = 1'b1;
      end
    end
  end

  wire pmp_pass = (ENABLE_PMP == 0) || (machine && !locked_overlap) || entry_pass;

  // WINDOW
  wire in_spm = (first[31:`TRI_SPM_OFS_W] == SPM_TOP) && (last[31:`TRI_SPM_OFS_W] == SPM_TOP);

  assign pass = empty || (!wrap && aligned && in_spm && pmp_pass);

  /* verilator lint_off UNUSEDSIGNAL */  // PMP compares words, and only L and the permissions of the winner matter
  wire unused_check = ^{winner_cfg[6:3], first[1:0], last[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
