// Register link between one tile and the system node: two request stages, one response stage.
`include "tri_defs.vh"

module tri_net_reg_link (
    input wire clk,
    input wire rst_n,

    input  wire                  s_req_valid,
    output wire                  s_req_ready,
    input  wire [`TRI_REQ_W-1:0] s_req,

    output wire                  m_req_valid,
    input  wire                  m_req_ready,
    output wire [`TRI_REQ_W-1:0] m_req,

    input  wire                  s_rsp_valid,
    input  wire [`TRI_RSP_W-1:0] s_rsp,
    output wire                  m_rsp_valid,
    output wire [`TRI_RSP_W-1:0] m_rsp,

    output wire [1:0] occupancy
);

  localparam integer ReqW = `TRI_REQ_W;

  // REQUEST STAGES
  // The first stage always moves unless the output stage is held. The output
  // stage has a skid entry, so ready toward the tile comes from flops and a
  // stream still passes at one request per cycle.
  reg first_valid_reg;
  reg [ReqW-1:0] first_req_reg;
  reg [1:0] out_count_reg;
  reg [ReqW-1:0] out_req_reg[0:1];
  reg ready_reg;

  wire out_pop = m_req_valid & m_req_ready;
  wire accept = s_req_valid & s_req_ready;
  wire first_move = first_valid_reg & ((out_count_reg != 2'd2) | out_pop);
  wire [1:0] out_count_next = out_count_reg + {1'b0, first_move} - {1'b0, out_pop};
  wire first_valid_next = accept | (first_valid_reg & ~first_move);
  wire [2:0] total_next = {1'b0, out_count_next} + {2'b00, first_valid_next};

  always @(posedge clk) begin
    if (!rst_n) begin
      first_valid_reg <= 1'b0;
      out_count_reg <= 2'd0;
      ready_reg <= 1'b1;
    end else begin
      first_valid_reg <= first_valid_next;
      out_count_reg <= out_count_next;
      ready_reg <= (total_next < 3'd3);
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      first_req_reg <= s_req;
    end
    if (out_pop) begin
      out_req_reg[0] <= (out_count_reg == 2'd2) ? out_req_reg[1] : first_req_reg;
    end else if (first_move && (out_count_reg == 2'd0)) begin
      out_req_reg[0] <= first_req_reg;
    end
    if (first_move) begin
      if (out_pop && (out_count_reg == 2'd2)) begin
        out_req_reg[1] <= first_req_reg;
      end else if (!out_pop && (out_count_reg == 2'd1)) begin
        out_req_reg[1] <= first_req_reg;
      end
    end
  end

  assign s_req_ready = ready_reg & rst_n;
  assign m_req_valid = (out_count_reg != 2'd0);
  assign m_req = out_req_reg[0];
  assign occupancy = out_count_reg;

  // RESPONSE STAGE
  reg rsp_valid_reg;
  reg [`TRI_RSP_W-1:0] rsp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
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
