`include "tri_vec_defs.vh"

module tri_vec_checker #(
    parameter int DEPTH  = `TRI_VEC_QUEUE_DEPTH,
    parameter int ENTRIES = `TRI_VEC_QUEUE_ENTRIES,
    parameter int TAGS   = 8,
    parameter int WRITES = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           s_vec_req_valid,
    input logic [                   31:0] s_vec_req_instr,
    input logic                           s_vec_credit,
    input logic                           s_vec_rsp_valid,
    input logic                           s_vec_idle,
    input logic                           m_vlsu_req_valid,
    input logic [                   31:0] m_vlsu_req_instr,
    input logic                           m_vlsu_issue,
    input logic [            ENTRIES-1:0] q_valid,
    input logic [                    2:0] head,
    input logic [                    2:0] tail,
    input logic [         ENTRIES*32-1:0] q_instr,
    input logic [         ENTRIES*32-1:0] q_write,
    input logic [                   31:0] head_write,
    input logic                           tag_take,
    input logic [                    2:0] new_tag,
    input logic [               TAGS-1:0] tag_held,
    input logic [               TAGS-1:0] tag_release,
    input logic [          TAGS*TAGS-1:0] tag_older,
    input logic [            TAGS*32-1:0] pend_read,
    input logic [            TAGS*32-1:0] pend_write,
    input logic [            TAGS*32-1:0] clear_read,
    input logic [            TAGS*32-1:0] clear_write,
    input logic [             WRITES-1:0] wr_valid,
    input logic [           WRITES*5-1:0] wr_reg,
    input logic [           WRITES*3-1:0] wr_tag,
    input logic                           alu_fire,
    input logic [                    2:0] alu_tag,
    input logic [                    2:0] alu_rd_valid,
    input logic [                   14:0] alu_rd_reg,
    input logic                           md_fire,
    input logic [                    2:0] md_tag,
    input logic [                    2:0] md_rd_valid,
    input logic [                   14:0] md_rd_reg,
    input logic                           perm_rd_grant,
    input logic [                    4:0] perm_rd_reg,
    input logic [                    2:0] perm_tag,
    input logic                           vlsu_rd_grant,
    input logic [                    4:0] vlsu_rd_reg,
    input logic [                    2:0] vlsu_rd_tag,
    input logic                           vlsu_rd_issued,
    input logic [                    2:0] vlsu_rd_entry
);

  // CREDITS
  // The core's credits, the valid entries other than memory instructions and a credit pulse in
  // flight always add up to the credit count. Memory instructions take no credit, and the
  // core's limit of four pending bounds their entries.
  int credits_reg;

  function automatic logic is_memory(input logic [31:0] instr);
    is_memory = (instr[6:0] == `TRI_OPC_LOAD_FP) || (instr[6:0] == `TRI_OPC_STORE_FP);
  endfunction

  function automatic int entries_of(input logic memory);
    entries_of = 0;
    for (int q = 0; q < ENTRIES; q++) begin
      if (q_valid[q] && is_memory(q_instr[q*32+:32]) == memory) entries_of++;
    end
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) credits_reg <= DEPTH;
    else credits_reg <= credits_reg - int'(s_vec_req_valid && !is_memory(s_vec_req_instr)) +
                        int'(s_vec_credit);
  end

  a_dispatch_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_vec_req_valid && !is_memory(s_vec_req_instr) |-> credits_reg > 0);

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) s_vec_req_valid |-> !q_valid[tail]);

  a_credits_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      credits_reg + entries_of(1'b0) + int'(s_vec_credit) == DEPTH);

  a_memory_entries :
  assert property (@(posedge clk) disable iff (!rst_n) entries_of(1'b1) <= ENTRIES - DEPTH);

  // Every credit held by a waiting instruction, and a memory instruction entering then
  c_vec_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) entries_of(1'b0) == DEPTH);

  c_vec_queue_full_memory :
  cover property (@(posedge clk) disable iff (!rst_n) entries_of(1'b0) == DEPTH && m_vlsu_req_valid);

  // SCALAR RESULTS
  // vmv.x.s, vcpop.m and vfirst.m: OPMVV with funct6 010000 and vs1 00000, 10000 or 10001.
  int scalar_sent_reg;
  int scalar_back_reg;
  wire returns_scalar = (s_vec_req_instr[6:0] == `TRI_OPC_OP_V) &&
      (s_vec_req_instr[14:12] == `TRI_OPMVV) && (s_vec_req_instr[31:26] == `TRI_VM_WXUNARY0) &&
      ((s_vec_req_instr[19:15] == `TRI_VWXUN_MV_X_S) || (s_vec_req_instr[19:15] == `TRI_VWXUN_CPOP) ||
       (s_vec_req_instr[19:15] == `TRI_VWXUN_FIRST));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scalar_sent_reg <= 0;
      scalar_back_reg <= 0;
    end else begin
      scalar_sent_reg <= scalar_sent_reg + int'(s_vec_req_valid && returns_scalar);
      scalar_back_reg <= scalar_back_reg + int'(s_vec_rsp_valid);
    end
  end

  a_scalar_after_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_vec_rsp_valid |-> scalar_back_reg < scalar_sent_reg);

  a_scalar_one_each_at_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_vec_idle |-> scalar_back_reg == scalar_sent_reg);

  a_idle_queue_empty :
  assert property (@(posedge clk) disable iff (!rst_n) s_vec_idle |-> q_valid == '0);

  a_idle_no_tag :
  assert property (@(posedge clk) disable iff (!rst_n) s_vec_idle |-> tag_held == '0);

  // LOAD-STORE HAND-OVER
  // Every vector memory instruction is handed over in the cycle it enters the queue, and
  // issued later, in the same order.
  wire enters_memory = is_memory(s_vec_req_instr);
  int handed_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) handed_reg <= 0;
    else handed_reg <= handed_reg + int'(m_vlsu_req_valid) - int'(m_vlsu_issue);
  end

  a_vlsu_handed_on_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_vlsu_req_valid == (s_vec_req_valid && enters_memory));

  a_vlsu_handed_instr :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_vlsu_req_valid |-> m_vlsu_req_instr == s_vec_req_instr);

  a_vlsu_issue_handed :
  assert property (@(posedge clk) disable iff (!rst_n) m_vlsu_issue |-> handed_reg > 0);

  // The writes an entry records as it enters are those decoded when it issues
  a_queue_write_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_take |-> q_write[head*32+:32] == head_write);

  // TAGS
  // A tag is never handed out while held, and is released exactly once
  a_tag_not_reused :
  assert property (@(posedge clk) disable iff (!rst_n) tag_take |-> !tag_held[new_tag]);

  a_tag_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) (tag_release & ~tag_held) == '0);

  // Only held tags are older than another, and a tag is never older than itself
  for (genvar t = 0; t < TAGS; t++) begin : g_tag
    a_older_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        tag_held[t] |-> (tag_older[t*TAGS+:TAGS] & ~tag_held) == '0 && !tag_older[t*TAGS+t]);

    // Of two held tags exactly one is the older, so the rows form a total order
    for (genvar u = t + 1; u < TAGS; u++) begin : g_pair
      a_age_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          tag_held[t] && tag_held[u] |-> tag_older[t*TAGS+u] != tag_older[u*TAGS+t]);
    end

    // A free tag holds no register, so nothing waits on it
    a_free_tag_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        !tag_held[t] |-> pend_read[t*32+:32] == '0 && pend_write[t*32+:32] == '0);

    // Each register of a tag is released once: a unit never releases one it no longer holds.
    // The permutation unit and the load-store port name their releases precisely.
    a_write_released_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        tag_held[t] && !tag_release[t] |->
        (clear_write[t*32+:32] & ~pend_write[t*32+:32]) == '0);
  end

  // REGISTER ACCESSES
  // No register is read while an older instruction still has to write it, and none is
  // written while an older instruction still has to read or write it.
  function automatic logic older_writes(input logic [2:0] tag, input logic [4:0] register);
    older_writes = 1'b0;
    for (int k = 0; k < TAGS; k++) begin
      if (tag_older[tag*TAGS+k] && pend_write[k*32+register]) older_writes = 1'b1;
    end
  endfunction

  function automatic logic older_busy(input logic [2:0] tag, input logic [4:0] register);
    older_busy = 1'b0;
    for (int k = 0; k < TAGS; k++) begin
      if (tag_older[tag*TAGS+k] && (pend_read[k*32+register] || pend_write[k*32+register])) begin
        older_busy = 1'b1;
      end
    end
  endfunction

  for (genvar p = 0; p < WRITES; p++) begin : g_write
    a_write_held_tag :
    assert property (@(posedge clk) disable iff (!rst_n) wr_valid[p] |-> tag_held[wr_tag[p*3+:3]]);

    a_write_after_older :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid[p] |-> !older_busy(wr_tag[p*3+:3], wr_reg[p*5+:5]));
  end

  for (genvar r = 0; r < 3; r++) begin : g_read
    a_alu_read_after_writer :
    assert property (@(posedge clk) disable iff (!rst_n)
        alu_fire && alu_rd_valid[r] |-> tag_held[alu_tag] && !older_writes(alu_tag, alu_rd_reg[r*5+:5]));

    a_md_read_after_writer :
    assert property (@(posedge clk) disable iff (!rst_n)
        md_fire && md_rd_valid[r] |-> tag_held[md_tag] && !older_writes(md_tag, md_rd_reg[r*5+:5]));
  end

  a_perm_read_after_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
      perm_rd_grant |-> !older_writes(perm_tag, perm_rd_reg));

  // A slot that has not issued reads only once no tag and no queue entry ahead of its own
  // has the register left to write.
  function automatic logic ahead_writes(input logic [2:0] entry, input logic [4:0] register);
    ahead_writes = 1'b0;
    for (int k = 0; k < TAGS; k++) begin
      if (pend_write[k*32+register]) ahead_writes = 1'b1;
    end
    for (int q = 0; q < ENTRIES; q++) begin
      if (q_valid[q] && 3'(q - head) < 3'(entry - head) && q_write[q*32+register]) begin
        ahead_writes = 1'b1;
      end
    end
  endfunction

  a_vlsu_read_after_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
      vlsu_rd_grant && vlsu_rd_issued |->
      tag_held[vlsu_rd_tag] && !older_writes(vlsu_rd_tag, vlsu_rd_reg));

  a_vlsu_early_read_after_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
      vlsu_rd_grant && !vlsu_rd_issued |->
      q_valid[vlsu_rd_entry] && !ahead_writes(vlsu_rd_entry, vlsu_rd_reg));

endmodule

bind tri_vec tri_vec_checker u_vec_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_vec_req_valid (s_vec_req_valid),
    .s_vec_req_instr (s_vec_req_instr),
    .s_vec_credit    (s_vec_credit),
    .s_vec_rsp_valid (s_vec_rsp_valid),
    .s_vec_idle      (s_vec_idle),
    .m_vlsu_req_valid(m_vlsu_req_valid),
    .m_vlsu_req_instr(m_vlsu_req_instr),
    .m_vlsu_issue    (m_vlsu_issue),
    .q_valid         (u_issue.q_valid_reg),
    .head            (u_issue.head_reg),
    .tail            (u_issue.tail_reg),
    .q_instr         ({u_issue.q_instr_reg[7], u_issue.q_instr_reg[6], u_issue.q_instr_reg[5],
                       u_issue.q_instr_reg[4], u_issue.q_instr_reg[3], u_issue.q_instr_reg[2],
                       u_issue.q_instr_reg[1], u_issue.q_instr_reg[0]}),
    .q_write         ({u_issue.q_write_reg[7], u_issue.q_write_reg[6], u_issue.q_write_reg[5],
                       u_issue.q_write_reg[4], u_issue.q_write_reg[3], u_issue.q_write_reg[2],
                       u_issue.q_write_reg[1], u_issue.q_write_reg[0]}),
    .head_write      (u_issue.dec_pend_write),
    .tag_take        (u_issue.tag_take),
    .new_tag         (u_issue.new_tag),
    .tag_held        (u_issue.tag_held_reg),
    .tag_release     (u_issue.tag_release),
    .tag_older       ({u_issue.tag_older_reg[7], u_issue.tag_older_reg[6], u_issue.tag_older_reg[5],
                       u_issue.tag_older_reg[4], u_issue.tag_older_reg[3], u_issue.tag_older_reg[2],
                       u_issue.tag_older_reg[1], u_issue.tag_older_reg[0]}),
    .pend_read       ({u_issue.pend_read_reg[7], u_issue.pend_read_reg[6], u_issue.pend_read_reg[5],
                       u_issue.pend_read_reg[4], u_issue.pend_read_reg[3], u_issue.pend_read_reg[2],
                       u_issue.pend_read_reg[1], u_issue.pend_read_reg[0]}),
    .pend_write      ({u_issue.pend_write_reg[7], u_issue.pend_write_reg[6],
                       u_issue.pend_write_reg[5], u_issue.pend_write_reg[4],
                       u_issue.pend_write_reg[3], u_issue.pend_write_reg[2],
                       u_issue.pend_write_reg[1], u_issue.pend_write_reg[0]}),
    .clear_read      ({u_issue.clear_read[7], u_issue.clear_read[6], u_issue.clear_read[5],
                       u_issue.clear_read[4], u_issue.clear_read[3], u_issue.clear_read[2],
                       u_issue.clear_read[1], u_issue.clear_read[0]}),
    .clear_write     ({u_issue.clear_write[7], u_issue.clear_write[6], u_issue.clear_write[5],
                       u_issue.clear_write[4], u_issue.clear_write[3], u_issue.clear_write[2],
                       u_issue.clear_write[1], u_issue.clear_write[0]}),
    .wr_valid        (rf_wr_valid),
    .wr_reg          (rf_wr_reg),
    .wr_tag          ({u_issue.vlsu_wr_tag, u_issue.perm_tag_reg, u_issue.md_wr_tag,
                       u_issue.alu_wr_tag}),
    .alu_fire        (u_alu.fire),
    .alu_tag         (u_issue.alu_sb_tag),
    .alu_rd_valid    ({alu_sb_rd_v0, alu_sb_rd_b, alu_sb_rd_a}),
    .alu_rd_reg      ({5'd0, alu_rd_b_reg, alu_rd_a_reg}),
    .md_fire         (u_md.fire),
    .md_tag          (u_issue.md_sb_tag),
    .md_rd_valid     ({md_sb_rd_v0, md_sb_rd_b, 1'b1}),
    .md_rd_reg       ({5'd0, md_rd_b_reg, md_rd_a_reg}),
    .perm_rd_grant   (perm_rd_grant),
    .perm_rd_reg     (perm_rd_reg),
    .perm_tag        (u_issue.perm_tag_reg),
    .vlsu_rd_grant   (s_vlsu_rd_grant),
    .vlsu_rd_reg     (s_vlsu_rd_reg),
    .vlsu_rd_tag     (u_issue.vlsu_rd_tag),
    .vlsu_rd_issued  (u_issue.rd_issued),
    .vlsu_rd_entry   (u_issue.vlsu_entry_reg[s_vlsu_rd_slot])
);

// COVER POINTS
module tri_vec_cover (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] tag_held,
    input logic [2:0] vlsu_count,
    input logic       read_ahead,
    input logic       handed_behind
);

  c_vec_tags_all_held :
  cover property (@(posedge clk) disable iff (!rst_n) &tag_held);

  c_vec_vlsu_four :
  cover property (@(posedge clk) disable iff (!rst_n) vlsu_count == 3'd4);

  // A mask or index read of a memory instruction that has not issued yet, and a hand-over while
  // an older instruction waits at the head of the queue
  c_vec_vlsu_read_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) read_ahead);

  c_vec_vlsu_handed_behind :
  cover property (@(posedge clk) disable iff (!rst_n) handed_behind);

endmodule

bind tri_vec tri_vec_cover u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .tag_held  (u_issue.tag_held_reg),
    .vlsu_count(u_issue.vlsu_count_reg),
    .read_ahead(s_vlsu_rd_grant && !u_issue.rd_issued),
    .handed_behind(m_vlsu_req_valid && u_issue.cand_valid && !u_issue.issue_fire)
);
