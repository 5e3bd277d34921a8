// Records the release cycle of every barrier for each participant, bound to tri_sync.
module tri_barrier_mon #(
    parameter int BARRIERS = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] bar_mask_reg[BARRIERS],
    input logic [15:0] bar_gen_reg [BARRIERS]
);
  import tri_tb_pkg::*;

  logic [15:0] mask_q[BARRIERS];
  logic [15:0] generation_q[BARRIERS];

  // A generation step releases the participants of the mask before it
  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < BARRIERS; b++) begin
        if (bar_gen_reg[b] != generation_q[b]) begin
          barrier_releases++;
          for (int h = 0; h < 16; h++) if (mask_q[b][h]) bar_release_cycle[h] = cycle;
        end
      end
    end
    for (int b = 0; b < BARRIERS; b++) begin
      mask_q[b] = bar_mask_reg[b];
      generation_q[b] = bar_gen_reg[b];
    end
  end
endmodule
