// Formal environment of tri_bank_resv: a reservation never survives a write to its word.
`include "tri_defs.vh"

module bank_resv_env (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [              `TRI_HART_W-1:0] req_hart,
    input logic [               `TRI_ROW_W-1:0] req_row,
    input logic                                 set_valid,
    input logic                                 own_clear_valid,
    input logic                                 row_clear_valid,
    input logic                                 hart_hit,
    input logic [           `TRI_NUM_HARTS-1:0] entry_valid,
    input logic [`TRI_NUM_HARTS*`TRI_ROW_W-1:0] entry_row
);

  localparam int HartW = `TRI_HART_W;
  localparam int RowW = `TRI_ROW_W;

  // RESET FIRST
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb begin
    if (init_reg) assume (!rst_n);
  end

  // TWO HARTS ON ONE WORD
  // The watched hart holds the reservation, and every request comes from it
  // or from the second hart. Row clears stand for writes from any source.
  // The choices are sampled in the first cycle and held.
  wire  [2*HartW+RowW-1:0] choice_in;
  logic [2*HartW+RowW-1:0] choice;

  always_ff @(posedge clk) begin
    if (init_reg) choice <= choice_in;
  end

  logic [HartW-1:0] watched;
  logic [HartW-1:0] second;
  logic [ RowW-1:0] word;

  assign {watched, second, word} = choice;

  always_comb begin
    if (!init_reg) assume (watched != second && (req_hart == watched || req_hart == second));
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

  // PROPERTIES
  always_comb begin
    if (!init_reg && rst_n && own && on_word) assert (hart_hit == valid_reg);
  end

  // INDUCTION INVARIANT
  always_comb begin
    if (!init_reg && rst_n)
      assert (valid_reg == (entry_valid[watched] && entry_row[watched*RowW+:RowW] == word));
  end

endmodule

bind tri_bank_resv bank_resv_env u_bank_resv_env (
    .clk            (clk),
    .rst_n          (rst_n),
    .req_hart       (req_hart),
    .req_row        (req_row),
    .set_valid      (set_valid),
    .own_clear_valid(own_clear_valid),
    .row_clear_valid(row_clear_valid),
    .hart_hit       (hart_hit),
    .entry_valid    (valid_reg),
    .entry_row      (row_reg)
);
