// Two-port 64 x 64 register file (one read, one write port) on the platform macro.
module tri_rf_64x64 #(
    parameter ADDR_W = 6,  // fixed by the macro
    parameter DATA_W = 64  // fixed by the macro
) (
    input  wire              clk,
    input  wire              write_enable,
    input  wire [ADDR_W-1:0] write_addr,
    input  wire [DATA_W-1:0] write_data,
    input  wire              read_enable,
    input  wire [ADDR_W-1:0] read_addr,
    output wire [DATA_W-1:0] read_data      // registered, entry of the last enabled read
);

  fakeregfile_64x64 u_macro (
      .rclk     (clk),
      .wclk     (clk),
      .ren_in   (read_enable),
      .wen_in   (write_enable),
      .raddr_in (read_addr),
      .waddr_in (write_addr),
      .wdata_in (write_data),
      .wmask_in ({DATA_W{1'b1}}),
      .rdata_out(read_data)
  );

endmodule
