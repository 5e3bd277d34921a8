// Concurrent checks of the core's vector dispatch, scalar results and vector memory ordering.
module tri_core_vec_checker #(
    parameter int ENABLE_VECTOR = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic        m_vec_req_valid,
    input logic        m_vec_req_checked,
    input logic [31:0] m_vec_req_instr,
    input logic [31:0] m_vec_req_vl,
    input logic [31:0] m_vec_req_vstart,
    input logic        m_vec_credit,
    input logic        m_vec_rsp_valid,
    input logic        m_vec_check_valid,
    input logic        m_vec_check_fault,
    input logic        m_vec_check_trim,
    input logic        m_vec_range_valid,
    input logic        m_vec_done_valid,
    input logic        m_vec_probe_valid,
    input logic [29:0] m_vec_probe_word,
    input logic        m_vec_probe_store,
    input logic        m_vec_probe_done,
    input logic        m_data_req_valid,
    input logic        e_fire,
    input logic        e_is_vmem,
    input logic        e_vmem_checked,
    input logic        vmem_unclean,
    input logic        lsu_buserr_valid,
    input logic        vec_buserr_valid,
    input logic [31:0] m_vec_buserr_addr,
    input logic        vec_buserr_wait_reg,
    input logic [31:0] vec_buserr_addr_reg,
    input logic        buserr_valid,
    input logic [31:0] buserr_addr,
    input logic        vmem_empty
);

  localparam int QUEUE_DEPTH = 4;
  localparam int ELEMENTS_MAX = 128;

  // SHADOW COUNTS
  function automatic logic scalar_result(logic [31:0] instr);
    return instr[6:0] == 7'b1010111 && instr[14:12] == 3'b010 && instr[31:26] == 6'b010000 &&
           (instr[19:15] == 5'd0 || instr[19:15] == 5'd16 || instr[19:15] == 5'd17);
  endfunction

  function automatic logic memory_access(logic [31:0] instr);
    return instr[6:0] == 7'b0000111 || instr[6:0] == 7'b0100111;
  endfunction

  wire memory_dispatch = m_vec_req_valid && memory_access(m_vec_req_instr);

  int outstanding;
  int results_due;
  int ranges_due;
  int accesses_pending;
  int accesses_unchecked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding        <= 0;
      results_due        <= 0;
      ranges_due         <= 0;
      accesses_pending   <= 0;
      accesses_unchecked <= 0;
    end else begin
      outstanding <= outstanding + int'(m_vec_req_valid && !memory_dispatch) -
                     int'(m_vec_credit);
      results_due <= results_due + int'(m_vec_req_valid && scalar_result(m_vec_req_instr)) -
                     int'(m_vec_rsp_valid);
      accesses_pending   <= accesses_pending + int'(memory_dispatch) - int'(m_vec_done_valid);
      ranges_due         <= ranges_due + int'(memory_dispatch) - int'(m_vec_range_valid);
      accesses_unchecked <= accesses_unchecked + int'(memory_dispatch) - int'(m_vec_check_valid);
    end
  end

  // DISPATCH
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_vec_req_valid |-> ENABLE_VECTOR != 0 &&
                                       (memory_access(m_vec_req_instr) || outstanding < QUEUE_DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_vec_credit |-> outstanding > 0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_vec_req_valid |-> m_vec_req_vl <= ELEMENTS_MAX &&
                                       m_vec_req_vstart < ELEMENTS_MAX);

  // SCALAR RESULTS
  assert property (@(posedge clk) disable iff (!rst_n) m_vec_rsp_valid |-> results_due > 0);

  // VECTOR MEMORY ORDERING
  // Nothing younger leaves execute and no scalar access is presented while an older vector
  // access is unchecked, reports never outnumber the accesses, and an access is done no
  // earlier than the cycle of its check report.
  assert property (@(posedge clk) disable iff (!rst_n) e_fire |-> !vmem_unclean);
  assert property (@(posedge clk) disable iff (!rst_n) m_data_req_valid |-> !vmem_unclean);
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_vec_done_valid |-> accesses_pending > 0 && !vmem_empty);
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_vec_check_valid |-> accesses_unchecked > 0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_vec_done_valid |->
                   accesses_unchecked - int'(m_vec_check_valid) < accesses_pending);
  // and no earlier than the cycle of its range
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_vec_done_valid |-> ranges_due - int'(m_vec_range_valid) < accesses_pending);
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_vec_check_valid && m_vec_check_trim |-> !m_vec_check_fault);

  // FAST CHECK
  // An access that passed holds nothing behind it and can neither fault nor trim, and only
  // unit-stride, strided and segment forms pass.
  logic checked_fifo[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checked_fifo.delete();
    end else begin
      if (m_vec_check_valid && checked_fifo.size() != 0) begin
        assert (!(checked_fifo[0] && (m_vec_check_fault || m_vec_check_trim)))
        else $error("tri_core: a vector access that passed the fast check faulted or trimmed");
        void'(checked_fifo.pop_front());
      end
      if (m_vec_req_valid && memory_access(m_vec_req_instr)) begin
        checked_fifo.push_back(m_vec_req_checked);
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   e_fire && e_is_vmem && e_vmem_checked |=> !vmem_unclean);
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_vec_req_checked |-> m_vec_req_valid && memory_access(m_vec_req_instr) &&
                                         m_vec_req_instr[26] == 1'b0);

  // BUS ERROR REPORT
  // A scalar report goes first, then a waiting vector report, then one of this cycle.
  assert property (@(posedge clk) disable iff (!rst_n)
                   !lsu_buserr_valid && vec_buserr_wait_reg |->
                   buserr_valid && buserr_addr == vec_buserr_addr_reg);
  assert property (@(posedge clk) disable iff (!rst_n)
                   !lsu_buserr_valid && !vec_buserr_wait_reg && vec_buserr_valid |->
                   buserr_valid && buserr_addr == m_vec_buserr_addr);
  assert property (@(posedge clk) disable iff (!rst_n)
                   vec_buserr_valid && (lsu_buserr_valid || vec_buserr_wait_reg) |=>
                   vec_buserr_wait_reg && vec_buserr_addr_reg == $past(m_vec_buserr_addr));

  // OVERLAP PROBE
  // A question stays unchanged until its answer, and answers come only to a question.
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_vec_probe_valid && !m_vec_probe_done |=>
                   m_vec_probe_valid && $stable(m_vec_probe_word) && $stable(m_vec_probe_store));
  assert property (@(posedge clk) disable iff (!rst_n) m_vec_probe_done |-> m_vec_probe_valid);

