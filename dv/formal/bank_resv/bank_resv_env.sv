// Formal environment of tri_bank_resv: a reservation never survives a write to its word.
`include "tri_defs.vh"

module bank_resv_env (
    input logic                   clk,
    input logic                   rst_n,
    input logic [`TRI_HART_W-1:0] req_hart,
    input logic [ `TRI_ROW_W-1:0] req_row,
    input logic                   set_valid,
    input logic                   own_clear_valid,
    input logic                   row_clear_valid
);

  logic hart_hit;

  tri_bank_resv u_resv (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_hart       (req_hart),
      .req_row        (req_row),
      .set_valid      (set_valid),
      .own_clear_valid(own_clear_valid),
      .row_clear_valid(row_clear_valid),
      .hart_hit       (hart_hit)
  );

  // RESET FIRST
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb begin
    if (init_reg) assume (!rst_n);
  end

  // TWO HARTS ON ONE WORD
  // The watched hart holds the reservation, and every request comes from it
  // or from the second hart. Row clears stand for writes from any source.
  (* anyconst *) logic [`TRI_HART_W-1:0] watched;
  (* anyconst *) logic [`TRI_HART_W-1:0] second;
  (* anyconst *) logic [ `TRI_ROW_W-1:0] word;

  always_comb begin
    assume (watched != second);
    assume (req_hart == watched || req_hart == second);
  end

  // REFERENCE
  // The LR of the watched hart on the word, with no write to the word and no
  // SC of the hart since.
  logic valid_reg;
  wire  own = req_hart == watched;
  wire  on_word = req_row == word;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_reg <= 1'b0;
    else if (set_valid && own) valid_reg <= on_word;
    else if ((own_clear_valid && own) || (row_clear_valid && on_word)) valid_reg <= 1'b0;
  end

  always_comb begin
    if (!init_reg && rst_n && own && on_word) assert (hart_hit == valid_reg);
  end

endmodule
