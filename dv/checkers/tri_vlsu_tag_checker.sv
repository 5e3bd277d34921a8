// Bound assertions for tri_vlsu_rsp: a tag is never given out again while it is in use.
`include "tri_defs.vh"

module tri_vlsu_tag_checker (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      alloc_valid,
    input logic                                      alloc_ready,
    input logic [               `TRI_VLSU_TAG_W-1:0] alloc_tag,
    input logic [           `TRI_VLSU_RSP_LANES-1:0] s_mem_rsp_valid,
    input logic [`TRI_VLSU_RSP_LANES*`TRI_RSP_W-1:0] s_mem_rsp,
    input logic                                      free_valid,
    input logic [               `TRI_VLSU_TAG_W-1:0] free_tag
);

  localparam int Tags = 1 << `TRI_VLSU_TAG_W;
  localparam int Lanes = `TRI_VLSU_RSP_LANES;
  localparam int RspW = `TRI_RSP_W;
  localparam int TagW = `TRI_VLSU_TAG_W;

  // FORMAL PROPERTIES
  // The same properties are proved in dv/formal/vlsu_tags. A tag is in use
  // from its allocation until it is freed, and waits from its allocation
  // until its response.
  logic [Tags-1:0] in_use_reg;
  logic [Tags-1:0] waiting_reg;
  logic [Tags-1:0] answer;
  logic [Tags-1:0] given;
  logic [Tags-1:0] freed;

  always_comb begin
    answer = '0;
    for (int l = 0; l < Lanes; l++)
    if (s_mem_rsp_valid[l]) answer[s_mem_rsp[l*RspW+`TRI_RSP_TAG_LSB+:TagW]] = 1'b1;
    given = (alloc_valid && alloc_ready) ? (Tags'(1) << alloc_tag) : '0;
    freed = free_valid ? (Tags'(1) << free_tag) : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use_reg  <= '0;
      waiting_reg <= '0;
    end else begin
      in_use_reg  <= (in_use_reg & ~freed) | given;
      waiting_reg <= (waiting_reg & ~answer) | given;
    end
  end

  a_tag_not_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && alloc_ready |-> !in_use_reg[alloc_tag]);

  a_free_after_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> in_use_reg[free_tag] && !waiting_reg[free_tag]);

endmodule

bind tri_vlsu_rsp tri_vlsu_tag_checker u_tri_vlsu_tag_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .alloc_valid    (alloc_valid),
    .alloc_ready    (alloc_ready),
    .alloc_tag      (alloc_tag),
    .s_mem_rsp_valid(s_mem_rsp_valid),
    .s_mem_rsp      (s_mem_rsp),
    .free_valid     (retire),
    .free_tag       (head_ptr_reg)
);
