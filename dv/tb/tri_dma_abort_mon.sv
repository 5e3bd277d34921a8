// Records when each DMA channel's ABORT write is performed, bound to tri_dma.
module tri_dma_abort_mon (
    input logic clk,
    input logic rst_n,
    input logic s_reg_valid,
    input logic s_reg_write,
    input logic [3:0] s_reg_be,
    input logic [9:0] s_reg_addr,
    input logic [31:0] s_reg_wdata
);
  import tri_tb_pkg::*;

  localparam logic [9:0] CTRL0 = 10'd1;
  localparam logic [9:0] CTRL1 = 10'd17;

  always @(posedge clk) begin
    if (rst_n && s_reg_valid && s_reg_write && s_reg_be[0] && s_reg_wdata[1]
        && (s_reg_addr == CTRL0 || s_reg_addr == CTRL1)) begin
      int c;
      c = (s_reg_addr == CTRL1) ? 1 : 0;
      dma_abort_cycle[c] = cycle;
      dma_abort_corr_banks[c] = corr_pending_banks;
    end
  end
endmodule
