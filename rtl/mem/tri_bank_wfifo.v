// Bank write FIFO of full words with combining, forwarding and oldest-first drain.
`include "tri_defs.vh"

module tri_bank_wfifo (
    input  wire                   clk,
    input  wire                   rst_n,
    // request lookup
    input  wire [ `TRI_ROW_W-1:0] lookup_row,
    output wire                   lookup_hit,
    output wire [`TRI_DATA_W-1:0] lookup_data,
    input  wire                   write_valid,   // combine on a hit, else allocate
    input  wire [`TRI_DATA_W-1:0] write_data,
    input  wire                   take_valid,    // read-modify-write takes the hit entry
    // correction write-back
    input  wire [ `TRI_ROW_W-1:0] check_row,
    output wire                   check_hit,
    input  wire                   corr_valid,
    input  wire [`TRI_DATA_W-1:0] corr_data,
    // drain
    input  wire                   drain_enable,
    output wire                   drain_valid,
    output reg  [ `TRI_ROW_W-1:0] drain_row,
    output reg  [`TRI_DATA_W-1:0] drain_data,
    output wire                   full
);

  localparam DEPTH = `TRI_WFIFO_DEPTH;
  localparam ROW_W = `TRI_ROW_W;
  localparam DATA_W = `TRI_DATA_W;

  reg     [       DEPTH-1:0] valid_reg;
  reg     [       DEPTH-1:0] valid_next;
  reg     [ DEPTH*ROW_W-1:0] row_reg;
  reg     [DEPTH*DATA_W-1:0] data_reg;
  reg     [ DEPTH*DEPTH-1:0] older_reg;  // bit i*DEPTH+j: entry i is older than j
  reg     [ DEPTH*DEPTH-1:0] older_next;

  wire    [       DEPTH-1:0] lookup_match;
  wire    [       DEPTH-1:0] write_match;
  wire    [       DEPTH-1:0] check_match;
  wire    [       DEPTH-1:0] head;
  reg     [       DEPTH-1:0] write_slot;
  reg     [       DEPTH-1:0] corr_slot;
  reg     [      DATA_W-1:0] lookup_mux;
  reg     [             2:0] free_count;
  integer                    i;
  integer                    j;
  integer                    k;

  assign full = &valid_reg;

  // OLDEST ENTRY
  genvar g;
  genvar h;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_entry
      wire [DEPTH-1:0] younger_than_other;
      for (h = 0; h < DEPTH; h = h + 1) begin : g_other
        if (h == g) begin : g_self
          assign younger_than_other[h] = 1'b0;
        end else begin : g_pair
          assign younger_than_other[h] = valid_reg[h] && older_reg[h*DEPTH+g];
        end
      end
      assign head[g] = valid_reg[g] && (younger_than_other == {DEPTH{1'b0}});
      assign lookup_match[g] = valid_reg[g] && (row_reg[g*ROW_W+:ROW_W] == lookup_row);
      assign write_match[g] = lookup_match[g] && !(drain_valid && head[g]);
      assign check_match[g] = valid_reg[g] && (row_reg[g*ROW_W+:ROW_W] == check_row);
    end
  endgenerate

  assign drain_valid = drain_enable && (valid_reg != {DEPTH{1'b0}});
  // Reads and read-modify-writes block the drain, so only a write needs the
  // draining entry masked out. The lookup itself then never waits for the
  // drain decision, which depends on the request's valid.
  assign lookup_hit  = lookup_match != {DEPTH{1'b0}};
  assign check_hit   = check_match != {DEPTH{1'b0}};
  assign lookup_data = lookup_mux;

  // ENTRY SELECTS
  always @(*) begin
    lookup_mux = {DATA_W{1'b0}};
    drain_row  = {ROW_W{1'b0}};
    drain_data = {DATA_W{1'b0}};
    free_count = 3'd0;
    write_slot = {DEPTH{1'b0}};
    corr_slot  = {DEPTH{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      lookup_mux = lookup_mux | ({DATA_W{lookup_match[i]}} & data_reg[i*DATA_W+:DATA_W]);
      drain_row  = drain_row | ({ROW_W{head[i]}} & row_reg[i*ROW_W+:ROW_W]);
      drain_data = drain_data | ({DATA_W{head[i]}} & data_reg[i*DATA_W+:DATA_W]);
      free_count = free_count + {2'b00, !valid_reg[i]};
    end
    for (i = DEPTH - 1; i >= 0; i = i - 1) begin
      if (!valid_reg[i]) begin
        write_slot = {DEPTH{1'b0}};
        write_slot[i] = 1'b1;
      end
    end
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (!valid_reg[i]) begin
        corr_slot = {DEPTH{1'b0}};
        corr_slot[i] = 1'b1;
      end
    end
  end

  wire write_alloc = write_valid && (write_match == {DEPTH{1'b0}});
  wire corr_taken;

  // A correction only uses a slot left free after this cycle's write; the
  // slot freed by a drain in the same cycle is not counted.
  assign corr_taken = corr_valid && (free_count > {2'b00, write_alloc});

  // VALID AND AGE UPDATE
  always @(*) begin
    valid_next = valid_reg;
    older_next = older_reg;
    if (drain_valid) begin
      valid_next = valid_next & ~head;
    end
    if (take_valid) begin
      valid_next = valid_next & ~lookup_match;
    end
    if (write_alloc) begin
      valid_next = valid_next | write_slot;
    end
    if (corr_taken) begin
      valid_next = valid_next | corr_slot;
    end
    for (i = 0; i < DEPTH; i = i + 1) begin
      for (j = 0; j < DEPTH; j = j + 1) begin
        if ((write_alloc && write_slot[i]) || (corr_taken && corr_slot[i])) begin
          older_next[i*DEPTH+j] = write_alloc && write_slot[i] && corr_taken && corr_slot[j];
        end else if ((write_alloc && write_slot[j]) || (corr_taken && corr_slot[j])) begin
          older_next[i*DEPTH+j] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
      older_reg <= {(DEPTH * DEPTH) {1'b0}};
    end else begin
      valid_reg <= valid_next;
      older_reg <= older_next;
    end
  end

  // ENTRY DATA
  always @(posedge clk) begin
    for (k = 0; k < DEPTH; k = k + 1) begin
      if (write_valid && (write_match[k] || (write_alloc && write_slot[k]))) begin
        row_reg[k*ROW_W+:ROW_W]    <= lookup_row;
        data_reg[k*DATA_W+:DATA_W] <= write_data;
      end else if (corr_taken && corr_slot[k]) begin
        row_reg[k*ROW_W+:ROW_W]    <= check_row;
        data_reg[k*DATA_W+:DATA_W] <= corr_data;
      end
    end
  end

endmodule
