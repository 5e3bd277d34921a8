// Bound assertions for tri_bank_resv: a reservation never survives a write to its word.
`include "tri_defs.vh"

module tri_bank_resv_checker (
    input logic                   clk,
    input logic                   rst_n,
    input logic [`TRI_HART_W-1:0] req_hart,
    input logic [ `TRI_ROW_W-1:0] req_row,
    input logic                   set_valid,
    input logic                   own_clear_valid,
    input logic                   row_clear_valid,
    input logic                   hart_hit
);

  localparam int Harts = `TRI_NUM_HARTS;

  // FORMAL PROPERTIES
  // The same property is proved in dv/formal/bank_resv for two harts.
  // Reference: each hart's LR word, valid until a write to that word or an
  // SC of the hart.
  logic [Harts-1:0] valid_reg;
  logic [`TRI_ROW_W-1:0] row_reg[Harts];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= '0;
    end else begin
      for (int h = 0; h < Harts; h++) begin
        if (set_valid && req_hart == h) begin
          valid_reg[h] <= 1'b1;
          row_reg[h]   <= req_row;
        end else if ((own_clear_valid && req_hart == h) ||
                     (row_clear_valid && row_reg[h] == req_row)) begin
          valid_reg[h] <= 1'b0;
        end
      end
    end
  end

  a_reservation_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      hart_hit == (valid_reg[req_hart] && row_reg[req_hart] == req_row));

endmodule

bind tri_bank_resv tri_bank_resv_checker u_tri_bank_resv_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .req_hart       (req_hart),
    .req_row        (req_row),
    .set_valid      (set_valid),
    .own_clear_valid(own_clear_valid),
    .row_clear_valid(row_clear_valid),
    .hart_hit       (hart_hit)
);
