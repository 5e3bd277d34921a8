// Flop register file of the DMA staging buffer, one write port and two read ports.
module tri_dma_buffer #(
    parameter DEPTH = 64,
    parameter ADDR_W = 6,
    parameter WIDTH = 130
) (
    input  wire              clk,
    input  wire              write_enable,
    input  wire [ADDR_W-1:0] write_addr,
    input  wire [ WIDTH-1:0] write_data,
    input  wire [ADDR_W-1:0] read_addr_a,
    output wire [ WIDTH-1:0] read_data_a,
    input  wire [ADDR_W-1:0] read_addr_b,
    output wire [ WIDTH-1:0] read_data_b
);

  // Entries carry no reset, since the FIFO count covers only written entries
  reg [WIDTH-1:0] entry_reg[0:DEPTH-1];

  always @(posedge clk) begin
    if (write_enable) begin
      entry_reg[write_addr] <= write_data;
    end
  end

  assign read_data_a = entry_reg[read_addr_a];
  assign read_data_b = entry_reg[read_addr_b];

endmodule
