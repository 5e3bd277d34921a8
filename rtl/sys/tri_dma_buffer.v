// Flop register file of the DMA staging buffer: one write port, reads of two consecutive entries.
module tri_dma_buffer #(
    parameter DEPTH = 64,
    parameter ADDR_W = 6,
    parameter WIDTH = 130
) (
    input  wire              clk,
    input  wire              write_enable,
    input  wire [ADDR_W-1:0] write_addr,
    input  wire [ WIDTH-1:0] write_data,
    input  wire [ADDR_W-1:0] read_addr,
    output wire [ WIDTH-1:0] read_data,       // entry read_addr
    output wire [ WIDTH-1:0] read_data_next   // entry read_addr + 1
);

  localparam HALF = DEPTH / 2;
  localparam HALF_W = ADDR_W - 1;

  // HALVES
  // Even and odd entries sit in separate halves. Two consecutive entries are
  // always one of each, so every half needs a single read multiplexer.
  // Entries carry no reset, since the FIFO count covers only written entries,
  // and each is its own register so that synthesis builds flops rather than a
  // memory array.
  wire [ WIDTH-1:0] even_entry[0:HALF-1];
  wire [ WIDTH-1:0] odd_entry [0:HALF-1];

  genvar e;
  generate
    for (e = 0; e < HALF; e = e + 1) begin : gen_entry
      reg [WIDTH-1:0] even_reg;
      reg [WIDTH-1:0] odd_reg;

      always @(posedge clk) begin
        if (write_enable && (write_addr == 2 * e)) begin
          even_reg <= write_data;
        end
        if (write_enable && (write_addr == 2 * e + 1)) begin
          odd_reg <= write_data;
        end
      end

      assign even_entry[e] = even_reg;
      assign odd_entry[e]  = odd_reg;
    end
  endgenerate

  // READ
  wire [ADDR_W-1:0] next_addr = read_addr + {{(ADDR_W - 1) {1'b0}}, 1'b1};
  wire              odd_first = read_addr[0];
  wire [HALF_W-1:0] even_index = odd_first ? next_addr[ADDR_W-1:1] : read_addr[ADDR_W-1:1];
  wire [HALF_W-1:0] odd_index = read_addr[ADDR_W-1:1];
  wire [ WIDTH-1:0] even_data = even_entry[even_index];
  wire [ WIDTH-1:0] odd_data = odd_entry[odd_index];

  assign read_data      = odd_first ? odd_data : even_data;
  assign read_data_next = odd_first ? even_data : odd_data;

  wire unused_next_low = next_addr[0];

endmodule
