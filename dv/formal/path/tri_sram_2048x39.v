// Bank RAM abstraction for the formal path proof: read data is free.
module tri_sram_2048x39 (
    input  wire        clk,
    input  wire        ce,
    input  wire        we,
    input  wire [11:0] addr,
    input  wire [38:0] wdata,
    output wire [38:0] rdata
);

  (* anyseq *) wire [38:0] free_data;

  assign rdata = free_data;

  wire unused = &{1'b0, clk, ce, we, addr, wdata};

endmodule
