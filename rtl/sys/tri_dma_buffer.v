// DMA staging entries: even and odd beats in register-file macros, two consecutive entries read per cycle.
module tri_dma_buffer #(
    parameter ADDR_W = 7  // 128 entries, two halves of 64 fixed by the macros
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              clear_err,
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

  // ERROR KIND
  // The realigner stops at the first failed beat in transfer order and
  // never uses a beat after it, so only the first failed entry is kept.
  reg              err_valid_reg;
  reg [ADDR_W-1:0] err_index_reg;
  reg [       1:0] err_kind_reg;
  reg [ADDR_W-1:0] read_addr_reg;
  reg              odd_first_reg;

  always @(posedge clk) begin
    if (!rst_n || clear_err) begin
      err_valid_reg <= 1'b0;
      err_index_reg <= {ADDR_W{1'b0}};
      err_kind_reg  <= 2'd0;
    end else if (write_enable && (write_err != 2'd0) && !err_valid_reg) begin
      err_valid_reg <= 1'b1;
      err_index_reg <= write_addr;
      err_kind_reg  <= write_err;
    end
  end

  always @(posedge clk) begin
    read_addr_reg <= read_addr;
    odd_first_reg <= odd_first;
  end

  wire [ADDR_W-1:0] read_next_reg = read_addr_reg + {{(ADDR_W - 1) {1'b0}}, 1'b1};

  // ORDER
  assign read_data      = odd_first_reg ? odd_data : even_data;
  assign read_data_next = odd_first_reg ? even_data : odd_data;
  assign read_err       = (err_valid_reg && (err_index_reg == read_addr_reg)) ? err_kind_reg : 2'd0;
  assign read_err_next  = (err_valid_reg && (err_index_reg == read_next_reg)) ? err_kind_reg : 2'd0;

  wire unused_next_low = next_addr[0];

endmodule
