// Flop vector register file with one write port per unit and independent read ports.
// Every bit column is independent, so a WIDTH below VLEN gives a slice of the same
// file, which is the reduced size at which it is laid out.
`include "tri_vec_defs.vh"

module tri_vec_regfile #(
    parameter integer READS  = 7,
    parameter integer WRITES = 4,
    parameter integer WIDTH  = `TRI_VLEN
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire [       READS*`TRI_VEC_REG_W-1:0] rd_reg,
    output wire [                 READS*WIDTH-1:0] rd_data,
    output wire [                       WIDTH-1:0] v0,
    input  wire [                     WRITES-1:0] wr_valid,
    input  wire [      WRITES*`TRI_VEC_REG_W-1:0] wr_reg,
    input  wire [                WRITES*WIDTH-1:0] wr_data,
    input  wire [                WRITES*WIDTH-1:0] wr_mask,
    output wire [     `TRI_VEC_NUM_REGS*WIDTH-1:0] state
);

  localparam integer NUM_REGS = `TRI_VEC_NUM_REGS;

  reg [WIDTH-1:0] regs_reg[0:NUM_REGS-1];

  genvar r;
  genvar p;

  // WRITE
  // The scoreboard never lets two units write one register in the same cycle.
  generate
    for (r = 0; r < NUM_REGS; r = r + 1) begin : g_reg
      reg [WIDTH-1:0] next;
      integer w;

      always @(*) begin
        next = regs_reg[r];
        for (w = 0; w < WRITES; w = w + 1) begin
          if (wr_valid[w] && (wr_reg[w*`TRI_VEC_REG_W+:`TRI_VEC_REG_W] == r)) begin
            next = (next & ~wr_mask[w*WIDTH+:WIDTH]) | (wr_data[w*WIDTH+:WIDTH] & wr_mask[w*WIDTH+:WIDTH]);
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          regs_reg[r] <= {WIDTH{1'b0}};
        end else begin
          regs_reg[r] <= next;
        end
      end

      assign state[r*WIDTH+:WIDTH] = regs_reg[r];
    end

    // READ
    for (p = 0; p < READS; p = p + 1) begin : g_read
      assign rd_data[p*WIDTH+:WIDTH] = regs_reg[rd_reg[p*`TRI_VEC_REG_W+:`TRI_VEC_REG_W]];
    end
  endgenerate

  assign v0 = regs_reg[0];

endmodule
