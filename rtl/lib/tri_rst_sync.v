// Reset synchronizer: asserts asynchronously and releases after two clock edges.
module tri_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_n_sync
);

  // The only asynchronous reset in the design, so that the cluster leaves
  // reset on a clock edge whatever the timing of the external input.
  reg [1:0] stage_reg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_reg <= 2'b00;
    end else begin
      stage_reg <= {stage_reg[0], 1'b1};
    end
  end

  assign rst_n_sync = stage_reg[1];

endmodule
