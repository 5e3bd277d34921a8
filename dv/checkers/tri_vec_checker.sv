`include "tri_vec_defs.vh"

module tri_vec_checker #(
    parameter int DEPTH  = `TRI_VEC_QUEUE_DEPTH,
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
    input logic                           m_vlsu_req_ready,
    input logic [                   31:0] m_vlsu_req_instr,
    input logic [              DEPTH-1:0] q_valid,
    input logic [                    1:0] tail,
    input logic [                    1:0] head,
    input logic [           DEPTH*32-1:0] pend_read,
    input logic [           DEPTH*32-1:0] pend_write,
    input logic [             WRITES-1:0] wr_valid,
    input logic [           WRITES*5-1:0] wr_reg,
    input logic [           WRITES*2-1:0] wr_entry
);

  // CREDITS
  // The core's credits, the valid entries and a credit pulse in flight always add up to the
  // queue depth.
  int credits_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) credits_reg <= DEPTH;
    else credits_reg <= credits_reg - int'(s_vec_req_valid) + int'(s_vec_credit);
  end

  a_dispatch_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) s_vec_req_valid |-> credits_reg > 0);

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) s_vec_req_valid |-> !q_valid[tail]);

  a_credits_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      credits_reg + $countones(q_valid) + int'(s_vec_credit) == DEPTH);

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

  // LOAD-STORE HAND-OFF
  a_vlsu_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_vlsu_req_valid && !m_vlsu_req_ready |=> m_vlsu_req_valid && $stable(m_vlsu_req_instr));

  // REGISTER WRITES
  // No register is written while an older instruction still has to read or write it.
  function automatic logic older_busy(input logic [1:0] entry, input logic [4:0] register);
    logic [1:0] age_entry;
    logic [1:0] age_other;
    older_busy = 1'b0;
    age_entry = entry - head;
    for (int k = 0; k < DEPTH; k++) begin
      age_other = 2'(k) - head;
      if (q_valid[k] && age_other < age_entry &&
          (pend_read[k*32+register] || pend_write[k*32+register])) begin
        older_busy = 1'b1;
      end
    end
  endfunction

  for (genvar p = 0; p < WRITES; p++) begin : g_write
    a_write_after_older :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid[p] |-> !older_busy(wr_entry[p*2+:2], wr_reg[p*5+:5]));
  end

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
    .m_vlsu_req_ready(m_vlsu_req_ready),
    .m_vlsu_req_instr(m_vlsu_req_instr),
    .q_valid         (q_valid_reg),
    .tail            (tail_reg),
    .head            (head_reg),
    .pend_read       ({pend_read_reg[3], pend_read_reg[2], pend_read_reg[1], pend_read_reg[0]}),
    .pend_write      ({pend_write_reg[3], pend_write_reg[2], pend_write_reg[1], pend_write_reg[0]}),
    .wr_valid        (rf_wr_valid),
    .wr_reg          (rf_wr_reg),
    .wr_entry        ({vlsu_wr_entry, perm_entry_reg, md_rel_wr_entry, alu_rel_wr_entry})
);

// COVER POINTS
module tri_vec_cover (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] q_valid,
    input logic       vlsu_stall
);

  c_vec_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) &q_valid);

  c_vec_vlsu_stall :
  cover property (@(posedge clk) disable iff (!rst_n) vlsu_stall);

endmodule

bind tri_vec tri_vec_cover u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .q_valid   (q_valid_reg),
    .vlsu_stall(m_vlsu_req_valid && !m_vlsu_req_ready)
);
