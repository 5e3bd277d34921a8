// Behavioral model of the fakeram7_256x256 macro for simulation only.
module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  localparam WORDS = 256;
  localparam CHUNKS = 8;  // 32-bit pieces of a row

  reg [255:0] mem_reg[0:WORDS-1];
  reg [255:0] rd_out_reg;

  // Contents start random, so nothing can rely on a cleared array.
  integer row;
  integer chunk;
  initial begin
    for (row = 0; row < WORDS; row = row + 1) begin
      for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin
        mem_reg[row][chunk*32+:32] = $random;
      end
    end
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin
      rd_out_reg[chunk*32+:32] = $random;
    end
  end

  // The output is undefined after a write, modelled as random data.
  integer piece;
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_reg[addr_in] <= wd_in;
        for (piece = 0; piece < CHUNKS; piece = piece + 1) begin
          rd_out_reg[piece*32+:32] <= $random;
        end
      end else begin
        rd_out_reg <= mem_reg[addr_in];
      end
    end
  end

  assign rd_out = rd_out_reg;

endmodule
