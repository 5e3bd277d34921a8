// Bound assertions for tri_vlsu_rsp: allocation, one response per tag, entry count and write hold.
`include "tri_defs.vh"

module tri_vlsu_rsp_checker (
    input logic clk,
    input logic rst_n,

    input logic       alloc_ready,
    input logic [3:0] alloc_tag,
    input logic       alloc_valid,
    input logic       alloc_load,
    input logic [3:0] alloc_reg_offset,
    input logic [1:0] alloc_word_offset,
    input logic [2:0] alloc_bytes,

    input logic [`TRI_VLSU_RSP_LANES-1:0] s_mem_rsp_valid,
    input logic [`TRI_VLSU_RSP_LANES*`TRI_RSP_W-1:0] s_mem_rsp,

    input logic         m_wr_valid,
    input logic         s_wr_grant,
    input logic [  4:0] m_wr_reg,
    input logic [127:0] m_wr_data,
    input logic [ 15:0] m_wr_be,
    input logic         m_wr_last,

    input logic       empty,
    input logic [4:0] count_reg,
    input logic [3:0] head_ptr_reg,
    input logic [3:0] alloc_ptr_reg
);

  localparam int Lanes = `TRI_VLSU_RSP_LANES;
  localparam int RspW = `TRI_RSP_W;
  localparam int Tags = 16;

  // TAG TRACKING
  // waiting_reg: allocated and not yet answered
  logic [Tags-1:0] waiting_reg;
  logic [Tags-1:0] answer;
  logic [Tags-1:0] answer_twice;
  logic [Tags-1:0] answer_stray;
  logic [Tags-1:0] allocate;

  always_comb begin
    logic [3:0] tag;
    answer = '0;
    answer_twice = '0;
    for (int l = 0; l < Lanes; l++) begin
      tag = s_mem_rsp[l*RspW+`TRI_RSP_TAG_LSB+:4];
      if (s_mem_rsp_valid[l]) begin
        answer_twice[tag] = answer_twice[tag] | answer[tag];
        answer[tag] = 1'b1;
      end
    end
    answer_stray = answer & ~waiting_reg;
    allocate = (alloc_valid && alloc_ready) ? (Tags'(1) << alloc_tag) : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) waiting_reg <= '0;
    else waiting_reg <= (waiting_reg | allocate) & ~answer;
  end

  // ALLOCATION
  a_alloc_when_ready :
  assert property (@(posedge clk) !rst_n || !alloc_valid || alloc_ready);

  a_alloc_tag_free :
  assert property (@(posedge clk) !rst_n || !alloc_valid || !waiting_reg[alloc_tag]);

  // the placement is used by loads only
  a_alloc_bytes :
  assert property (@(posedge clk) !rst_n || !alloc_valid || !alloc_load || (alloc_bytes >= 3'd1 &&
      alloc_bytes <= 3'd4 && {1'b0, alloc_word_offset} + alloc_bytes <= 3'd4 &&
      {1'b0, alloc_reg_offset} + {2'b00, alloc_bytes} <= 5'd16));

  // RESPONSES
  a_response_in_flight :
  assert property (@(posedge clk) !rst_n || answer_stray == '0);

  a_response_once :
  assert property (@(posedge clk) !rst_n || answer_twice == '0);

  // ENTRY COUNT
  a_count_limit :
  assert property (@(posedge clk) !rst_n || count_reg <= 5'd16);

  a_ready_below_limit :
  assert property (@(posedge clk) !rst_n || !alloc_ready || count_reg < 5'd16);

  a_count_pointers :
  assert property (@(posedge clk) !rst_n || count_reg[3:0] == alloc_ptr_reg - head_ptr_reg);

  a_empty_idle :
  assert property (@(posedge clk) !rst_n || !empty || (count_reg == 5'd0 && !m_wr_valid));

  // REGISTER WRITES
  logic write_held_reg;
  logic [5+128+16+1-1:0] write_prev_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) write_held_reg <= 1'b0;
    else write_held_reg <= m_wr_valid && !s_wr_grant;
    write_prev_reg <= {m_wr_reg, m_wr_data, m_wr_be, m_wr_last};
  end

  a_write_hold :
  assert property (@(posedge clk) !rst_n || !write_held_reg ||
      (m_wr_valid && {m_wr_reg, m_wr_data, m_wr_be, m_wr_last} == write_prev_reg));

  a_write_bytes :
  assert property (@(posedge clk) !rst_n || !m_wr_valid || (m_wr_be != 16'd0 && $countones(
      m_wr_be
  ) <= 4));

endmodule

bind tri_vlsu_rsp tri_vlsu_rsp_checker u_tri_vlsu_rsp_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .alloc_ready      (alloc_ready),
    .alloc_tag        (alloc_tag),
    .alloc_valid      (alloc_valid),
    .alloc_load       (alloc_load),
    .alloc_reg_offset (alloc_reg_offset),
    .alloc_word_offset(alloc_word_offset),
    .alloc_bytes      (alloc_bytes),
    .s_mem_rsp_valid  (s_mem_rsp_valid),
    .s_mem_rsp        (s_mem_rsp),
    .m_wr_valid       (m_wr_valid),
    .s_wr_grant       (s_wr_grant),
    .m_wr_reg         (m_wr_reg),
    .m_wr_data        (m_wr_data),
    .m_wr_be          (m_wr_be),
    .m_wr_last        (m_wr_last),
    .empty            (empty),
    .count_reg        (count_reg),
    .head_ptr_reg     (head_ptr_reg),
    .alloc_ptr_reg    (alloc_ptr_reg)
);

// COVER POINTS
module tri_vlsu_rsp_cover (
    input logic                           clk,
    input logic                           rst_n,
    input logic [                    4:0] count,
    input logic [`TRI_VLSU_RSP_LANES-1:0] rsp_valid
);

  c_vlsu_tags_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == 5'd16);

  c_vlsu_rsp_lanes :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(rsp_valid) > 1);

endmodule

bind tri_vlsu_rsp tri_vlsu_rsp_cover u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .count    (count_reg),
    .rsp_valid(s_mem_rsp_valid)
);
