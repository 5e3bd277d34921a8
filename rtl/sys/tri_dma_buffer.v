// DMA staging entries: even and odd beats in register-file macros, two consecutive entries read per cycle.
module tri_dma_buffer #(
    parameter DEPTH  = 128,  // two halves of 64, fixed by the macros
    parameter ADDR_W = 7
) (
    input  wire              clk,
    input  wire              write_enable,
    input  wire [ADDR_W-1:0] write_addr,
    input  wire [     127:0] write_data,
    input  wire [       1:0] write_err,
    input  wire [ADDR_W-1:0] read_addr,
    output wire [     127:0] read_data,       // entry read_addr of the previous cycle
    output wire [       1:0] read_err,
    output wire [     127:0] read_data_next,  // the entry after it
    output wire [       1:0] read_err_next
);

  localparam HALF = DEPTH / 2;
  localparam HALF_W = ADDR_W - 1;
  localparam WORD_W = 64;

  // READ ADDRESSES
  // Two consecutive entries are always one even and one odd, so each half
  // is read once per cycle.
  wire [ADDR_W-1:0] next_addr = read_addr + {{(ADDR_W - 1) {1'b0}}, 1'b1};
  wire              odd_first = read_addr[0];
  wire [HALF_W-1:0] even_index = odd_first ? next_addr[ADDR_W-1:1] : read_addr[ADDR_W-1:1];
  wire [HALF_W-1:0] odd_index = read_addr[ADDR_W-1:1];
  wire [HALF_W-1:0] write_index = write_addr[ADDR_W-1:1];
  wire              write_even = write_enable && !write_addr[0];
  wire              write_odd = write_enable && write_addr[0];

  // DATA MACROS
  wire [     127:0] even_data;
  wire [     127:0] odd_data;

  genvar w;
  generate
    for (w = 0; w < 2; w = w + 1) begin : gen_word
      tri_rf_64x64 u_even (
          .clk         (clk),
          .write_enable(write_even),
          .write_addr  (write_index),
          .write_data  (write_data[w*WORD_W+:WORD_W]),
          .read_enable (1'b1),
          .read_addr   (even_index),
          .read_data   (even_data[w*WORD_W+:WORD_W])
      );

      tri_rf_64x64 u_odd (
          .clk         (clk),
          .write_enable(write_odd),
          .write_addr  (write_index),
          .write_data  (write_data[w*WORD_W+:WORD_W]),
          .read_enable (1'b1),
          .read_addr   (odd_index),
          .read_data   (odd_data[w*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // ERROR KINDS
  // Two bits per entry stay in flops, read through a register like the
  // macros. Entries carry no reset, since the FIFO count covers only
  // written entries.
  reg [1:0] even_err_reg     [0:HALF-1];
  reg [1:0] odd_err_reg      [0:HALF-1];
  reg [1:0] even_err_out_reg;
  reg [1:0] odd_err_out_reg;
  reg       odd_first_reg;

  always @(posedge clk) begin
    if (write_even) begin
      even_err_reg[write_index] <= write_err;
    end
    if (write_odd) begin
      odd_err_reg[write_index] <= write_err;
    end
    even_err_out_reg <= even_err_reg[even_index];
    odd_err_out_reg  <= odd_err_reg[odd_index];
    odd_first_reg    <= odd_first;
  end

  // ORDER
  assign read_data      = odd_first_reg ? odd_data : even_data;
  assign read_data_next = odd_first_reg ? even_data : odd_data;
  assign read_err       = odd_first_reg ? odd_err_out_reg : even_err_out_reg;
  assign read_err_next  = odd_first_reg ? even_err_out_reg : odd_err_out_reg;

  wire unused_next_low = next_addr[0];

endmodule
