module tri_core_mon (
    input logic clk,
    input logic [3:0] hart_id,
    input logic rst_n,
    input logic m_data_req_valid,
    input logic m_data_req_ready,
    input logic [31:0] m_data_req_addr,
    input logic [3:0] m_data_req_op,
    input logic m_data_req_tag,
    input logic [1:0] m_data_rsp_valid,
    input logic event_pulse,
    input logic fence_i,
    input logic trace_valid,
    input logic [31:0] trace_instr,
    input logic trace_trap,
    input logic trace_wfi_wait,
    input logic trace_wfi_exec
);
  import tri_tb_pkg::*;

  int hart;
  assign hart = int'(hart_id);

  localparam logic [3:0] OP_WRITE = 4'd1;
  localparam logic [3:0] OP_READ = 4'd0;
  localparam logic [31:0] WFI = 32'h1050_0073;

  // SLOT STATE
  logic busy[2];
  logic timed[2];  // load, LR, SC or AMO: under the bound
  logic local_read[2];
  logic remote_read[2];
  longint unsigned start[2];
  int age[2];
  longint unsigned present_start;
  logic presenting;
  logic wfi_wait_q;
  logic wfi_exec_q;
  logic wfi_waited;
  logic arrival_open;  // BAR_ARRIVE store seen, no WFI retired since
  longint unsigned arrival_cycle;
  longint unsigned last_read_cycle;
  logic last_read_valid;
  logic last_read_local;

  always @(posedge clk) begin
    int latency;
    if (!rst_n) begin
      for (int s = 0; s < 2; s++) begin
        busy[s]  = 0;
        timed[s] = 0;
        age[s]   = 0;
      end
      presenting = 0;
      wfi_wait_q = 0;
      wfi_exec_q = 0;
      last_read_valid = 0;
      wfi_waited = 0;
      arrival_open = 0;
    end else begin
      // RESPONSES FIRST, a slot may be reused in its response cycle
      for (int s = 0; s < 2; s++) begin
        if (m_data_rsp_valid[s]) begin
          if (!busy[s]) begin
            rsp_errors++;
            tb_error($sformatf("hart %0d: response on slot %0d with no request", hart, s));
          end else begin
            latency = int'(cycle - start[s]) + 1;
            if (timed[s] && latency > lat_max_all) lat_max_all = latency;
            if (!timed[s] && latency > lat_max_store) lat_max_store = latency;
            if (timed[s] && latency > LAT_LIMIT) lat_over_limit++;
            if (lat_uncontended && local_read[s]) begin
              lat_local_n++;
              if (latency < lat_local_min) lat_local_min = latency;
              if (latency > lat_local_max) lat_local_max = latency;
            end
            if (lat_uncontended && remote_read[s]) begin
              lat_remote_n++;
              if (latency < lat_remote_min) lat_remote_min = latency;
              if (latency > lat_remote_max) lat_remote_max = latency;
            end
          end
          busy[s] = 0;
          age[s]  = 0;
        end
      end

      // REQUESTS
      // Address use: a read presented soon after the previous read took its
      // address from that read in the pointer-chasing test.
      if (m_data_req_valid && !presenting && addr_use_on && m_data_req_op == OP_READ) begin
        if (last_read_valid && cycle - last_read_cycle <= ADDR_USE_WINDOW) begin
          int gap;
          gap = int'(cycle - last_read_cycle);
          if (last_read_local) begin
            addr_use_local_n++;
            if (gap < addr_use_local_min) addr_use_local_min = gap;
            if (gap > addr_use_local_max) addr_use_local_max = gap;
          end else begin
            addr_use_remote_n++;
            if (gap < addr_use_remote_min) addr_use_remote_min = gap;
            if (gap > addr_use_remote_max) addr_use_remote_max = gap;
          end
        end
        last_read_valid = 1;
        last_read_cycle = cycle;
        last_read_local = default_tile(m_data_req_addr) == hart / 4;
      end
      if (m_data_req_valid && !presenting) present_start = cycle;
      presenting = m_data_req_valid && !m_data_req_ready;
      if (m_data_req_valid && m_data_req_ready) begin
        int s;
        s = int'(m_data_req_tag);
        if (busy[s]) begin
          rsp_errors++;
          tb_error($sformatf("hart %0d: slot %0d reused before its response", hart, s));
        end
        busy[s] = 1;
        core_slot_addr[hart][s] = m_data_req_addr;
        start[s] = present_start;
        timed[s] = (m_data_req_op != OP_WRITE);
        local_read[s] = (m_data_req_op == OP_READ) && m_data_req_addr[31:19] == WINDOW_BASE[31:19]
            && default_tile(m_data_req_addr) == hart / 4;
        remote_read[s] = (m_data_req_op == OP_READ) && m_data_req_addr[31:19] == WINDOW_BASE[31:19]
            && default_tile(m_data_req_addr) != hart / 4;
        age[s] = 0;
        lat_requests++;
        if (m_data_req_op == OP_WRITE && m_data_req_addr[31:20] == WINDOW_BASE[31:20]
            && m_data_req_addr[19:7] == SYNC_BAR[19:7] && m_data_req_addr[3:0] == 4'h4) begin
          arrival_open  = 1;
          arrival_cycle = cycle;
        end
      end
      for (int s = 0; s < 2; s++) if (busy[s]) age[s] = int'(cycle - start[s]) + 1;

      if (fence_i) fence_i_cycle = cycle;

      // EVENTS AND WFI
      // The exact case: the pulse reaches the core in the first cycle the WFI
      // sits in execute, which is where it would start to wait.
      if (event_pulse) begin
        event_cycle[hart] = cycle;
        if (trace_wfi_exec && !wfi_exec_q) wfi_same_cycle_hits++;
      end
      wfi_exec_q = trace_wfi_exec;
      if (trace_wfi_wait && !wfi_wait_q) wfi_enter_cycle[hart] = cycle;
      if (trace_wfi_wait) wfi_waited = 1;
      wfi_wait_q = trace_wfi_wait;
      if (trace_valid) trace_retired[hart]++;
      if (trace_valid && !trace_trap && trace_instr == WFI) begin
        wfi_retire_cycle[hart] = cycle;
        // A pulse that lands while the WFI is still in the pipeline, before
        // it starts to wait, is the same-cycle case of the barrier tests.
        if (!wfi_waited && event_cycle[hart] != 0 && cycle - event_cycle[hart] <= 3)
          wfi_inflight_hits++;
        // tri_sync registers the last arrival two cycles before the pulse
        // reaches the core (its pulse flop and the tile register).
        if (event_cycle[hart] != 0 && cycle - event_cycle[hart] < 64
            && wfi_waited && wfi_enter_cycle[hart] <= event_cycle[hart]) begin
          int release_cycles;
          release_cycles = int'(cycle - event_cycle[hart]) + 2;
          release_n++;
          if (release_cycles > release_max) release_max = release_cycles;
        end
        if (barrier_leave_on && arrival_open) begin
          barrier_leaves++;
          if (bar_release_cycle[hart] <= arrival_cycle) begin
            barrier_early_leaves++;
            tb_error($sformatf(
                     "hart %0d left WFI with no barrier release since its arrival at cycle %0d",
                     hart, arrival_cycle));
          end
        end
        arrival_open = 0;
        wfi_waited = 0;
      end
    end
  end

  // LATENCY BOUND
  for (genvar s = 0; s < 2; s++) begin : g_slot
    latency_bound :
    assert property (@(posedge clk) disable iff (!rst_n) !(busy[s] && timed[s] && age[s] > LAT_LIMIT))
    else tb_error($sformatf("hart %0d: slot %0d outstanding for %0d cycles", hart, s, age[s]));
  end

endmodule
