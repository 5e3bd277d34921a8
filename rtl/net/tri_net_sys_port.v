// System node paths of one tile: quad request lanes, bank credits and bank responses.
`include "tri_defs.vh"

module tri_net_sys_port (
    input wire clk,
    input wire rst_n,

    // QUAD LANES FROM THE SYSTEM NODE
    input  wire [           `TRI_LINK_LANES-1:0] s_quad_valid,
    input  wire [`TRI_LINK_LANES*`TRI_REQ_W-1:0] s_quad,
    output wire [           `TRI_LINK_LANES-1:0] m_quad_valid,
    output wire [`TRI_LINK_LANES*`TRI_REQ_W-1:0] m_quad,

    // BANK CREDITS
    input  wire [`TRI_BANKS_PER_TILE-1:0] s_credit,
    output wire [`TRI_BANKS_PER_TILE-1:0] m_credit,

    // BANK RESPONSES FOR THE SYSTEM NODE
    input  wire [           `TRI_BANKS_PER_TILE-1:0] s_rsp_valid,
    input  wire [`TRI_BANKS_PER_TILE*`TRI_RSP_W-1:0] s_rsp,
    output wire [           `TRI_BANKS_PER_TILE-1:0] m_rsp_valid,
    output wire [`TRI_BANKS_PER_TILE*`TRI_RSP_W-1:0] m_rsp
);

  localparam integer Lanes = `TRI_LINK_LANES;
  localparam integer Banks = `TRI_BANKS_PER_TILE;
  localparam integer ReqW = `TRI_REQ_W;
  localparam integer RspW = `TRI_RSP_W;

  // QUAD REQUESTS
  reg [Lanes-1:0] quad_first_valid_reg;
  reg [Lanes*ReqW-1:0] quad_first_reg;
  reg [Lanes-1:0] quad_second_valid_reg;
  reg [Lanes*ReqW-1:0] quad_second_reg;
  reg [Banks-1:0] credit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      quad_first_valid_reg <= {Lanes{1'b0}};
      quad_second_valid_reg <= {Lanes{1'b0}};
      credit_reg <= {Banks{1'b0}};
    end else begin
      quad_first_valid_reg <= s_quad_valid;
      quad_second_valid_reg <= quad_first_valid_reg;
      credit_reg <= s_credit;
    end
  end

  always @(posedge clk) begin
    quad_first_reg  <= s_quad;
    quad_second_reg <= quad_first_reg;
  end

  assign m_quad_valid = quad_second_valid_reg;
  assign m_quad = quad_second_reg;
  assign m_credit = credit_reg;

  // RESPONSES
  reg [Banks-1:0] rsp_valid_reg;
  reg [Banks*RspW-1:0] rsp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= {Banks{1'b0}};
    end else begin
      rsp_valid_reg <= s_rsp_valid;
    end
  end

  always @(posedge clk) begin
    rsp_reg <= s_rsp;
  end

  assign m_rsp_valid = rsp_valid_reg;
  assign m_rsp = rsp_reg;

endmodule
