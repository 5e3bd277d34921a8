// Vector ALU on one 128-bit register, as sixteen, eight or four elements.
`include "tri_vec_defs.vh"

module tri_vec_alu_simd (
    input  wire [    `TRI_SEW_W-1:0] width,
    input  wire [`TRI_VALU_OP_W-1:0] op,
    input  wire [               127:0] a,
    input  wire [               127:0] b,
    input  wire [                15:0] mbit,
    output reg  [               127:0] result,
    output reg  [                15:0] flag
);

  localparam integer N8 = 16;
  localparam integer N16 = 8;
  localparam integer N32 = 4;

  wire [127:0] result8;
  wire [127:0] result16;
  wire [127:0] result32;
  wire [ N8-1:0] flag8;
  wire [N16-1:0] flag16;
  wire [N32-1:0] flag32;

  genvar i;

  // ELEMENTS
  generate
    for (i = 0; i < N8; i = i + 1) begin : g_e8
      tri_vec_alu_elem #(
          .W(8)
      ) u_elem (
          .op    (op),
          .a     (a[i*8+:8]),
          .b     (b[i*8+:8]),
          .mbit  (mbit[i]),
          .result(result8[i*8+:8]),
          .flag  (flag8[i])
      );
    end
    for (i = 0; i < N16; i = i + 1) begin : g_e16
      tri_vec_alu_elem #(
          .W(16)
      ) u_elem (
          .op    (op),
          .a     (a[i*16+:16]),
          .b     (b[i*16+:16]),
          .mbit  (mbit[i]),
          .result(result16[i*16+:16]),
          .flag  (flag16[i])
      );
    end
    for (i = 0; i < N32; i = i + 1) begin : g_e32
      tri_vec_alu_elem #(
          .W(32)
      ) u_elem (
          .op    (op),
          .a     (a[i*32+:32]),
          .b     (b[i*32+:32]),
          .mbit  (mbit[i]),
          .result(result32[i*32+:32]),
          .flag  (flag32[i])
      );
    end
  endgenerate

  // WIDTH SELECT
  always @(*) begin
    case (width)
      `TRI_SEW_8: begin
        result = result8;
        flag   = flag8;
      end
      `TRI_SEW_16: begin
        result = result16;
        flag   = {8'd0, flag16};
      end
      default: begin
        result = result32;
        flag   = {12'd0, flag32};
      end
    endcase
  end

endmodule
