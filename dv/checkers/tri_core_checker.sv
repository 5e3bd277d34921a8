`include "tri_defs.vh"

module tri_core_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        fetch_enable,
    input logic        dbg_resume_ack,
    // fetch port
    input logic        m_fetch_req_valid,
    input logic        m_fetch_req_ready,
    input logic [31:0] m_fetch_req_addr,
    input logic        m_fetch_rsp_valid,
    input logic        fence_i,
    // data port
    input logic        m_data_req_valid,
    input logic        m_data_req_ready,
    input logic [31:0] m_data_req_addr,
    input logic [ 3:0] m_data_req_op,
    input logic [ 3:0] m_data_req_be,
    input logic [31:0] m_data_req_wdata,
    input logic        m_data_req_tag,
    input logic [ 1:0] m_data_rsp_valid,
    // execute stage
    input logic        e_valid,
    input logic        e_is_wfi,
    input logic        e_trap,
    input logic        e_fire,
    input logic [31:0] e_pc,
    input logic        event_pulse,
    input logic        trace_valid,
    input logic        trace_trap,
    input logic [31:0] trace_pc,
    input logic        trace_wfi_wait,
    input logic        debug_mode,
    input logic        debug_kill
);

  // SHADOW STATE
  logic       enabled_reg;
  logic       fetch_busy_reg;
  logic [1:0] slot_busy_reg;
  logic [1:0] lane_expected_reg;

  wire        fetch_accept = m_fetch_req_valid && m_fetch_req_ready;
  wire        data_accept = m_data_req_valid && m_data_req_ready;
  wire        full_word_store = (m_data_req_op == `TRI_OP_WRITE) && (m_data_req_be == 4'hF);
  wire        single_slot = (m_data_req_op == `TRI_OP_READ) || full_word_store;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enabled_reg       <= 1'b0;
      fetch_busy_reg    <= 1'b0;
      slot_busy_reg     <= 2'b00;
      lane_expected_reg <= 2'b00;
    end else begin
      // A debug resume starts a hart whatever its FETCH_EN bit
      if (fetch_enable || dbg_resume_ack) enabled_reg <= 1'b1;
      if (fetch_accept) fetch_busy_reg <= 1'b1;
      else if (m_fetch_rsp_valid) fetch_busy_reg <= 1'b0;
      for (int lane = 0; lane < 2; lane++) begin
        if (m_data_rsp_valid[lane]) begin
          lane_expected_reg[lane] <= 1'b0;
          slot_busy_reg[lane]     <= 1'b0;
          if (lane == 0) slot_busy_reg[1] <= slot_busy_reg[1] && lane_expected_reg[1];
        end
      end
      if (data_accept) begin
        slot_busy_reg[m_data_req_tag]     <= 1'b1;
        lane_expected_reg[m_data_req_tag] <= 1'b1;
        if (!single_slot) slot_busy_reg[1] <= 1'b1;
      end
    end
  end

  // FETCH HANDSHAKE
  // The first line request of a hart started by a resume comes in the cycle of its resumeack.
  a_fetch_after_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_fetch_req_valid |-> enabled_reg || dbg_resume_ack);

  a_fetch_line_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_fetch_req_valid |-> m_fetch_req_addr[4:0] == 5'd0);

  a_fetch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_fetch_req_valid && !m_fetch_req_ready |=>
                   m_fetch_req_valid && $stable(
      m_fetch_req_addr
  ));

  a_fetch_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_accept |-> !fetch_busy_reg || m_fetch_rsp_valid);

  a_fetch_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_fetch_rsp_valid |-> fetch_busy_reg);

  a_fence_i_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fence_i |=> !fence_i);

  // DATA HANDSHAKE
  a_data_word_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_data_req_valid |-> m_data_req_addr[1:0] == 2'b00);

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_data_req_valid && !m_data_req_ready |=> m_data_req_valid &&
                   $stable(
      {m_data_req_addr, m_data_req_op, m_data_req_be, m_data_req_wdata, m_data_req_tag}
  ));

  a_data_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_data_req_valid |-> !slot_busy_reg[m_data_req_tag]);

  a_data_two_slot_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_data_req_valid && !single_slot |->
                   slot_busy_reg == 2'b00 && m_data_req_tag == 1'b0);

  a_data_two_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) data_accept |-> slot_busy_reg != 2'b11);

  a_data_response_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (m_data_rsp_valid & ~lane_expected_reg) == 2'b00);

  // WFI RELEASE
  // An event pulse releases a waiting WFI in the same cycle, so it retires two cycles later.
  // A WFI of a command program is not traced.
  a_event_releases_wfi :
  assert property (@(posedge clk) disable iff (!rst_n)
                   e_valid && e_is_wfi && !e_trap && !debug_kill && event_pulse |-> e_fire);

  a_wfi_retires :
  assert property (@(posedge clk) disable iff (!rst_n)
                   e_fire && e_is_wfi && !debug_mode |-> ##2 trace_valid && !trace_trap &&
                   trace_pc == $past(
      e_pc, 2
  ));

  a_wfi_wait_in_execute :
  assert property (@(posedge clk) disable iff (!rst_n) trace_wfi_wait |-> e_valid && e_is_wfi);

endmodule

bind tri_core tri_core_checker u_core_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .fetch_enable     (fetch_enable),
    .dbg_resume_ack   (dbg_resume_ack),
    .m_fetch_req_valid(m_fetch_req_valid),
    .m_fetch_req_ready(m_fetch_req_ready),
    .m_fetch_req_addr (m_fetch_req_addr),
    .m_fetch_rsp_valid(m_fetch_rsp_valid),
    .fence_i          (fence_i),
    .m_data_req_valid (m_data_req_valid),
    .m_data_req_ready (m_data_req_ready),
    .m_data_req_addr  (m_data_req_addr),
    .m_data_req_op    (m_data_req_op),
    .m_data_req_be    (m_data_req_be),
    .m_data_req_wdata (m_data_req_wdata),
    .m_data_req_tag   (m_data_req_tag),
    .m_data_rsp_valid (m_data_rsp_valid),
    .e_valid          (e_valid),
    .e_is_wfi         (e_is_wfi),
    .e_trap           (e_trap),
    .e_fire           (e_fire),
    .e_pc             (e_pc),
    .event_pulse      (event_pulse),
    .trace_valid      (trace_valid),
    .trace_trap       (trace_trap),
    .trace_pc         (trace_pc),
    .trace_wfi_wait   (trace_wfi_wait),
    .debug_mode       (debug_mode),
    .debug_kill       (debug_kill)
);

// COVER POINTS
module tri_core_cover (
    input logic clk,
    input logic rst_n,
    input logic irq_loads_out,
    input logic two_loads_out,
    input logic data_stall,
    input logic fence_wait,
    input logic wfi_event,
    input logic fetch_stall,
    input logic vmem_fault,
    input logic vec_trim,
    input logic probe_hit,
    input logic probe_miss
);

  c_core_irq_loads_out :
  cover property (@(posedge clk) disable iff (!rst_n) irq_loads_out);

  c_core_two_loads_out :
  cover property (@(posedge clk) disable iff (!rst_n) two_loads_out);

  c_core_data_stall :
  cover property (@(posedge clk) disable iff (!rst_n) data_stall);

  c_core_fence_wait :
  cover property (@(posedge clk) disable iff (!rst_n) fence_wait);

  c_core_wfi_event :
  cover property (@(posedge clk) disable iff (!rst_n) wfi_event);

  c_core_fetch_stall :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_stall);

  c_core_vmem_fault :
  cover property (@(posedge clk) disable iff (!rst_n) vmem_fault);

  c_core_vec_trim :
  cover property (@(posedge clk) disable iff (!rst_n) vec_trim);

  c_core_probe_hit :
  cover property (@(posedge clk) disable iff (!rst_n) probe_hit);

  c_core_probe_miss :
  cover property (@(posedge clk) disable iff (!rst_n) probe_miss);

endmodule

bind tri_core tri_core_cover u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .irq_loads_out(e_valid && e_trap && e_interrupt && !slots_empty),
    .two_loads_out(slot_busy == 2'b11),
    .data_stall   (m_data_req_valid && !m_data_req_ready),
    .fence_wait   (e_valid && wait_fence),
    .wfi_event    (e_valid && e_is_wfi && !e_trap && event_pulse),
    .fetch_stall  (m_fetch_req_valid && !m_fetch_req_ready),
    .vmem_fault   (vmem_fault_taken),
    .vec_trim     (m_vec_check_valid && m_vec_check_trim),
    .probe_hit    (m_vec_probe_done && m_vec_probe_hit),
    .probe_miss   (m_vec_probe_done && !m_vec_probe_hit)
);
