// Register value after each write of the vector register file, read by the bound write monitor.
`include "tri_vec_defs.vh"

module tri_vec_trace #(
    parameter integer WRITES = 4
) (
    input  wire [`TRI_VEC_NUM_REGS*`TRI_VLEN-1:0] regs,
    input  wire [  WRITES*`TRI_VEC_REG_W-1:0] wr_reg,
    input  wire [      WRITES*`TRI_VLEN-1:0] wr_data,
    input  wire [      WRITES*`TRI_VLEN-1:0] wr_mask,
    output reg  [      WRITES*`TRI_VLEN-1:0] wr_value
);

  localparam integer RW = `TRI_VEC_REG_W;
  localparam integer VLEN = `TRI_VLEN;

  integer i;

  always @(*) begin
    for (i = 0; i < WRITES; i = i + 1) begin
      wr_value[i*VLEN+:VLEN] = (regs[wr_reg[i*RW+:RW]*VLEN+:VLEN] & ~wr_mask[i*VLEN+:VLEN]) |
          (wr_data[i*VLEN+:VLEN] & wr_mask[i*VLEN+:VLEN]);
    end
  end

endmodule
