// Measures how long the bulk heads of a bank arbiter wait for a grant, bound to tri_xbar_bank_arb.
module tri_bulk_wait_mon #(
    parameter int NUM_BULK  = 8,
    parameter int NODE_HEAD = 3
) (
    input logic                clk,
    input logic                rst_n,
    input logic                bank_ready,
    input logic [NUM_BULK-1:0] bulk_valid,
    input logic [NUM_BULK-1:0] bulk_grant
);
  import tri_tb_pkg::*;

  // Ready cycles from the cycle each head became valid, or was last granted,
  // to the cycle before its grant, as the latency bound counts them
  int waited[NUM_BULK];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BULK; b++) waited[b] = 0;
    end else begin
      bit lower_waiting;
      lower_waiting = 0;
      for (int b = 0; b < NUM_BULK; b++)
      if (b != NODE_HEAD && bulk_valid[b] && !bulk_grant[b]) lower_waiting = 1;
      if (bulk_grant[NODE_HEAD] && lower_waiting) bulk_node_over_lower++;

      for (int b = 0; b < NUM_BULK; b++) begin
        if (!bulk_valid[b]) begin
          waited[b] = 0;
        end else if (bulk_grant[b]) begin
          if (b == NODE_HEAD) begin
            if (waited[b] > bulk_node_wait_max) bulk_node_wait_max = waited[b];
          end else if (waited[b] > bulk_lower_wait_max) begin
            bulk_lower_wait_max = waited[b];
          end
          waited[b] = 0;
        end else if (bank_ready) begin
          waited[b]++;
        end
      end
    end
  end
endmodule
