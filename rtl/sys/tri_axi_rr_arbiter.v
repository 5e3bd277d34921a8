// Round-robin arbiter that moves its priority past each taken grant.
module tri_axi_rr_arbiter #(
    parameter NUM     = 2,
    parameter INDEX_W = 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [    NUM-1:0] request,
    input  wire               advance,      // the grant was taken this cycle
    output wire [    NUM-1:0] grant,
    output reg  [INDEX_W-1:0] grant_index,
    output wire               grant_valid
);

  reg     [NUM-1:0] mask_reg;  // requests above the last winner
  wire    [NUM-1:0] mask_next;
  wire    [NUM-1:0] masked;
  wire    [NUM-1:0] masked_first;
  wire    [NUM-1:0] plain_first;

  integer           i;

  assign masked       = request & mask_reg;
  assign masked_first = masked & (~masked + 1'b1);
  assign plain_first  = request & (~request + 1'b1);
  assign grant        = (masked != {NUM{1'b0}}) ? masked_first : plain_first;
  assign grant_valid  = (request != {NUM{1'b0}});

  // GRANT INDEX
  always @* begin
    grant_index = {INDEX_W{1'b0}};
    for (i = 0; i < NUM; i = i + 1) begin
      if (grant[i]) begin
        grant_index = grant_index | i[INDEX_W-1:0];
      end
    end
  end

  // PRIORITY
  assign mask_next = ~((grant << 1) - 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {NUM{1'b1}};
    end else if (advance && grant_valid) begin
      mask_reg <= mask_next;
    end
  end

endmodule
