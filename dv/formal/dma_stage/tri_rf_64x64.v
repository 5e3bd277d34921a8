// Register-file abstraction for the formal DMA stage proof: read data is free.
module tri_rf_64x64 #(
    parameter ADDR_W = 6,
    parameter DATA_W = 64
) (
    input  wire              clk,
    input  wire              write_enable,
    input  wire [ADDR_W-1:0] write_addr,
    input  wire [DATA_W-1:0] write_data,
    input  wire              read_enable,
    input  wire [ADDR_W-1:0] read_addr,
    output wire [DATA_W-1:0] read_data
);

  (* anyseq *) wire [DATA_W-1:0] free_data;

  assign read_data = free_data;

  wire unused = &{1'b0, clk, write_enable, write_addr, write_data, read_enable, read_addr};

endmodule
