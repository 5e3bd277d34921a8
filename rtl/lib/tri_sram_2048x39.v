// Single-port 4096 x 39 bank RAM built from two fakeram7_2048x39 macros.
module tri_sram_2048x39 (
    input  wire        clk,
    input  wire        ce,
    input  wire        we,
    input  wire [11:0] addr,
    input  wire [38:0] wdata,
    output wire [38:0] rdata
);

  localparam MACRO_ADDR_W = 11;
  localparam WORD_W = 39;

  wire [WORD_W-1:0] low_rdata;
  wire [WORD_W-1:0] high_rdata;
  wire              upper = addr[MACRO_ADDR_W];
  reg               upper_reg;  // macro that answers the last read

  always @(posedge clk) begin
    if (ce && !we) begin
      upper_reg <= upper;
    end
  end

  fakeram7_2048x39 u_low (
      .clk    (clk),
      .ce_in  (ce && !upper),
      .we_in  (we),
      .addr_in(addr[MACRO_ADDR_W-1:0]),
      .wd_in  (wdata),
      .rd_out (low_rdata)
  );

  fakeram7_2048x39 u_high (
      .clk    (clk),
      .ce_in  (ce && upper),
      .we_in  (we),
      .addr_in(addr[MACRO_ADDR_W-1:0]),
      .wd_in  (wdata),
      .rd_out (high_rdata)
  );

  assign rdata = upper_reg ? high_rdata : low_rdata;

endmodule
