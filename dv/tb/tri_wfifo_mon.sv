// Counts the banks whose write FIFO holds a queued SECDED correction or any entry, bound to
// tri_bank_wfifo.
`include "tri_defs.vh"
module tri_wfifo_mon (
    input logic clk,
    input logic rst_n,
    input logic corr_taken,
    input logic [`TRI_WFIFO_DEPTH-1:0] valid_reg
);
  import tri_tb_pkg::*;

  // A correction counts as pending from its cycle until the FIFO is empty
  bit pending = 0;
  bit busy = 0;

  always @(posedge clk) begin
    if (busy != (valid_reg != 0)) begin
      busy = !busy;
      if (busy) wfifo_busy_banks++;
      else wfifo_busy_banks--;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (pending) corr_pending_banks--;
      pending = 0;
    end else if (corr_taken && !pending) begin
      pending = 1;
      corr_pending_banks++;
      tb_info($sformatf("%m: correction queued"));
    end else if (pending && valid_reg == 0 && !corr_taken) begin
      pending = 0;
      corr_pending_banks--;
      tb_info($sformatf("%m: write FIFO empty after a correction"));
    end
  end
endmodule
