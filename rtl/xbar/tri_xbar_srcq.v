// Two-entry pending buffer of one requester, with the arriving request as a third position.
`include "tri_defs.vh"

module tri_xbar_srcq #(
    parameter integer KEY_W = 7
) (
    input wire clk,
    input wire rst_n,

    input wire                  s_in_valid,
    input wire [`TRI_REQ_W-1:0] s_in_req,
    input wire [     KEY_W-1:0] s_in_key,

    output wire [           2:0] pos_valid,
    output wire [`TRI_REQ_W-1:0] pos_req0,
    output wire [`TRI_REQ_W-1:0] pos_req1,
    output wire [`TRI_REQ_W-1:0] pos_req2,
    output wire [   3*KEY_W-1:0] pos_key,
    output wire [           2:0] pos_eligible,
    output wire [           2:0] pos_follower,
    input  wire [           2:0] pos_grant,

    output wire full,
    output wire overflow
);

  // ENTRIES
  reg [1:0] valid_reg;
  reg [`TRI_REQ_W-1:0] req_reg[0:1];
  reg [KEY_W-1:0] key_reg[0:1];

  assign pos_valid = {s_in_valid, valid_reg};
  assign pos_req0  = req_reg[0];
  assign pos_req1  = req_reg[1];
  assign pos_req2  = s_in_req;
  assign pos_key   = {s_in_key, key_reg[1], key_reg[0]};

  // ORDERING
  // A position waits while an older position holds the same key, so
  // requests with one destination leave in arrival order.
  wire same_01 = valid_reg[0] & valid_reg[1] & (key_reg[0] == key_reg[1]);
  wire same_02 = valid_reg[0] & s_in_valid & (key_reg[0] == s_in_key);
  wire same_12 = valid_reg[1] & s_in_valid & (key_reg[1] == s_in_key);

  assign pos_eligible[0] = valid_reg[0];
  assign pos_eligible[1] = valid_reg[1] & ~same_01;
  assign pos_eligible[2] = s_in_valid & ~same_02 & ~same_12;

  assign pos_follower[0] = same_01 | same_02;
  assign pos_follower[1] = same_12;
  assign pos_follower[2] = 1'b0;

  // COMPACTION
  wire [2:0] keep = pos_valid & ~pos_grant;

  reg [1:0] valid_next;
  reg [`TRI_REQ_W-1:0] req_next[0:1];
  reg [KEY_W-1:0] key_next[0:1];

  always @* begin
    valid_next  = 2'b00;
    req_next[0] = req_reg[0];
    req_next[1] = req_reg[1];
    key_next[0] = key_reg[0];
    key_next[1] = key_reg[1];
    case (keep)
      3'b001: begin
        valid_next = 2'b01;
      end
      3'b010: begin
        valid_next  = 2'b01;
        req_next[0] = req_reg[1];
        key_next[0] = key_reg[1];
      end
      3'b100: begin
        valid_next  = 2'b01;
        req_next[0] = s_in_req;
        key_next[0] = s_in_key;
      end
      3'b011: begin
        valid_next = 2'b11;
      end
      3'b101: begin
        valid_next  = 2'b11;
        req_next[1] = s_in_req;
        key_next[1] = s_in_key;
      end
      3'b110: begin
        valid_next  = 2'b11;
        req_next[0] = req_reg[1];
        key_next[0] = key_reg[1];
        req_next[1] = s_in_req;
        key_next[1] = s_in_key;
      end
      3'b111: begin
        valid_next = 2'b11;
      end
      default: begin
        valid_next = 2'b00;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 2'b00;
    end else begin
      valid_reg <= valid_next;
    end
  end

  always @(posedge clk) begin
    req_reg[0] <= req_next[0];
    req_reg[1] <= req_next[1];
    key_reg[0] <= key_next[0];
    key_reg[1] <= key_next[1];
  end

  assign full = valid_reg[1];
  assign overflow = &keep;

endmodule
