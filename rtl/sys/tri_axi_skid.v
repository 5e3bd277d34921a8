// Register slice with a skid entry, so both directions leave flops.
module tri_axi_skid #(
    parameter WIDTH = 8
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

  reg              main_valid_reg;
  reg              main_valid_next;
  reg  [WIDTH-1:0] main_data_reg;
  reg              skid_valid_reg;
  reg              skid_valid_next;
  reg  [WIDTH-1:0] skid_data_reg;

  wire             accept;
  wire             drain;

  assign s_ready = !skid_valid_reg;
  assign m_valid = main_valid_reg;
  assign m_data  = main_data_reg;

  assign accept  = s_valid && !skid_valid_reg;
  assign drain   = !main_valid_reg || m_ready;

  // CONTROL
  always @* begin
    main_valid_next = main_valid_reg;
    skid_valid_next = skid_valid_reg;
    if (drain) begin
      main_valid_next = skid_valid_reg || accept;
      skid_valid_next = 1'b0;
    end else if (accept) begin
      skid_valid_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      main_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else begin
      main_valid_reg <= main_valid_next;
      skid_valid_reg <= skid_valid_next;
    end
  end

  // DATA
  always @(posedge clk) begin
    if (drain) begin
      if (skid_valid_reg) begin
        main_data_reg <= skid_data_reg;
      end else if (accept) begin
        main_data_reg <= s_data;
      end
    end else if (accept) begin
      skid_data_reg <= s_data;
    end
  end

endmodule
