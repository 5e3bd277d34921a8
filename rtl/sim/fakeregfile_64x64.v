// Behavioral model of the fakeregfile_64x64 macro for simulation only.
module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire        wen_in,
    input  wire [ 5:0] raddr_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    output wire [63:0] rdata_out
);

  localparam WORDS = 64;

  reg     [63:0] mem_reg          [0:WORDS-1];
  reg            written_reg      [0:WORDS-1];
  reg     [63:0] rdata_reg;

  // Read of an unknown entry, kept for testbenches to check
  reg            unknown_read_reg;

  integer        entry;
  initial begin
    for (entry = 0; entry < WORDS; entry = entry + 1) begin
      written_reg[entry] = 1'b0;
    end
    unknown_read_reg = 1'b0;
  end

  // WRITE PORT
  always @(posedge wclk) begin
    if (wen_in) begin
      mem_reg[waddr_in]     <= (mem_reg[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      written_reg[waddr_in] <= 1'b1;
    end
  end

  // READ PORT
  // An entry never written, or written at the same edge, reads as X. Both
  // clocks are the same net in this design, so the edges line up.
  wire read_unknown = !written_reg[raddr_in] || (wen_in && (waddr_in == raddr_in));

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_reg        <= read_unknown ? {64{1'bx}} : mem_reg[raddr_in];
      unknown_read_reg <= read_unknown;
    end
  end

  assign rdata_out = rdata_reg;

endmodule
