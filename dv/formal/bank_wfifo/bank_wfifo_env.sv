// Formal environment of tri_bank_wfifo: no write lost, duplicated or reordered, and forwarding of the newest data.
`include "tri_defs.vh"

module bank_wfifo_env (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic [                       `TRI_ROW_W-1:0] lookup_row,
    input logic                                         lookup_hit,
    input logic [                      `TRI_DATA_W-1:0] lookup_data,
    input logic                                         write_valid,
    input logic [                      `TRI_DATA_W-1:0] write_data,
    input logic                                         take_valid,
    input logic [                       `TRI_ROW_W-1:0] check_row,
    input logic                                         check_hit,
    input logic                                         corr_valid,
    input logic [                      `TRI_DATA_W-1:0] corr_data,
    input logic                                         drain_enable,
    input logic                                         drain_valid,
    input logic [                       `TRI_ROW_W-1:0] drain_row,
    input logic [                      `TRI_DATA_W-1:0] drain_data,
    input logic                                         full,
    input logic                                         write_alloc,
    input logic                                         corr_taken,
    input logic [                 `TRI_WFIFO_DEPTH-1:0] valid_reg,
    input logic [      `TRI_WFIFO_DEPTH*`TRI_ROW_W-1:0] row_reg,
    input logic [     `TRI_WFIFO_DEPTH*`TRI_DATA_W-1:0] data_reg,
    input logic [`TRI_WFIFO_DEPTH*`TRI_WFIFO_DEPTH-1:0] older_reg
);

  localparam int Depth = `TRI_WFIFO_DEPTH;
  localparam int RowW = `TRI_ROW_W;
  localparam int DataW = `TRI_DATA_W;

  // RESET FIRST
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb begin
    if (init_reg) assume (!rst_n);
  end

  // BANK RULES
  // tri_bank writes the FIFO only on a hit while it is full and stops the
  // drain then, takes only a hit entry and never drains in that cycle, and
  // offers a correction only for a word without an entry that is not being
  // written or taken in the same cycle.
  always_comb begin
    if (write_valid && full) assume (lookup_hit && !drain_enable);
    if (take_valid) assume (lookup_hit && !drain_enable && !write_valid);
    if (corr_valid)
      assume (!check_hit && !((write_valid || take_valid) && lookup_row == check_row));
  end

  // REFERENCE FOR TWO WATCHED WORDS
  // Each word has at most one pending value, the newest one written or
  // corrected, until it drains or is taken. first_older tells whether the
  // first word's entry was allocated before the second's.
  // Free choices (choice_in is undriven, so free), sampled in the first cycle and held
  wire  [2*RowW-1:0] choice_in;
  logic [2*RowW-1:0] choice;

  always_ff @(posedge clk) begin
    if (init_reg) choice <= choice_in;
  end

  wire [RowW-1:0] word[2];

  assign word[0] = choice[RowW-1:0];
  assign word[1] = choice[2*RowW-1:RowW];

  logic [      1:0] pending_reg;
  logic [DataW-1:0] value_reg       [2];
  logic             first_older_reg;

  logic [1:0] written, corrected, drained, taken, alloc;

  for (genvar w = 0; w < 2; w++) begin : g_word
    assign written[w] = write_valid && lookup_row == word[w];
    assign corrected[w] = corr_taken && check_row == word[w];
    assign drained[w] = drain_valid && drain_row == word[w];
    assign taken[w] = take_valid && lookup_row == word[w];
    assign alloc[w] = (written[w] && (!pending_reg[w] || drained[w])) || corrected[w];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending_reg[w] <= 1'b0;
      end else if (written[w]) begin
        pending_reg[w] <= 1'b1;
        value_reg[w]   <= write_data;
      end else if (corrected[w]) begin
        pending_reg[w] <= 1'b1;
        value_reg[w]   <= corr_data;
      end else if (drained[w] || taken[w]) begin
        pending_reg[w] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc[0] && !alloc[1]) first_older_reg <= 1'b0;
    else if (alloc[1] && !alloc[0]) first_older_reg <= 1'b1;
    else if (alloc[0] && alloc[1]) first_older_reg <= written[0];
  end

  // ENTRY BOOKKEEPING
  logic [Depth-1:0] on_word[2];
  logic [2:0] used;

  always_comb begin
    used = '0;
    for (int k = 0; k < Depth; k++) begin
      on_word[0][k] = valid_reg[k] && row_reg[k*RowW+:RowW] == word[0];
      on_word[1][k] = valid_reg[k] && row_reg[k*RowW+:RowW] == word[1];
      used = used + 3'(valid_reg[k]);
    end
  end

  // PROPERTIES
  always_comb begin
    if (!init_reg && rst_n) begin
      for (int w = 0; w < 2; w++) begin
        // a lookup finds exactly the pending value
        if (lookup_row == word[w]) assert (lookup_hit == pending_reg[w]);
        if (lookup_row == word[w] && pending_reg[w]) assert (lookup_data == value_reg[w]);
        // a drain writes the newest value of a pending word
        if (drained[w]) assert (pending_reg[w] && drain_data == value_reg[w]);
        // at most one entry per word, holding its pending value
        assert ((on_word[w] & (on_word[w] - 1'b1)) == '0);
        assert ((on_word[w] != '0) == pending_reg[w]);
        for (int k = 0; k < Depth; k++)
        if (on_word[w][k]) assert (data_reg[k*DataW+:DataW] == value_reg[w]);
      end
      // the older of two pending words drains first
      if (word[0] != word[1] && pending_reg[0] && pending_reg[1]) begin
        if (drained[0]) assert (first_older_reg);
        if (drained[1]) assert (!first_older_reg);
      end
      for (int i = 0; i < Depth; i++)
      for (int j = 0; j < Depth; j++)
      if (word[0] != word[1] && on_word[0][i] && on_word[1][j])
        assert (older_reg[i*Depth+j] == first_older_reg);
      // a correction is kept only in a slot still free after this cycle's write
      assert (corr_taken == (corr_valid && 3'(Depth) - used > 3'(write_alloc)));
      assert (full == (used == 3'(Depth)));
      // entry age is a strict order on the valid entries
      for (int i = 0; i < Depth; i++)
      for (int j = 0; j < Depth; j++)
      if (i != j && valid_reg[i] && valid_reg[j])
        assert (older_reg[i*Depth+j] != older_reg[j*Depth+i]);
      for (int i = 0; i < Depth; i++)
      for (int j = 0; j < Depth; j++)
      for (int k = 0; k < Depth; k++)
      if (valid_reg[i] && valid_reg[j] && valid_reg[k] && older_reg[i*Depth+j] &&
                older_reg[j*Depth+k])
        assert (older_reg[i*Depth+k]);
    end
  end

endmodule

bind tri_bank_wfifo bank_wfifo_env u_env (
    .clk         (clk),
    .rst_n       (rst_n),
    .lookup_row  (lookup_row),
    .lookup_hit  (lookup_hit),
    .lookup_data (lookup_data),
    .write_valid (write_valid),
    .write_data  (write_data),
    .take_valid  (take_valid),
    .check_row   (check_row),
    .check_hit   (check_hit),
    .corr_valid  (corr_valid),
    .corr_data   (corr_data),
    .drain_enable(drain_enable),
    .drain_valid (drain_valid),
    .drain_row   (drain_row),
    .drain_data  (drain_data),
    .full        (full),
    .write_alloc (write_alloc),
    .corr_taken  (corr_taken),
    .valid_reg   (valid_reg),
    .row_reg     (row_reg),
    .data_reg    (data_reg),
    .older_reg   (older_reg)
);
