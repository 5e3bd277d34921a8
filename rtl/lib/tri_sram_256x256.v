// Single-port 256 x 256 RAM of the instruction cache data array.
module tri_sram_256x256 #(
    parameter ADDR_W = 8,   // fixed by the macro
    parameter DATA_W = 256  // fixed by the macro
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [DATA_W-1:0] wd_in,
    output wire [DATA_W-1:0] rd_out
);

  fakeram7_256x256 u_macro (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
