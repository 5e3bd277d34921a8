// Integer register file with two read ports and four write ports.
module tri_core_regfile (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 4:0] rs1,
    input  wire [ 4:0] rs2,
    output wire [31:0] rs1_data,
    output wire [31:0] rs2_data,
    input  wire        retire_we,
    input  wire [ 4:0] retire_rd,
    input  wire [31:0] retire_data,
    input  wire [ 1:0] late_we,
    input  wire [ 9:0] late_rd,
    input  wire [63:0] late_data,
    input  wire        vector_we,
    input  wire [ 4:0] vector_rd,
    input  wire [31:0] vector_data
);

  localparam integer NUM_REGS = 32;

  reg [31:0] regs_reg[1:NUM_REGS-1];

  // WRITE PORTS
  // A late load write wins over a retiring write to the same register, because the load is
  // always the younger of the two.
  genvar i;
  generate
    for (i = 1; i < NUM_REGS; i = i + 1) begin : g_reg
      always @(posedge clk) begin
        if (!rst_n) begin
          regs_reg[i] <= 32'd0;
        end else if (late_we[0] && late_rd[4:0] == i) begin
          regs_reg[i] <= late_data[31:0];
        end else if (late_we[1] && late_rd[9:5] == i) begin
          regs_reg[i] <= late_data[63:32];
        end else if (vector_we && vector_rd == i) begin
          regs_reg[i] <= vector_data;
        end else if (retire_we && retire_rd == i) begin
          regs_reg[i] <= retire_data;
        end
      end
    end
  endgenerate

  // READ PORTS
  assign rs1_data = (rs1 == 5'd0) ? 32'd0 : regs_reg[rs1];
  assign rs2_data = (rs2 == 5'd0) ? 32'd0 : regs_reg[rs2];

endmodule
