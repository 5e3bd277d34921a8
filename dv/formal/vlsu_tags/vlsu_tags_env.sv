// Formal environment of tri_vlsu_rsp: a tag is never given out again while it is in use.
`include "tri_defs.vh"

module vlsu_tags_env (
    input logic                                                           clk,
    input logic                                                           rst_n,
    input logic                                                           alloc_valid,
    input logic                                                           alloc_ready,
    input logic [                                    `TRI_VLSU_TAG_W-1:0] alloc_tag,
    input logic [                                `TRI_VLSU_RSP_LANES-1:0] s_mem_rsp_valid,
    input logic [                     `TRI_VLSU_RSP_LANES*`TRI_RSP_W-1:0] s_mem_rsp,
    input logic                                                           free_valid,
    input logic [                                    `TRI_VLSU_TAG_W-1:0] free_tag,
    // bookkeeping used by the induction invariants
    input logic [                                      `TRI_VLSU_TAG_W:0] count_reg,
    input logic [                                    `TRI_VLSU_TAG_W-1:0] head_ptr_reg,
    input logic [                                    `TRI_VLSU_TAG_W-1:0] alloc_ptr_reg,
    input logic [                               (1<<`TRI_VLSU_TAG_W)-1:0] done,
    input logic [                                `TRI_VLSU_RSP_LANES-1:0] lane_valid_reg,
    input logic [`TRI_VLSU_RSP_LANES*(1+`TRI_DATA_W+`TRI_VLSU_TAG_W)-1:0] lane_payload_reg
);

  localparam int Tags = 1 << `TRI_VLSU_TAG_W;
  localparam int Lanes = `TRI_VLSU_RSP_LANES;
  localparam int RspW = `TRI_RSP_W;
  localparam int TagW = `TRI_VLSU_TAG_W;
  localparam int LaneW = 1 + `TRI_DATA_W + TagW;

  // RESET FIRST
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb begin
    if (init_reg) assume (!rst_n);
  end

  // REFERENCE
  // in_use: given out and not yet freed; waiting: given out and not yet
  // answered.
  logic [Tags-1:0] in_use_reg;
  logic [Tags-1:0] waiting_reg;
  logic [Tags-1:0] answer;
  logic [Tags-1:0] answer_twice;
  logic [Tags-1:0] given;
  logic [Tags-1:0] freed;

  always_comb begin
    answer = '0;
    answer_twice = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (s_mem_rsp_valid[l]) begin
        answer_twice[s_mem_rsp[l*RspW+`TRI_RSP_TAG_LSB+:TagW]] =
            answer_twice[s_mem_rsp[l*RspW+`TRI_RSP_TAG_LSB+:TagW]] |
            answer[s_mem_rsp[l*RspW+`TRI_RSP_TAG_LSB+:TagW]];
        answer[s_mem_rsp[l*RspW+`TRI_RSP_TAG_LSB+:TagW]] = 1'b1;
      end
    end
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

  // UNIT RULES
  // The sequencer allocates only when ready, and the crossbar answers only
  // requests in flight, once each.
  always_comb begin
    if (rst_n) begin
      if (alloc_valid) assume (alloc_ready);
      assume ((answer & ~waiting_reg) == '0);
      assume (answer_twice == '0);
    end
  end

  // PROPERTIES
  always_comb begin
    if (!init_reg && rst_n) begin
      // a tag in use is never given out again
      if (alloc_valid && alloc_ready) assert (!in_use_reg[alloc_tag]);
      // a tag is freed once, after its response
      if (free_valid) assert (in_use_reg[free_tag] && !waiting_reg[free_tag]);
    end
  end

  // INDUCTION INVARIANTS
  // Tags in use are the count entries from the head; an answered tag in use
  // is either done or still in a lane register.
  logic [Tags-1:0] in_lane;

  always_comb begin
    in_lane = '0;
    for (int l = 0; l < Lanes; l++)
    if (lane_valid_reg[l]) in_lane[lane_payload_reg[l*LaneW+:TagW]] = 1'b1;
  end

  always_comb begin
    if (!init_reg && rst_n) begin
      assert (count_reg <= (TagW + 1)'(Tags));
      assert (TagW'(alloc_ptr_reg - head_ptr_reg) == count_reg[TagW-1:0]);
      if (alloc_ready) assert (count_reg != (TagW + 1)'(Tags));
      assert ((waiting_reg & ~in_use_reg) == '0);
      for (int t = 0; t < Tags; t++) begin
        assert (in_use_reg[t] == ((TagW + 1)'(TagW'(t - head_ptr_reg)) < count_reg));
        if (done[t]) assert (in_use_reg[t] && !waiting_reg[t] && !in_lane[t]);
        if (in_lane[t]) assert (in_use_reg[t] && !waiting_reg[t]);
        if (in_use_reg[t] && !waiting_reg[t]) assert (done[t] || in_lane[t]);
      end
      for (int l = 0; l < Lanes; l++)
      for (int m = l + 1; m < Lanes; m++)
      if (lane_valid_reg[l] && lane_valid_reg[m])
        assert (lane_payload_reg[l*LaneW+:TagW] != lane_payload_reg[m*LaneW+:TagW]);
    end
  end

endmodule

bind tri_vlsu_rsp vlsu_tags_env u_vlsu_tags_env (
    .clk             (clk),
    .rst_n           (rst_n),
    .alloc_valid     (alloc_valid),
    .alloc_ready     (alloc_ready),
    .alloc_tag       (alloc_tag),
    .s_mem_rsp_valid (s_mem_rsp_valid),
    .s_mem_rsp       (s_mem_rsp),
    .free_valid      (retire),
    .free_tag        (head_ptr_reg),
    .count_reg       (count_reg),
    .head_ptr_reg    (head_ptr_reg),
    .alloc_ptr_reg   (alloc_ptr_reg),
    .done            (done),
    .lane_valid_reg  (lane_valid_reg),
    .lane_payload_reg(lane_payload_reg)
);
