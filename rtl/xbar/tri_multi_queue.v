// Circular queue that takes several entries per cycle and releases several from its head.
module tri_multi_queue #(
    parameter integer WIDTH  = 8,
    parameter integer DEPTH  = 8,
    parameter integer PTR_W  = 3,
    parameter integer WRITES = 4,
    parameter integer READS  = 1
) (
    input wire clk,
    input wire rst_n,

    input wire [      WRITES-1:0] s_valid,
    input wire [WRITES*WIDTH-1:0] s_data,

    output reg  [      READS-1:0] m_valid,
    output reg  [READS*WIDTH-1:0] m_data,
    input  wire [      READS-1:0] m_pop,    // thermometer, m_pop[i] implies m_pop[i-1]

    output wire [PTR_W:0] count,
    output wire           overflow
);

  // STORAGE
  reg [WIDTH-1:0] entry_reg [0:DEPTH-1];
  reg [PTR_W-1:0] head_reg;
  reg [  PTR_W:0] count_reg;

  assign count = count_reg;

  // READ SIDE
  integer r;
  reg [PTR_W:0] pop_count;

  always @* begin
    pop_count = {(PTR_W + 1) {1'b0}};
    for (r = 0; r < READS; r = r + 1) begin
      m_valid[r] = (count_reg > r[PTR_W:0]);
      m_data[r*WIDTH+:WIDTH] = entry_reg[head_reg+r[PTR_W-1:0]];
      pop_count = pop_count + {{PTR_W{1'b0}}, m_pop[r] & m_valid[r]};
    end
  end

  // WRITE SIDE
  // Arriving entries are packed in port order behind the current tail.
  integer w;
  reg [PTR_W:0] push_count;
  reg [PTR_W-1:0] slot[0:WRITES-1];

  always @* begin
    push_count = {(PTR_W + 1) {1'b0}};
    for (w = 0; w < WRITES; w = w + 1) begin
      slot[w] = head_reg + count_reg[PTR_W-1:0] + push_count[PTR_W-1:0];
      push_count = push_count + {{PTR_W{1'b0}}, s_valid[w]};
    end
  end

  wire [PTR_W+1:0] total = {1'b0, count_reg} + {1'b0, push_count};

  assign overflow = (total > DEPTH[PTR_W+1:0]);

  always @(posedge clk) begin
    for (w = 0; w < WRITES; w = w + 1) begin
      if (s_valid[w]) begin
        entry_reg[slot[w]] <= s_data[w*WIDTH+:WIDTH];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {PTR_W{1'b0}};
      count_reg <= {(PTR_W + 1) {1'b0}};
    end else begin
      head_reg  <= head_reg + pop_count[PTR_W-1:0];
      count_reg <= count_reg + push_count - pop_count;
    end
  end

endmodule