endmodule

bind tri_core tri_core_vec_checker #(
    .ENABLE_VECTOR(ENABLE_VECTOR)
) u_core_vec_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .m_vec_req_valid  (m_vec_req_valid),
    .m_vec_req_checked(m_vec_req_checked),
    .m_vec_req_instr  (m_vec_req_instr),
    .m_vec_req_vl     (m_vec_req_vl),
    .m_vec_req_vstart (m_vec_req_vstart),
    .m_vec_credit     (m_vec_credit),
    .m_vec_rsp_valid  (m_vec_rsp_valid),
    .m_vec_check_valid(m_vec_check_valid),
    .m_vec_check_fault(m_vec_check_fault),
    .m_vec_check_trim (m_vec_check_trim),
    .m_vec_range_valid(m_vec_range_valid),
    .m_vec_done_valid (m_vec_done_valid),
    .m_vec_probe_valid(m_vec_probe_valid),
    .m_vec_probe_word (m_vec_probe_word),
    .m_vec_probe_store(m_vec_probe_store),
    .m_vec_probe_done (m_vec_probe_done),
    .m_data_req_valid (m_data_req_valid),
    .e_fire           (e_fire),
    .e_is_vmem        (e_is_vmem),
    .e_vmem_checked   (e_vmem_checked),
    .vmem_unclean     (vmem_unclean),
    .lsu_buserr_valid (lsu_buserr_valid),
    .vec_buserr_valid (vec_buserr_valid),
    .m_vec_buserr_addr(m_vec_buserr_addr),
    .vec_buserr_wait_reg(vec_buserr_wait_reg),
    .vec_buserr_addr_reg(vec_buserr_addr_reg),
    .buserr_valid     (buserr_valid),
    .buserr_addr      (buserr_addr),
    .vmem_empty       (vmem_empty)
);
