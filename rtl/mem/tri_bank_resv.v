// LR/SC reservation table with one entry per hart.
`include "tri_defs.vh"

module tri_bank_resv (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [`TRI_HART_W-1:0] req_hart,
    input  wire [ `TRI_ROW_W-1:0] req_row,
    input  wire                   set_valid,        // LR from req_hart
    input  wire                   own_clear_valid,  // SC from req_hart
    input  wire                   row_clear_valid,  // any write to req_row
    output wire                   hart_hit
);

  localparam HARTS = `TRI_NUM_HARTS;
  localparam ROW_W = `TRI_ROW_W;

  reg  [      HARTS-1:0] valid_reg;
  reg  [      HARTS-1:0] valid_next;
  reg  [HARTS*ROW_W-1:0] row_reg;
  wire [      HARTS-1:0] row_match;

  genvar h;
  generate
    for (h = 0; h < HARTS; h = h + 1) begin : g_match
      assign row_match[h] = row_reg[h*ROW_W+:ROW_W] == req_row;
    end
  endgenerate

  assign hart_hit = valid_reg[req_hart] && row_match[req_hart];

  // ENTRY UPDATE
  integer k;
  always @(*) begin
    valid_next = valid_reg;
    for (k = 0; k < HARTS; k = k + 1) begin
      if (row_clear_valid && row_match[k]) begin
        valid_next[k] = 1'b0;
      end
    end
    if (own_clear_valid) begin
      valid_next[req_hart] = 1'b0;
    end
    if (set_valid) begin
      valid_next[req_hart] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {HARTS{1'b0}};
    end else begin
      valid_reg <= valid_next;
    end
  end

  always @(posedge clk) begin
    if (set_valid) begin
      row_reg[req_hart*ROW_W+:ROW_W] <= req_row;
    end
  end

endmodule
