// Bound assertions for tri_bank_wfifo: no write lost, duplicated or reordered, and forwarding of the newest data.
`include "tri_defs.vh"

module tri_bank_wfifo_checker (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [                 `TRI_ROW_W-1:0] lookup_row,
    input logic                                   lookup_hit,
    input logic [                `TRI_DATA_W-1:0] lookup_data,
    input logic                                   write_valid,
    input logic [                `TRI_DATA_W-1:0] write_data,
    input logic                                   take_valid,
    input logic [                 `TRI_ROW_W-1:0] check_row,
    input logic                                   check_hit,
    input logic                                   corr_valid,
    input logic [                `TRI_DATA_W-1:0] corr_data,
    input logic                                   drain_enable,
    input logic                                   drain_valid,
    input logic [                 `TRI_ROW_W-1:0] drain_row,
    input logic [                `TRI_DATA_W-1:0] drain_data,
    input logic                                   full,
    input logic                                   write_alloc,
    input logic                                   corr_taken,
    input logic [           `TRI_WFIFO_DEPTH-1:0] valid_reg,
    input logic [`TRI_WFIFO_DEPTH*`TRI_ROW_W-1:0] row_reg
);

  localparam int Depth = `TRI_WFIFO_DEPTH;
  localparam int RowW = `TRI_ROW_W;
  localparam int DataW = `TRI_DATA_W;
  localparam int Rows = `TRI_BANK_ROWS;

  // FORMAL PROPERTIES
  // The same properties are proved in dv/formal/bank_wfifo, where the bank
  // rules below are the assumptions.

  // bank rules
  a_write_full_hits :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && full |-> lookup_hit && !drain_enable);

  a_take_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid |-> lookup_hit && !drain_enable && !write_valid);

  a_corr_free_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_valid |-> !check_hit && !((write_valid || take_valid) && lookup_row == check_row));

  // Reference: the pending value of every word and its allocation stamp. A
  // write allocated in the cycle of a correction is the older entry.
  logic [Rows-1:0] pending_reg;
  logic [DataW-1:0] value_reg[Rows];
  int unsigned stamp_reg[Rows];
  int unsigned clock_reg;
  logic [2:0] used;
  logic drain_oldest;

  wire written = write_valid;
  wire corrected = corr_taken;
  wire write_new = written && (!pending_reg[lookup_row] || (drain_valid && drain_row == lookup_row));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= '0;
      clock_reg   <= 0;
    end else begin
      clock_reg <= clock_reg + 1;
      if (drain_valid) pending_reg[drain_row] <= 1'b0;
      if (take_valid) pending_reg[lookup_row] <= 1'b0;
      if (corrected) begin
        pending_reg[check_row] <= 1'b1;
        value_reg[check_row]   <= corr_data;
        stamp_reg[check_row]   <= 2 * clock_reg + 1;
      end
      if (written) begin
        pending_reg[lookup_row] <= 1'b1;
        value_reg[lookup_row]   <= write_data;
        if (write_new) stamp_reg[lookup_row] <= 2 * clock_reg;
      end
    end
  end

  always_comb begin
    used = '0;
    drain_oldest = 1'b1;
    for (int k = 0; k < Depth; k++) begin
      used = used + 3'(valid_reg[k]);
      if (valid_reg[k] && stamp_reg[row_reg[k*RowW+:RowW]] < stamp_reg[drain_row])
        drain_oldest = 1'b0;
    end
  end

  // a lookup finds exactly the pending value
  a_lookup_hit :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_hit == pending_reg[lookup_row]);

  a_lookup_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_hit |-> lookup_data == value_reg[lookup_row]);

  // a drain writes the newest value of a pending word, oldest word first
  a_drain_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid |-> pending_reg[drain_row] && drain_data == value_reg[drain_row]);

  a_drain_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid |-> drain_oldest);

  // a correction is kept only in a slot still free after this cycle's write
  a_corr_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_taken == (corr_valid && 3'(Depth) - used > 3'(write_alloc)));

  a_full :
  assert property (@(posedge clk) disable iff (!rst_n) full == (used == 3'(Depth)));

endmodule

bind tri_bank_wfifo tri_bank_wfifo_checker u_tri_bank_wfifo_checker (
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
    .row_reg     (row_reg)
);
