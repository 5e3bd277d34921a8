// Bound assertions for tri_vlsu: request hold, tags in flight, responses, write order and done.
`include "tri_defs.vh"

module tri_vlsu_checker (
    input logic clk,
    input logic rst_n,

    input logic         m_wr_valid,
    input logic         s_wr_grant,
    input logic [127:0] m_wr_data,
    input logic [ 15:0] m_wr_be,
    input logic [  1:0] m_wr_slot,

    input logic       m_done,
    input logic       m_done_valid,
    input logic [1:0] m_done_slot,

    // tag allocation inside the unit, for the slot of each request
    input logic                       alloc_fire,
    input logic [`TRI_VLSU_TAG_W-1:0] alloc_tag,
    input logic [                1:0] alloc_slot,

    input logic                   m_mem_req_valid,
    input logic                   m_mem_req_ready,
    input logic [`TRI_DEST_W-1:0] m_mem_req_dest,
    input logic [ `TRI_REQ_W-1:0] m_mem_req,

    input logic [`TRI_VLSU_RSP_LANES-1:0] s_mem_rsp_valid,
    input logic [`TRI_VLSU_RSP_LANES*`TRI_RSP_W-1:0] s_mem_rsp,

    input logic buserr_valid
);

  localparam int Lanes = `TRI_VLSU_RSP_LANES;
  localparam int RspW = `TRI_RSP_W;
  localparam int TagW = `TRI_VLSU_TAG_W;
  localparam int Tags = 1 << TagW;
  localparam int WriteDepth = 32;
  localparam int WritePtrW = 5;
  localparam int ErrCountW = 6;
  localparam int Slots = 4;

  // REQUEST FIELDS
  wire req_fire = m_mem_req_valid && m_mem_req_ready;
  wire [TagW-1:0] req_tag = m_mem_req[`TRI_REQ_TAG_LSB+:TagW];
  wire [`TRI_SRC_W-1:0] req_src = m_mem_req[`TRI_REQ_SRC_LSB+:`TRI_SRC_W];
  wire req_cls = m_mem_req[`TRI_REQ_CLS_LSB];
  wire [`TRI_OP_W-1:0] req_op = m_mem_req[`TRI_REQ_OP_LSB+:`TRI_OP_W];

  // REQUEST HOLD
  logic req_held_reg;
  logic [`TRI_DEST_W+`TRI_REQ_W-1:0] req_prev_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) req_held_reg <= 1'b0;
    else req_held_reg <= m_mem_req_valid && !m_mem_req_ready;
    req_prev_reg <= {m_mem_req_dest, m_mem_req};
  end

  a_req_hold :
  assert property (@(posedge clk) !rst_n || !req_held_reg ||
      (m_mem_req_valid && {m_mem_req_dest, m_mem_req} == req_prev_reg));

  a_req_kind :
  assert property (@(posedge clk) !rst_n || !m_mem_req_valid || (req_cls == `TRI_CLS_BULK &&
      req_src[`TRI_SRC_W-1:`TRI_HART_W] == 2'b01 &&
      (req_op == `TRI_OP_READ || req_op == `TRI_OP_WRITE) &&
      m_mem_req_dest != `TRI_DEST_FAULT && m_mem_req_dest != `TRI_DEST_REG));

  // TAGS
  // open_reg: issued and not yet retired in tag order; a tag is reused only
  // after its entry retired, which also bounds the accesses in flight to 16.
  logic [Tags-1:0] open_reg;
  logic [Tags-1:0] load_reg;
  logic [Tags-1:0] err_reg;
  logic [1:0] slot_reg[Tags];
  logic [Tags-1:0] answered_reg;
  logic [Tags*32-1:0] data_reg;
  logic [TagW-1:0] next_tag_reg;
  logic [TagW-1:0] head_reg;

  a_tag_free :
  assert property (@(posedge clk) !rst_n || !req_fire || !open_reg[req_tag]);

  a_tag_in_sequence :
  assert property (@(posedge clk) !rst_n || !req_fire || req_tag == next_tag_reg);

  // RESPONSES
  logic [Tags-1:0] answer;
  logic [Tags-1:0] answer_twice;
  logic [Tags*32-1:0] answer_data;
  logic [Tags-1:0] answer_err;
  logic [ErrCountW-1:0] answer_errors;

  always_comb begin
    logic [TagW-1:0] tag;
    answer = '0;
    answer_twice = '0;
    answer_data = data_reg;
    answer_err = err_reg;
    answer_errors = '0;
    for (int l = 0; l < Lanes; l++) begin
      tag = s_mem_rsp[l*RspW+`TRI_RSP_TAG_LSB+:TagW];
      if (s_mem_rsp_valid[l]) begin
        answer_twice[tag] = answer_twice[tag] | answer[tag];
        answer[tag] = 1'b1;
        answer_data[tag*32+:32] = s_mem_rsp[l*RspW+`TRI_RSP_DATA_LSB+:32];
        answer_err[tag] = s_mem_rsp[l*RspW+`TRI_RSP_ERR_LSB];
        answer_errors = answer_errors + ErrCountW'(s_mem_rsp[l*RspW+`TRI_RSP_ERR_LSB]);
      end
    end
  end

  // one response per request, and none for a tag that is not in flight
  a_rsp_in_flight :
  assert property (@(posedge clk) !rst_n || (answer & ~(open_reg & ~answered_reg)) == '0);

  a_rsp_once :
  assert property (@(posedge clk) !rst_n || answer_twice == '0);

  // RETIREMENT IN TAG ORDER
  // Answered entries leave from the head in tag order; a load's data then
  // waits in the expected-write queue for its register write.
  logic [Tags-1:0] open_next;
  logic [Tags-1:0] answered_next;
  logic [TagW-1:0] head_next;
  logic [WriteDepth*32-1:0] write_data_reg;
  logic [WriteDepth*2-1:0] write_slot_reg;
  logic [WriteDepth*2-1:0] write_slot_next;
  logic [WriteDepth*2-1:0] err_slot_reg;
  logic [WriteDepth*2-1:0] err_slot_next;
  logic [WritePtrW-1:0] err_head_reg;
  logic [WritePtrW-1:0] err_tail_reg;
  logic [WritePtrW-1:0] err_tail_next;
  logic [WritePtrW-1:0] write_head_reg;
  logic [WritePtrW-1:0] write_tail_reg;
  logic [WritePtrW:0] write_count_reg;
  logic [WritePtrW-1:0] write_tail_next;
  logic [WritePtrW:0] write_count_next;
  logic [WriteDepth*32-1:0] write_data_next;
  logic write_fire;

  assign write_fire = m_wr_valid && s_wr_grant;

  always_comb begin
    logic walking;
    open_next = open_reg;
    answered_next = answered_reg | answer;
    if (req_fire) begin
      open_next[req_tag] = 1'b1;
      answered_next[req_tag] = 1'b0;
    end
    head_next = head_reg;
    write_tail_next = write_tail_reg;
    write_count_next = write_count_reg - (WritePtrW + 1)'(write_fire);
    write_data_next = write_data_reg;
    write_slot_next = write_slot_reg;
    err_slot_next = err_slot_reg;
    err_tail_next = err_tail_reg;
    walking = 1'b1;
    for (int k = 0; k < Tags; k++) begin
      if (walking && open_reg[head_next] && answered_next[head_next]) begin
        if (load_reg[head_next]) begin
          write_data_next[write_tail_next*32+:32] = answer_data[head_next*32+:32];
          write_slot_next[write_tail_next*2+:2] = slot_reg[head_next];
          write_tail_next = write_tail_next + 1'b1;
          write_count_next = write_count_next + 1'b1;
        end
        if (answer_err[head_next]) begin
          err_slot_next[err_tail_next*2+:2] = slot_reg[head_next];
          err_tail_next = err_tail_next + 1'b1;
        end
        open_next[head_next] = 1'b0;
        head_next = head_next + 1'b1;
      end else begin
        walking = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= '0;
      answered_reg <= '0;
      next_tag_reg <= '0;
      head_reg <= '0;
      write_head_reg <= '0;
      write_tail_reg <= '0;
      write_count_reg <= '0;
      err_head_reg <= '0;
      err_tail_reg <= '0;
    end else begin
      open_reg <= open_next;
      answered_reg <= answered_next;
      next_tag_reg <= next_tag_reg + TagW'(req_fire);
      head_reg <= head_next;
      write_head_reg <= write_head_reg + WritePtrW'(write_fire);
      write_tail_reg <= write_tail_next;
      write_count_reg <= write_count_next;
      err_head_reg <= err_head_reg + WritePtrW'(buserr_valid);
      err_tail_reg <= err_tail_next;
    end
    if (req_fire) load_reg[req_tag] <= (req_op == `TRI_OP_READ);
    if (alloc_fire) slot_reg[alloc_tag] <= alloc_slot;
    data_reg <= answer_data;
    err_reg <= answer_err;
    write_data_reg <= write_data_next;
    write_slot_reg <= write_slot_next;
    err_slot_reg <= err_slot_next;
  end

  // REGISTER WRITES
  // A write carries one answered load, in tag order: its 1 to 4 enabled bytes
  // are contiguous and hold the response word rotated by a whole number of bytes.
  logic [31:0] expected_word;
  logic write_matches;
  logic write_contiguous;

  always_comb begin
    logic seen;
    logic ended;
    logic fits;
    expected_word = write_data_reg[write_head_reg*32+:32];
    write_matches = 1'b0;
    for (int r = 0; r < 4; r++) begin
      fits = 1'b1;
      for (int j = 0; j < 16; j++) begin
        if (m_wr_be[j] && m_wr_data[8*j+:8] != expected_word[8*((j+r)%4)+:8]) fits = 1'b0;
      end
      write_matches = write_matches | fits;
    end
    seen = 1'b0;
    ended = 1'b0;
    write_contiguous = 1'b1;
    for (int j = 0; j < 16; j++) begin
      if (m_wr_be[j] && ended) write_contiguous = 1'b0;
      if (m_wr_be[j]) seen = 1'b1;
      if (seen && !m_wr_be[j]) ended = 1'b1;
    end
  end

  a_write_after_response :
  assert property (@(posedge clk) !rst_n || !write_fire || write_count_reg != '0);

  a_write_data :
  assert property (@(posedge clk) !rst_n || !write_fire || write_count_reg == '0 || write_matches);

  a_write_bytes :
  assert property (@(posedge clk) !rst_n || !m_wr_valid || (m_wr_be != 16'd0 && $countones(
      m_wr_be
  ) <= 4 && write_contiguous));

  a_write_slot :
  assert property (@(posedge clk) !rst_n || !write_fire || write_count_reg == '0 ||
      m_wr_slot == write_slot_reg[write_head_reg*2+:2]);

  a_write_queue_bound :
  assert property (@(posedge clk) !rst_n || write_count_reg <= (WritePtrW + 1)'(Tags + 1));

  // BUS ERRORS
  logic [ErrCountW-1:0] err_pending_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) err_pending_reg <= '0;
    else err_pending_reg <= err_pending_reg + answer_errors - ErrCountW'(buserr_valid);
  end

  a_buserr_after_error :
  assert property (@(posedge clk) !rst_n || !buserr_valid || err_pending_reg != '0);

  // DONE
  // A done follows the last response, the last register write and the last bus error of the
  // tags of its slot. Younger slots may still have tags in flight.
  logic [Tags-1:0] slot_open;
  logic slot_write_left;
  logic slot_err_left;

  always_comb begin
    logic [WritePtrW-1:0] p;
    slot_open = '0;
    for (int t = 0; t < Tags; t++)
      slot_open[t] = (open_reg[t] || req_fire && req_tag == TagW'(t)) && slot_reg[t] == m_done_slot;
    slot_write_left = m_wr_valid && m_wr_slot == m_done_slot;
    for (int k = 0; k < WriteDepth; k++) begin
      p = write_head_reg + WritePtrW'(k);
      if (k < write_count_reg && write_slot_reg[p*2+:2] == m_done_slot) slot_write_left = 1'b1;
    end
    slot_err_left = 1'b0;
    for (int k = 0; k < WriteDepth; k++) begin
      p = err_head_reg + WritePtrW'(k);
      if (WritePtrW'(k) < WritePtrW'(err_tail_reg - err_head_reg) && !(k == 0 && buserr_valid) &&
          err_slot_reg[p*2+:2] == m_done_slot)
        slot_err_left = 1'b1;
    end
  end

  a_done_after_responses :
  assert property (@(posedge clk) !rst_n || !(m_done || m_done_valid) || slot_open == '0);

  a_done_after_writes :
  assert property (@(posedge clk) !rst_n || !(m_done || m_done_valid) || !slot_write_left);

  a_done_after_buserr :
  assert property (@(posedge clk) !rst_n || !(m_done || m_done_valid) || !slot_err_left);

  a_done_pair :
  assert property (@(posedge clk) !rst_n || (m_done == m_done_valid));

endmodule

bind tri_vlsu tri_vlsu_checker u_tri_vlsu_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .m_wr_valid     (m_wr_valid),
    .s_wr_grant     (s_wr_grant),
    .m_wr_data      (m_wr_data),
    .m_wr_be        (m_wr_be),
    .m_wr_slot      (m_wr_slot),
    .m_done         (m_done),
    .m_done_valid   (m_done_valid),
    .m_done_slot    (m_done_slot),
    .alloc_fire     (c_issue),
    .alloc_tag      (alloc_tag),
    .alloc_slot     (c_slot_reg),
    .m_mem_req_valid(m_mem_req_valid),
    .m_mem_req_ready(m_mem_req_ready),
    .m_mem_req_dest (m_mem_req_dest),
    .m_mem_req      (m_mem_req),
    .s_mem_rsp_valid(s_mem_rsp_valid),
    .s_mem_rsp      (s_mem_rsp),
    .buserr_valid   (buserr_valid)
);

// COVER POINTS
module tri_vlsu_cover (
    input logic clk,
    input logic rst_n,
    input logic fault,
    input logic misaligned,
    input logic buserr,
    input logic request_stall,
    input logic clean_ahead,
    input logic clean_before
);

  c_vlsu_fault :
  cover property (@(posedge clk) disable iff (!rst_n) fault);

  c_vlsu_misaligned :
  cover property (@(posedge clk) disable iff (!rst_n) misaligned);

  c_vlsu_buserr :
  cover property (@(posedge clk) disable iff (!rst_n) buserr);

  c_vlsu_request_stall :
  cover property (@(posedge clk) disable iff (!rst_n) request_stall);

  c_vlsu_clean_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) clean_ahead);

  c_vlsu_clean_before_start :
  cover property (@(posedge clk) disable iff (!rst_n) clean_before);

endmodule

bind tri_vlsu tri_vlsu_cover u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .fault        (m_check_valid && m_check_fault),
    .misaligned   (m_check_valid && m_check_fault && m_check_misaligned),
    .buserr       (buserr_valid),
    .request_stall(m_mem_req_valid && !m_mem_req_ready),
    .clean_ahead  (check_report && ~check_stop && ~alloc_ready && ~seq_done),
    .clean_before (check_report && ~check_stop && front_reg && check_slot_reg != front_slot_reg)
);

// Order of the check and range reports, and the core's promise that the unit relies on: nothing
// is accepted after an unchecked instruction until its check report.
module tri_vlsu_report_checker (
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    input logic req_ready,
    input logic accept,
    input logic accept_checked,
    input logic issue,
    input logic start,
    input logic rd_valid,
    input logic rd_last,
    input logic [1:0] rd_slot,
    input logic wr_valid,
    input logic [1:0] wr_slot,
    input logic alloc,
    input logic [1:0] alloc_slot,
    input logic done,
    input logic [1:0] done_slot,
    input logic check_valid,
    input logic check_fault,
    input logic check_trim,
    input logic stage_report,
    input logic check_report,
    input logic stage_range,
    input logic check_range
);

  int unsigned accepted;
  int unsigned issued;
  int unsigned started;
  int unsigned reported;
  int unsigned unchecked_index;
  logic        unchecked_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted        <= 0;
      issued          <= 0;
      started         <= 0;
      reported        <= 0;
      unchecked_index <= 0;
      unchecked_open  <= 1'b0;
    end else begin
      if (accept) begin
        accepted <= accepted + 1;
        if (!accept_checked) begin
          unchecked_open  <= 1'b1;
          unchecked_index <= accepted;
        end
      end
      if (issue) issued <= issued + 1;
      if (start) started <= started + 1;
      if (check_valid) begin
        reported <= reported + 1;
        if (unchecked_open && reported == unchecked_index && !(accept && !accept_checked)) begin
          unchecked_open <= 1'b0;
        end
      end
    end
  end

  // tri_vec hands an instruction over only while the unit has a free entry, and issues the
  // handed-over instructions in order; an instruction starts only once issued.
  a_vlsu_handed_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_ready);

  a_vlsu_issue_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> issued < accepted);

  a_vlsu_start_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> started < issued);

  // Slots issued and not yet done, numbered like the acceptances, so the n-th issue is that
  // of slot n mod 4. Before its issue an instruction reads only its mask and index registers,
  // for its checks or a probe, and never marks a read last.
  logic [3:0] issued_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_slot <= '0;
    end else begin
      if (done) issued_slot[done_slot] <= 1'b0;
      if (issue) issued_slot[2'(issued)] <= 1'b1;
    end
  end

  a_vlsu_last_read_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && rd_last |-> issued_slot[rd_slot]);

  a_vlsu_write_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> issued_slot[wr_slot]);

  a_vlsu_request_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> issued_slot[alloc_slot]);

  a_vlsu_done_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> issued_slot[done_slot]);

  a_vlsu_quiet_behind_unchecked :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !unchecked_open);

  a_vlsu_report_follows_accept :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> reported < accepted);

  a_vlsu_report_kind :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> !(check_fault && check_trim));

  a_vlsu_one_report :
  assert property (@(posedge clk) disable iff (!rst_n) !(stage_report && check_report));

  a_vlsu_one_range :
  assert property (@(posedge clk) disable iff (!rst_n) !(stage_range && check_range));

endmodule

bind tri_vlsu tri_vlsu_report_checker u_report_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_valid     (s_req_valid),
    .req_ready     (s_req_ready),
    .accept        (accept),
    .accept_checked(s_req_checked),
    .issue         (s_issue),
    .start         (start_now),
    .rd_valid      (m_rd_valid),
    .rd_last       (m_rd_last),
    .rd_slot       (m_rd_slot),
    .wr_valid      (m_wr_valid),
    .wr_slot       (m_wr_slot),
    .alloc         (c_issue),
    .alloc_slot    (c_slot_reg),
    .done          (m_done),
    .done_slot     (m_done_slot),
    .check_valid   (m_check_valid),
    .check_fault   (m_check_fault),
    .check_trim    (m_check_trim),
    .stage_report  (stage_report),
    .check_report  (check_report),
    .stage_range   (stage_range),
    .check_range   (check_range)
);
