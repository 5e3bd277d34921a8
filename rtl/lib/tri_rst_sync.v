// Reset synchronizer giving the internal reset and the port reset of the cluster.
module tri_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_n_sync,  // asserted and released at clock edges
    output wire port_rst_n   // asserted with rst_n, released with rst_n_sync
);

  reg [1:0] stage_reg;
  reg       port_reg;

  // INTERNAL RESET
  // No asynchronous clear here, so that the logic driving the RAM pins sees
  // the reset change only at a clock edge.
  always @(posedge clk) begin
    stage_reg <= {stage_reg[0], rst_n};
  end

  // PORT RESET
  // The only asynchronous clear in the design. The flop samples the first
  // stage like the second one does, and the AND keeps the ports closed
  // whenever the internal reset is asserted, even if the two flops resolve
  // a metastable first stage differently.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_reg <= 1'b0;
    end else begin
      port_reg <= stage_reg[0];
    end
  end

  assign rst_n_sync = stage_reg[1];
  assign port_rst_n = port_reg && stage_reg[1];

endmodule
