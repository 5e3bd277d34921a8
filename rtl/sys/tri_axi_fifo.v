// Small flop FIFO with a registered ready.
module tri_axi_fifo #(
    parameter WIDTH   = 8,
    parameter DEPTH_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  localparam DEPTH = 1 << DEPTH_W;

  reg  [  WIDTH-1:0] entry_reg      [0:DEPTH-1];
  reg  [DEPTH_W-1:0] write_ptr_reg;
  reg  [DEPTH_W-1:0] write_ptr_next;
  reg  [DEPTH_W-1:0] read_ptr_reg;
  reg  [DEPTH_W-1:0] read_ptr_next;
  reg  [  DEPTH_W:0] count_reg;
  reg  [  DEPTH_W:0] count_next;

  wire               push;
  wire               pop;

  assign s_ready = (count_reg != DEPTH[DEPTH_W:0]);
  assign m_valid = (count_reg != {(DEPTH_W + 1) {1'b0}});
  assign m_data  = entry_reg[read_ptr_reg];

  assign push    = s_valid && s_ready;
  assign pop     = m_valid && m_ready;

  // POINTERS
  always @* begin
    write_ptr_next = write_ptr_reg;
    read_ptr_next  = read_ptr_reg;
    count_next     = count_reg;
    if (push) begin
      write_ptr_next = write_ptr_reg + 1'b1;
    end
    if (pop) begin
      read_ptr_next = read_ptr_reg + 1'b1;
    end
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {DEPTH_W{1'b0}};
      read_ptr_reg  <= {DEPTH_W{1'b0}};
      count_reg     <= {(DEPTH_W + 1) {1'b0}};
    end else begin
      write_ptr_reg <= write_ptr_next;
      read_ptr_reg  <= read_ptr_next;
      count_reg     <= count_next;
    end
  end

  // STORAGE
  always @(posedge clk) begin
    if (push) begin
      entry_reg[write_ptr_reg] <= s_data;
    end
  end

endmodule
