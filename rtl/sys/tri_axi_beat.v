// Byte lanes, decode and next address of one beat on the 64-bit host port.
module tri_axi_beat (
    input  wire [19:0] addr,      // window offset of the beat
    input  wire [ 1:0] size,      // log2 bytes, at most 3
    input  wire [ 7:0] len,
    input  wire [ 1:0] burst,
    output wire [ 7:0] lanes,
    output wire        decerr,
    output reg  [19:0] next_addr
);

  localparam [1:0] BURST_FIXED = 2'b00;
  localparam [1:0] BURST_WRAP = 2'b10;
  localparam [7:0] RESERVED_FIRST_PAGE = 8'h84;  // offsets from 0x8_4000 up

  wire [ 2:0] size_mask;
  wire [ 2:0] lower_lane;
  wire [ 2:0] upper_lane;
  wire [19:0] aligned;
  wire [19:0] increment;
  wire [19:0] wrap_mask;
  wire [19:0] wrap_addr;

  // LANES
  assign size_mask  = (3'b001 << size) - 3'b001;
  assign lower_lane = addr[2:0];
  assign upper_lane = addr[2:0] | size_mask;

  assign lanes      = (8'hff << lower_lane) & (8'hff >> ~upper_lane);

  // DECODE
  assign decerr     = (addr[19:12] >= RESERVED_FIRST_PAGE);

  // NEXT ADDRESS
  assign aligned    = addr & ~{17'd0, size_mask};
  assign increment  = aligned + ({19'd0, 1'b1} << size);
  assign wrap_mask  = ({12'd0, len} << size) | {17'd0, size_mask};
  assign wrap_addr  = (addr & ~wrap_mask) | (increment & wrap_mask);

  always @* begin
    case (burst)
      BURST_FIXED: next_addr = addr;
      BURST_WRAP:  next_addr = wrap_addr;
      default:     next_addr = increment;
    endcase
  end

endmodule
