// Physical memory protection check of one word access against eight regions.
module tri_pmp #(
    parameter ENABLE = 1
) (
    input  wire [ 63:0] pmp_cfg,
    input  wire [255:0] pmp_addr,
    input  wire [ 31:2] addr,
    input  wire         machine,
    input  wire [  2:0] access,
    output reg          fault
);

  localparam integer REGIONS = 8;

  // ADDRESS MATCHING MODES
  localparam [1:0] MODE_OFF = 2'd0;
  localparam [1:0] MODE_TOR = 2'd1;
  localparam [1:0] MODE_NA4 = 2'd2;

  // CONFIGURATION FIELDS
  localparam integer CFG_R = 0;
  localparam integer CFG_MODE = 3;
  localparam integer CFG_L = 7;

  wire [31:0] word = {2'b00, addr};

  reg [REGIONS-1:0] match;
  reg [31:0] lower;
  reg [31:0] upper;
  reg [31:0] napot_mask;
  reg [1:0] region_mode;
  reg [7:0] winner_cfg;
  integer r;

  // REGION MATCH
  always @(*) begin
    for (r = 0; r < REGIONS; r = r + 1) begin
      region_mode = pmp_cfg[r*8+CFG_MODE+:2];
      upper       = pmp_addr[r*32+:32];
      lower       = (r == 0) ? 32'd0 : pmp_addr[(r-1)*32+:32];
      napot_mask  = upper ^ (upper + 32'd1);
      case (region_mode)
        MODE_OFF: match[r] = 1'b0;
        MODE_TOR: match[r] = (word >= lower) && (word < upper);
        MODE_NA4: match[r] = (word == upper);
        default:  match[r] = ((word ^ upper) & ~napot_mask) == 32'd0;
      endcase
    end
  end

  // PRIORITY AND PERMISSION
  // The lowest matching region decides. Machine mode is checked only against locked regions.
  always @(*) begin
    winner_cfg = 8'd0;
    fault = !machine;
    for (r = REGIONS - 1; r >= 0; r = r - 1) begin
      if (match[r]) begin
        winner_cfg = pmp_cfg[r*8+:8];
        if (machine && !winner_cfg[CFG_L]) begin
          fault = 1'b0;
        end else begin
          fault = ((winner_cfg[CFG_R+:3] & access) != access);
        end
      end
    end
    if (ENABLE == 0) begin
      fault = 1'b0;
    end
  end

endmodule
