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

  // Entries carry no reset, since the FIFO count covers only written entries.
  // Each entry is its own register so that synthesis builds flops, not a
  // memory array, which the flow limits to 4096 bits.
  wire [WIDTH-1:0] entry[0:DEPTH-1];

  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : gen_entry
      reg [WIDTH-1:0] data_reg;

      always @(posedge clk) begin
        if (write_enable && (write_addr == e)) begin
          data_reg <= write_data;
        end
      end

      assign entry[e] = data_reg;
    end
  endgenerate

  assign read_data_a = entry[read_addr_a];
  assign read_data_b = entry[read_addr_b];

endmodule
