module tb_cluster #(
    parameter bit ENABLE_VECTOR = 1,
    parameter bit ENABLE_SECDED = 1,
    parameter bit ENABLE_PMP = 1
);
  import tri_tb_pkg::*;

  localparam int S_ID_W = 4;
  localparam int M_ID_W = 4;

  // HART REQUESTS (mailbox protocol shared with crt0 and tri_test.h)
  localparam int ACT_HOST_WRITE32 = 1;
  localparam int ACT_HOST_WRITE8 = 2;
  localparam int ACT_MEM_HOLD = 3;
  localparam int ACT_MEM_WRITE = 4;
  localparam int ACT_CHECK_HELD = 5;
  localparam int ACT_MEM_SLVERR = 7;
  localparam int ACT_MEM_DECERR = 8;
  localparam int ACT_IRQ_SET = 9;
  localparam int ACT_INJECT = 10;
  localparam int ACT_NONE = 11;
  localparam int ACT_REPORT = 12;
  localparam logic [19:0] MBOX_REQ_ADDR = MBOX + 20'h140;
  localparam logic [19:0] MBOX_REQ_DATA = MBOX + 20'h180;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [15:0] irq_external = '0;
  logic [1:0] irq_host_dma;
  logic irq_host_err;

  always #5 clk = ~clk;
  always @(negedge clk) cycle++;

  // The run starts as if rst_n had been low for many clock edges before time 0. Reset falls at
  // time 1, so that the edge clears the port reset flop, and the internal reset synchronizer,
  // which has no asynchronous clear, starts asserted instead of at its random value, which it
  // would keep up to the second clock edge.
  initial begin
    force dut.u_rst_sync.stage_reg = '0;
    #1 rst_n = 1'b0;
    @(negedge clk);
    release dut.u_rst_sync.stage_reg;
  end

  tri_axi_if #(
      .ID_W  (M_ID_W),
      .DATA_W(128)
  ) m_axi (
      .clk(clk)
  );
  tri_axi_if #(
      .ID_W  (S_ID_W),
      .DATA_W(64)
  ) s_axi (
      .clk(clk)
  );

  // DESIGN
  tri_cluster #(
      .WINDOW_BASE(WINDOW_BASE),
      .ENABLE_VECTOR(ENABLE_VECTOR),
      .ENABLE_SECDED(ENABLE_SECDED),
      .ENABLE_PMP(ENABLE_PMP),
      .S_AXI_ID_W(S_ID_W),
      .AGE_LIMIT(40)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .irq_external(irq_external),
      .irq_host_dma(irq_host_dma),
      .irq_host_err(irq_host_err),
      .m_axi_awid(m_axi.awid),
      .m_axi_awaddr(m_axi.awaddr),
      .m_axi_awlen(m_axi.awlen),
      .m_axi_awsize(m_axi.awsize),
      .m_axi_awburst(m_axi.awburst),
      .m_axi_awlock(m_axi.awlock),
      .m_axi_awcache(m_axi.awcache),
      .m_axi_awprot(m_axi.awprot),
      .m_axi_awvalid(m_axi.awvalid),
      .m_axi_awready(m_axi.awready),
      .m_axi_wdata(m_axi.wdata),
      .m_axi_wstrb(m_axi.wstrb),
      .m_axi_wlast(m_axi.wlast),
      .m_axi_wvalid(m_axi.wvalid),
      .m_axi_wready(m_axi.wready),
      .m_axi_bid(m_axi.bid),
      .m_axi_bresp(m_axi.bresp),
      .m_axi_bvalid(m_axi.bvalid),
      .m_axi_bready(m_axi.bready),
      .m_axi_arid(m_axi.arid),
      .m_axi_araddr(m_axi.araddr),
      .m_axi_arlen(m_axi.arlen),
      .m_axi_arsize(m_axi.arsize),
      .m_axi_arburst(m_axi.arburst),
      .m_axi_arlock(m_axi.arlock),
      .m_axi_arcache(m_axi.arcache),
      .m_axi_arprot(m_axi.arprot),
      .m_axi_arvalid(m_axi.arvalid),
      .m_axi_arready(m_axi.arready),
      .m_axi_rid(m_axi.rid),
      .m_axi_rdata(m_axi.rdata),
      .m_axi_rresp(m_axi.rresp),
      .m_axi_rlast(m_axi.rlast),
      .m_axi_rvalid(m_axi.rvalid),
      .m_axi_rready(m_axi.rready),
      .s_axi_awid(s_axi.awid),
      .s_axi_awaddr(s_axi.awaddr),
      .s_axi_awlen(s_axi.awlen),
      .s_axi_awsize(s_axi.awsize),
      .s_axi_awburst(s_axi.awburst),
      .s_axi_awlock(s_axi.awlock),
      .s_axi_awcache(s_axi.awcache),
      .s_axi_awprot(s_axi.awprot),
      .s_axi_awvalid(s_axi.awvalid),
      .s_axi_awready(s_axi.awready),
      .s_axi_wdata(s_axi.wdata),
      .s_axi_wstrb(s_axi.wstrb),
      .s_axi_wlast(s_axi.wlast),
      .s_axi_wvalid(s_axi.wvalid),
      .s_axi_wready(s_axi.wready),
      .s_axi_bid(s_axi.bid),
      .s_axi_bresp(s_axi.bresp),
      .s_axi_bvalid(s_axi.bvalid),
      .s_axi_bready(s_axi.bready),
      .s_axi_arid(s_axi.arid),
      .s_axi_araddr(s_axi.araddr),
      .s_axi_arlen(s_axi.arlen),
      .s_axi_arsize(s_axi.arsize),
      .s_axi_arburst(s_axi.arburst),
      .s_axi_arlock(s_axi.arlock),
      .s_axi_arcache(s_axi.arcache),
      .s_axi_arprot(s_axi.arprot),
      .s_axi_arvalid(s_axi.arvalid),
      .s_axi_arready(s_axi.arready),
      .s_axi_rid(s_axi.rid),
      .s_axi_rdata(s_axi.rdata),
      .s_axi_rresp(s_axi.rresp),
      .s_axi_rlast(s_axi.rlast),
      .s_axi_rvalid(s_axi.rvalid),
      .s_axi_rready(s_axi.rready)
  );

  // OUTSIDE DEVICES
  tri_axi_mem #(
      .ID_W  (M_ID_W),
      .DATA_W(128)
  ) mem (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (m_axi)
  );
  tri_axi_host #(
      .ID_W  (S_ID_W),
      .DATA_W(64)
  ) host (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (s_axi)
  );

  // CORE MONITORS
  bind tri_core tri_core_mon u_tb_core_mon (
      .clk(clk),
      .hart_id(hart_id),
      .rst_n(rst_n),
      .m_data_req_valid(m_data_req_valid),
      .m_data_req_ready(m_data_req_ready),
      .m_data_req_addr(m_data_req_addr),
      .m_data_req_op(m_data_req_op),
      .m_data_req_tag(m_data_req_tag),
      .m_data_rsp_valid(m_data_rsp_valid),
      .event_pulse(event_pulse),
      .fence_i(fence_i),
      .trace_valid(trace_valid),
      .trace_instr(trace_instr),
      .trace_trap(trace_trap),
      .trace_wfi_wait(trace_wfi_wait),
      .trace_wfi_exec(trace_wfi_exec)
  );

  // BARRIER RELEASES
  bind tri_sync tri_barrier_mon u_tb_barrier_mon (
      .clk(clk),
      .rst_n(rst_n),
      .bar_mask_reg(bar_mask_reg),
      .bar_gen_reg(bar_gen_reg)
  );

  // KERNEL TRACE
  // The gate-level build defines TRI_GATE_TOP to leave the monitors out, because they read
  // signals inside the vector unit and the core that a netlist in their place does not have.
  // A parameter would not do, since Verilator resolves their references before it elaborates.
`ifndef TRI_GATE_TOP
  if (ENABLE_VECTOR) begin : g_kernel_trace
    for (genvar h = 0; h < 16; h++) begin : g_hart
      tri_kernel_trace_mon #(
          .HART(h)
      ) u_mon (
          .clk  (clk),
          .rst_n(rst_n),
          .mtime(dut.mtime)
      );
    end
  end
`endif

  // TEST SETTINGS
  string test_name = "host_regs";
  string hex_path = "";
  string expect_path = "";
  string state_path = "";
  logic [31:0] entry = 32'h8000_0000;
  logic [15:0] hart_mask = 16'h0001;
  longint unsigned timeout = 150000;
  int poll = 200;  // cycles between mailbox polls
  logic [15:0] bar_mask = '0;
  logic [19:0] host_traffic = '0;
  bit host_traffic_on = 0;
  bit check_uncontended = 0;
  bit check_barrier = 0;
  bit check_latency = 0;
  bit check_addr_use = 0;
  bit check_wfi_exact = 0;
  longint unsigned seed = 1;
  tb_rng rng;

  // EXPECTATIONS FROM THE REFERENCE MODEL
  logic [31:0] exp_word_addr[$];
  logic [31:0] exp_word_value[$];
  logic [31:0] fill_addr[$];
  logic [31:0] fill_value[$];
  logic [31:0] region_value[$];  // {r, base, limit, ctrl} in groups of four
  logic [31:0] probe_addr[$];
  int probe_bank[$];
  int probe_row[$];
  int inject_bank = -1;
  logic [31:0] exp_ext_addr[$];  // external memory words after the DMA
  logic [31:0] exp_ext_value[$];
  // words whose every byte holds either its old or its new value (interrupted DMA)
  logic [31:0] either_addr[$];
  logic [31:0] either_old[$];
  logic [31:0] either_new[$];
  bit either_ext[$];
  // error or abort window: held B range, write range of the next descriptor,
  // the descriptor that should be prefetched
  bit window_set;
  logic [31:0] window_hold_lo, window_hold_hi, window_next_lo, window_next_hi, window_prefetch;
  int dma_start_channel[$];
  logic [31:0] dma_start_ptr[$];
  int dma_done_code[2] = '{-1, -1};
  logic [31:0] dma_done_ptr[2];
  bit dma_done_irq[2];
  logic [31:0] inject_mask, inject_check;
  int inject_count;

  bit program_done;
  int injections_applied;

  // CASE BOOKKEEPING
  int cases_passed, cases_failed;
  string case_name;

  task automatic begin_case(string name);
    case_name   = name;
    case_errors = 0;
    clear_stats();
    tb_info($sformatf("case %s", name));
  endtask

  task automatic end_case();
    if (case_errors == 0) begin
      cases_passed++;
      $display("CASE %s: PASS", case_name);
    end else begin
      cases_failed++;
      $display("CASE %s: FAIL (%0d errors)", case_name, case_errors);
    end
  endtask

  // WATCHDOG
  initial begin
    longint unsigned limit;
    void'($value$plusargs("timeout=%d", timeout));
    limit = timeout;
    wait (cycle >= limit);
    tb_error($sformatf("watchdog: %0d cycles", limit));
    end_case();
    $display("top: %0d passed, %0d failed", cases_passed, cases_failed);
    $fatal(1, "watchdog");
  end

  // RESET
  task automatic do_reset(int cycles = 8);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
  endtask

  // PROGRAM LOADING
  // Reads "objcopy -O verilog" output: external addresses go to the memory
  // model directly, window addresses are written by the host through s_axi,
  // as the SoC would before it enables the harts.
  task automatic load_hex(string path);
    int fd;
    string token;
    logic [31:0] addr;
    logic [31:0] run_addr;
    logic [7:0] run[$];
    int count;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return;
    end
    addr = 0;
    count = 0;
    run_addr = 0;
    while ($fscanf(
        fd, "%s", token
    ) == 1) begin
      if (token.getc(0) == "@") begin
        addr = token.substr(1, token.len() - 1).atohex();
      end else begin
        if (addr[31:20] == WINDOW_BASE[31:20]) begin
          if (run.size() > 0 && run_addr + run.size() != addr) begin
            while (run.size() % 4 != 0) run.push_back(8'h00);
            host.write_block(run_addr[19:0], run);
            run.delete();
          end
          if (run.size() == 0) run_addr = addr;
          run.push_back(8'(token.atohex()));
        end else begin
          mem.write_byte(addr, 8'(token.atohex()));
        end
        addr++;
        count++;
      end
    end
    $fclose(fd);
    // Sections are padded to whole words, so no load leaves a word partly
    // written (the scratchpad is undefined after power-up).
    while (run.size() % 4 != 0) run.push_back(8'h00);
    if (run.size() > 0) host.write_block(run_addr[19:0], run);
    tb_info($sformatf("loaded %0d bytes from %s", count, path));
  endtask

  task automatic load_expect(string path);
    int fd;
    string kind;
    logic [31:0] a, b, c, d;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      case (kind)
        "word": begin
          void'($fscanf(fd, "%h %h", a, b));
          exp_word_addr.push_back(a);
          exp_word_value.push_back(b);
        end
        "fill": begin
          void'($fscanf(fd, "%h %h", a, b));
          fill_addr.push_back(a);
          fill_value.push_back(b);
        end
        "region": begin
          void'($fscanf(fd, "%h %h %h %h", a, b, c, d));
          region_value.push_back(a);
          region_value.push_back(b);
          region_value.push_back(c);
          region_value.push_back(d);
        end
        "probe": begin
          void'($fscanf(fd, "%h %d %d", a, b, c));
          probe_addr.push_back(a);
          probe_bank.push_back(int'(b));
          probe_row.push_back(int'(c));
        end
        "extfill": begin
          void'($fscanf(fd, "%h %h", a, b));
          mem.write_word(a, b);
        end
        "ext": begin
          void'($fscanf(fd, "%h %h", a, b));
          exp_ext_addr.push_back(a);
          exp_ext_value.push_back(b);
        end
        "extor", "wordor": begin
          void'($fscanf(fd, "%h %h %h", a, b, c));
          either_addr.push_back(a);
          either_old.push_back(b);
          either_new.push_back(c);
          either_ext.push_back(kind == "extor");
        end
        "dmawindow": begin
          void'($fscanf(fd, "%h %h %h %h %h", window_hold_lo, window_hold_hi, window_next_lo,
                        window_next_hi, window_prefetch));
          window_set = 1;
        end
        "slverr": begin
          void'($fscanf(fd, "%h %h", a, b));
          mem.slverr_lo = a;
          mem.slverr_hi = b;
        end
        "dma": begin
          void'($fscanf(fd, "%d %h", a, b));
          dma_start_channel.push_back(int'(a));
          dma_start_ptr.push_back(b);
        end
        "dmadone": begin
          void'($fscanf(fd, "%d %h %h %d", a, b, c, d));
          dma_done_code[a[0]] = int'(b);
          dma_done_ptr[a[0]] = c;
          dma_done_irq[a[0]] = d[0];
        end
        "inject": begin
          void'($fscanf(fd, "%d %h %h %d", a, b, c, d));
          inject_bank  = int'(a);
          inject_mask  = b;
          inject_check = c;
          inject_count = int'(d);
        end
        default: begin
          tb_error($sformatf("%s: unknown directive %s", path, kind));
          break;
        end
      endcase
    end
    $fclose(fd);
  endtask

  // EXPECTATION HELPERS
  task automatic expect_reg(logic [19:0] offset, logic [31:0] value, logic [31:0] mask = '1,
                            string what = "");
    logic [31:0] got;
    host.read32(offset, got);
    if ((got & mask) !== (value & mask))
      tb_error($sformatf(
               "register %h %s: read %h, expected %h (mask %h)", offset, what, got, value, mask));
  endtask

  task automatic write_fills();
    logic [7:0] run[$];
    logic [31:0] run_addr;
    foreach (fill_addr[i]) begin
      if (run.size() > 0 && run_addr + run.size() != fill_addr[i]) begin
        host.write_block(run_addr[19:0], run);
        run.delete();
      end
      if (run.size() == 0) run_addr = fill_addr[i];
      for (int k = 0; k < 4; k++) run.push_back(fill_value[i][8*k+:8]);
    end
    if (run.size() > 0) host.write_block(run_addr[19:0], run);
  endtask

  task automatic write_regions();
    for (int i = 0; i + 3 < region_value.size(); i += 4) begin
      logic [19:0] base;
      base = CTRL_REGION + 20'(16 * region_value[i]);
      host.write32(base + 0, region_value[i+1]);
      host.write32(base + 4, region_value[i+2]);
      host.write32(base + 8, region_value[i+3]);
    end
  endtask

  // Compares the expected words with 64-bit INCR bursts over runs of
  // consecutive words.
  task automatic check_words();
    int i;
    int mismatches;
    mismatches = 0;
    i = 0;
    while (i < exp_word_addr.size()) begin
      int n;
      logic [7:0] bytes[$];
      logic [1:0] resp[$];
      logic [31:0] a;
      a = exp_word_addr[i];
      n = 1;
      while (i + n < exp_word_addr.size() && n < 32 && exp_word_addr[i+n] == a + 4 * n
             && a[2] == 0 && ((a + 4 * n) >> 12) == (a >> 12))
      n++;
      if (a[2] != 0 || n < 2) begin
        logic [31:0] got;
        host.read32(a[19:0], got);
        if (got !== exp_word_value[i]) begin
          mismatches++;
          tb_error($sformatf("word %h: read %h, expected %h", a, got, exp_word_value[i]));
        end
        i++;
      end else begin
        n = n & ~1;
        host.read(WINDOW_BASE | a, 3'd3, 8'(n / 2 - 1), BURST_INCR, bytes, 2, resp);
        foreach (resp[k])
        if (resp[k] != RESP_OKAY) tb_error($sformatf("burst read at %h: resp %0d", a, resp[k]));
        for (int k = 0; k < n; k++) begin
          logic [31:0] got;
          got = (bytes.size() >= 4 * k + 4) ?
              {bytes[4*k+3], bytes[4*k+2], bytes[4*k+1], bytes[4*k]} : 'x;
          if (got !== exp_word_value[i+k]) begin
            mismatches++;
            tb_error($sformatf("word %h: read %h, expected %h", a + 4 * k, got, exp_word_value[i+k]
                     ));
          end
        end
        i += n;
      end
    end
    tb_info($sformatf(
            "checked %0d words against the model, %0d mismatches", exp_word_addr.size(), mismatches
            ));
  endtask

  // Finds the model's bank for a probed word.
  function automatic int probe_index(logic [31:0] addr);
    foreach (probe_addr[i]) if (probe_addr[i] == addr) return i;
    return -1;
  endfunction

  // Arms an injection on the bank the model names for addr, rewrites the
  // word and waits until the bank has put it in its RAM.
  task automatic inject_word(logic [31:0] addr, logic [31:0] value, logic [31:0] mask,
                             logic [6:0] check, output bit applied);
    int p;
    logic [31:0] ctrl;
    applied = 0;
    p = probe_index(addr);
    if (p < 0) begin
      tb_error($sformatf("no model bank for %h", addr));
      return;
    end
    host.write32(CTRL_ECC_INJ_MASK, mask);
    host.write32(CTRL_ECC_INJ_CHECK, 32'(check));
    host.write32(CTRL_ECC_INJ_CTRL, 32'(probe_bank[p] << 8) | 32'h1);
    host.write32(addr[19:0], value);
    for (int tries = 0; tries < 40; tries++) begin
      host.read32(CTRL_ECC_INJ_CTRL, ctrl);
      if (!ctrl[0]) begin
        applied = 1;
        break;
      end
    end
    if (!applied) begin
      tb_error($sformatf(
               "injection on bank %0d never applied after a write to %h", probe_bank[p], addr));
      host.write32(CTRL_ECC_INJ_CTRL, 32'h0);
    end
  endtask

  // HELD READ RELEASE
  // A held read is let go a few cycles after the next FENCE.I of any hart,
  // so its stale data arrives after the FENCE.I.
  always @(posedge clk) begin
    if (mem.hold_on && fence_i_cycle > mem.hold_cycle && cycle >= fence_i_cycle + 4) begin
      tb_info("FENCE.I seen, held read released");
      mem.release_hold();
    end
  end

  // HART REQUESTS
  logic [7:0] served_seq[16];

  // Figures a program measures with rdcycle and reports (ACT_REPORT)
  function automatic string report_name(int code);
    case (code)
      1: return "vlse32.v into the hammered bank then lw from another bank, worst issue to result";
      2: return "vsuxei32.v into the hammered bank then amoadd.w.aqrl, worst issue to AMO result";
      3: return "amoadd.w.aqrl behind vsuxei32.v, worst issue to result (ordering wait and AMO)";
      4: return "lw from another bank behind vsuxei32.v, worst issue to result";
      5: return "end of the last hammer round, counted from reset";
      6: return "retirement hold of a fast-checked vle32.v, M mode with PMP off";
      7: return "retirement hold of vluxei32.v, M mode with PMP off";
      8: return "retirement hold of a fast-checked vle32.v, U mode under a granting PMP entry";
      9: return "retirement hold of vluxei32.v, U mode under a granting PMP entry";
      20: return "vsuxei32.v of rows 0 to 31 of bank 5 then lw from bank 2, other harts idle";
      21: return "vsuxei32.v of rows 0 to 31 of bank 5 then lw from bank 2, bank 5 hammered";
      22: return "vluxei32.v of rows 0 to 31 of bank 5 then sw to bank 3, other harts idle";
      23: return "vluxei32.v of rows 0 to 31 of bank 5 then sw to bank 3, bank 5 hammered";
      24: return "vluxei32.v of rows 0 to 31 of bank 5 then amoadd.w on bank 2, other harts idle";
      25: return "vluxei32.v of rows 0 to 31 of bank 5 then amoadd.w on bank 2, bank 5 hammered";
      26: return "vsse32.v half under a locked PMP entry then lw from bank 2, other harts idle";
      27: return "vsse32.v half under a locked PMP entry then lw from bank 2, bank 5 hammered";
      28: return "vsuxei32.v faulting at element 20 to trap entry, other harts idle";
      29: return "vsuxei32.v faulting at element 20 to trap entry, bank 5 hammered";
      30: return "vle32ff.v of row 0 then lw from bank 2, other harts idle";
      31: return "vle32ff.v of row 0 then lw from bank 2, bank 5 hammered";
      32: return "vsse32.v, vsuxei32.v to bank 6 then lw from bank 2, other harts idle";
      33: return "vsse32.v, vsuxei32.v to bank 6 then lw from bank 2, bank 5 hammered";
      34: return "vsse32.v, vsuxei32.v faulting at element 20 to trap entry, other harts idle";
      35: return "vsse32.v, vsuxei32.v faulting at element 20 to trap entry, bank 5 hammered";
      36: return "vsse32.v, vle32ff.v trimmed to 8 elements then csrr vl, other harts idle";
      37: return "vsse32.v, vle32ff.v trimmed to 8 elements then csrr vl, bank 5 hammered";
      38: return "vsse32.v, vle32.v, vsuxei32.v to bank 6 then lw from bank 2, other harts idle";
      39: return "vsse32.v, vle32.v, vsuxei32.v to bank 6 then lw from bank 2, bank 5 hammered";
      40: return "vsse32.v, vsuxei32.v to banks 6 and 7 then lw from bank 6, other harts idle";
      41: return "vsse32.v, vsuxei32.v to banks 6 and 7 then lw from bank 6, bank 5 hammered";
      42: return "vlse32.v, two vadd, vsuxei32.v to bank 6 then lw from bank 2, other harts idle";
      43: return "vlse32.v, two vadd, vsuxei32.v to bank 6 then lw from bank 2, bank 5 hammered";
      44: return "vlse32.v, four vmul, vsuxei32.v to bank 6 then lw from bank 2, other harts idle";
      45: return "vlse32.v, four vmul, vsuxei32.v to bank 6 then lw from bank 2, bank 5 hammered";
      46: return "vlse32.v, two slides, vsuxei32.v to bank 6 then lw from bank 2, other harts idle";
      47: return "vlse32.v, two slides, vsuxei32.v to bank 6 then lw from bank 2, bank 5 hammered";
      48: return "vlse32.v, two vadd, vsuxei32.v to bank 6 then sw to bank 3, other harts idle";
      49: return "vlse32.v, two vadd, vsuxei32.v to bank 6 then sw to bank 3, bank 5 hammered";
      50: return "vlse32.v, five vadd, vsuxei32.v to bank 6 then lw from bank 2, other harts idle";
      51: return "vlse32.v, five vadd, vsuxei32.v to bank 6 then lw from bank 2, bank 5 hammered";
      52: return "four vlse32.v, vsuxei32.v to bank 6 then lw from bank 2, other harts idle";
      53: return "four vlse32.v, vsuxei32.v to bank 6 then lw from bank 2, bank 5 hammered";
      54: return "three vlse32.v, vsuxei32.v to banks 6 and 7 then lw from bank 2, other harts idle";
      55: return "three vlse32.v, vsuxei32.v to banks 6 and 7 then lw from bank 2, bank 5 hammered";
      default: return $sformatf("report %0d", code);
    endcase
  endfunction

  task automatic serve_requests();
    logic [ 7:0] bytes[$];
    logic [ 1:0] resp [$];
    logic [31:0] req;
    logic [31:0] addr;
    logic [31:0] data;
    // One burst reads the sixteen request words.
    host.read(WINDOW_BASE | 32'(MBOX_HART_REQ), 3'd3, 8'd7, BURST_INCR, bytes, 3, resp);
    if (bytes.size() != 64) return;
    for (int h = 0; h < 16; h++) begin
      req = {bytes[4*h+3], bytes[4*h+2], bytes[4*h+1], bytes[4*h]};
      if (!hart_mask[h] || req == 0 || req[31:24] == served_seq[h]) continue;
      host.read32(MBOX_REQ_ADDR + 20'(4 * h), addr);
      host.read32(MBOX_REQ_DATA + 20'(4 * h), data);
      case (int'(req[7:0]))
        ACT_HOST_WRITE32: host.write32(addr[19:0], data);
        ACT_HOST_WRITE8: begin
          logic [1:0] r;
          host.write(addr, 3'd0, 8'd0, BURST_INCR, '{data[7:0]}, 4, r);
          if (r != RESP_OKAY) tb_error($sformatf("host byte write %h: resp %0d", addr, r));
        end
        ACT_MEM_HOLD: begin
          mem.clear_log();
          mem.hold(addr, addr + 32);
        end
        ACT_MEM_WRITE: mem.write_word(addr, data);
        ACT_CHECK_HELD: begin
          if (mem.reads_pending_in(addr, addr + 32) == 0)
            tb_error($sformatf(
                     "no read of line %h in flight before FENCE.I (reads seen %0d)",
                     addr,
                     mem.reads_in(
                         addr, addr + 32
                     )
                     ));
          else tb_info($sformatf("read of line %h held in the memory model", addr));
        end
        ACT_MEM_SLVERR: begin
          mem.slverr_lo = addr;
          mem.slverr_hi = addr + 32;
        end
        ACT_MEM_DECERR: begin
          mem.decerr_lo = addr;
          mem.decerr_hi = addr + 32;
        end
        ACT_IRQ_SET:
        irq_external = data[0] ? irq_external | addr[15:0] : irq_external & ~addr[15:0];
        ACT_INJECT: begin
          bit applied;
          logic [31:0] value;
          host.read32(addr[19:0], value);
          inject_word(addr, value, data, 7'd0, applied);
        end
        ACT_NONE: ;
        // Codes from 20 on are the access and trap times of vidx_hammer.
        ACT_REPORT:
        $display("%s hart %0d, %s: %0d cycles", addr >= 20 ? "LATENCY" : "ORDER", h,
                 report_name(int'(addr)), data);
        default: tb_error($sformatf("hart %0d: unknown request %h", h, req));
      endcase
      served_seq[h] = req[31:24];
      host.write32(MBOX_TB_ACK + 20'(4 * h), 32'(req[31:24]));
    end
  endtask

  // BACKGROUND HOST TRAFFIC
  // FIXED bursts hammer one word, INCR bursts sweep the next 4 KiB. The
  // expected data is what this thread wrote, since no hart touches it.
  task automatic host_traffic_loop();
    logic [7:0] shadow[logic [31:0]];
    int n;
    int resets;
    n = 0;
    resets = host.resets;
    while (!program_done && host.resets == resets) begin
      logic [7:0] bytes[$];
      logic [7:0] got[$];
      logic [1:0] resp;
      logic [1:0] resps[$];
      logic [31:0] a;
      logic [7:0] len;
      int last;
      a   = WINDOW_BASE | 32'(host_traffic);
      len = 8'(rng.below(16));
      bytes.delete();
      for (int k = 0; k < 4 * (int'(len) + 1); k++) bytes.push_back(8'(rng.next()));
      host.write(a, 3'd2, len, BURST_FIXED, bytes, 5, resp);
      if (host.resets != resets) break;
      if (resp != RESP_OKAY) tb_error($sformatf("host traffic write %h: resp %0d", a, resp));
      last = 4 * int'(len);
      for (int k = 0; k < 4; k++) shadow[a+k] = bytes[last+k];
      host.read(a, 3'd2, 8'd3, BURST_FIXED, got, 6, resps);
      if (host.resets != resets) break;
      for (int k = 0; k < got.size(); k++)
      if (got[k] !== shadow[a+(k%4)])
        tb_error($sformatf(
                 "host traffic read %h beat %0d: %h, expected %h", a, k / 4, got[k], shadow[a+(k%4)]
                 ));
      a = (WINDOW_BASE | 32'((host_traffic & ~20'h7F) + 20'h1000)) + 32'(128 * rng.below(31));
      bytes.delete();
      for (int k = 0; k < 128; k++) bytes.push_back(8'(rng.next()));
      host.write(a, 3'd3, 8'd15, BURST_INCR, bytes, 7, resp);
      if (host.resets != resets) break;
      for (int k = 0; k < 128; k++) shadow[a+k] = bytes[k];
      host.read(a, 3'd3, 8'd15, BURST_INCR, got, 8, resps);
      if (host.resets != resets) break;
      for (int k = 0; k < got.size(); k++)
      if (got[k] !== shadow[a+k])
        tb_error($sformatf("host traffic read %h: %h, expected %h", a + k, got[k], shadow[a+k]));
      n++;
    end
    tb_info($sformatf("host traffic: %0d rounds", n));
  endtask

  // Re-arms the injection whenever the bank has used the previous one.
  task automatic inject_loop();
    logic [31:0] ctrl;
    host.write32(CTRL_ECC_INJ_MASK, inject_mask);
    host.write32(CTRL_ECC_INJ_CHECK, inject_check);
    while (!program_done && injections_applied < inject_count) begin
      host.write32(CTRL_ECC_INJ_CTRL, 32'(inject_bank << 8) | 32'h1);
      do begin
        repeat (20) @(posedge clk);
        host.read32(CTRL_ECC_INJ_CTRL, ctrl);
      end while (ctrl[0] && !program_done);
      if (!ctrl[0]) injections_applied++;
    end
    host.write32(CTRL_ECC_INJ_CTRL, 32'h0);
    tb_info($sformatf("injections applied on bank %0d: %0d", inject_bank, injections_applied));
  endtask

  // PROGRAM RUN
  task automatic start_program();
    logic [7:0] zeros[$];
    for (int k = 0; k < 512; k++) zeros.push_back(8'h00);
    host.write_block(MBOX, zeros);
    for (int h = 0; h < 16; h++) served_seq[h] = 0;
    write_regions();
    if (hex_path != "") load_hex(hex_path);
    write_fills();
    for (int b = 0; b < 8; b++)
      if (bar_mask != 0) host.write32(SYNC_BAR + 20'(16 * b), 32'(bar_mask));
    for (int h = 0; h < 16; h++) if (hart_mask[h]) host.write32(CTRL_BOOT_ADDR + 20'(4 * h), entry);
    program_done = 0;
    lat_uncontended = check_uncontended;
    host.write32(CTRL_FETCH_EN, 32'(hart_mask));
  endtask

  task automatic wait_program();
    logic [7:0] bytes[$];
    logic [1:0] resp[$];
    logic [31:0] status[16];
    bit done;
    do begin
      repeat (poll) @(posedge clk);
      serve_requests();
      // A held read that blocks the hart is let go so the run can end.
      if (mem.hold_on && cycle - mem.hold_cycle > 20000) begin
        tb_error("held read still held long after the program started (no FENCE.I seen)");
        mem.release_hold();
      end
      host.read(WINDOW_BASE | 32'(MBOX_STATUS), 3'd3, 8'd7, BURST_INCR, bytes, 3, resp);
      done = (bytes.size() == 64);
      for (int h = 0; h < 16; h++) begin
        status[h] = done ? {bytes[4*h+3], bytes[4*h+2], bytes[4*h+1], bytes[4*h]} : 0;
        if (hart_mask[h] && status[h] == 0) done = 0;
      end
    end while (!done);
    program_done = 1;
    lat_uncontended = 0;
    if (state_path != "") write_state(state_path);
    for (int h = 0; h < 16; h++) begin
      logic [31:0] value;
      if (!hart_mask[h]) continue;
      host.read32(MBOX_VALUE + 20'(4 * h), value);
      if (status[h] != MBOX_PASS)
        tb_error($sformatf("hart %0d reported %h (value %h)", h, status[h], value));
    end
  endtask

  // FINAL STATE
  // The areas that tri_finish writes, read back for the comparison with
  // Spike's final state of each hart
  task automatic write_state(string path);
    int fd;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return;
    end
    for (int h = 0; h < 16; h++) begin
      if (!hart_mask[h]) continue;
      for (int offset = 0; offset < STATE_BYTES; offset += 128) begin
        logic [7:0] bytes[$];
        logic [1:0] resp[$];
        logic [31:0] a;
        a = WINDOW_BASE | 32'(STATE_BASE) | 32'(STATE_STRIDE * h + offset);
        host.read(a, 3'd3, 8'd15, BURST_INCR, bytes, 2, resp);
        foreach (resp[k])
        if (resp[k] != RESP_OKAY) tb_error($sformatf("state read at %h: resp %0d", a, resp[k]));
        for (int k = 0; k < 32; k++)
        if (bytes.size() >= 4 * k + 4)
          $fdisplay(fd, "word %h %h", a + 32'(4 * k),
                    {bytes[4*k+3], bytes[4*k+2], bytes[4*k+1], bytes[4*k]});
      end
    end
    $fclose(fd);
  endtask

  task automatic run_program();
    start_program();
    fork
      wait_program();
      if (host_traffic_on) host_traffic_loop();
      if (inject_bank >= 0) inject_loop();
    join
    if (exp_word_addr.size() > 0) check_words();
    report_monitors();
    report_rate();
  endtask

  // MULTIPLY-ACCUMULATE RATE
  // Every hart stores four mtime stamps per run at rate_stamps + 16 rate_runs h
  // + 16 r: its start, the end of its horizontal pass, its start of the
  // vertical pass and its finish. A run's rate counts rate_macs over the cycles
  // from its first start to its last finish, against 4 MACs per hart and
  // cycle. With two runs the first runs on cold instruction caches, and only
  // the last run is held to the target.
  localparam int PEAK_MACS = 64;
  localparam int MAX_RUNS = 2;

  task automatic report_rate();
    int macs;
    int target;
    int runs;
    logic [19:0] stamps;
    logic [31:0] stamp[16][MAX_RUNS][4];
    logic [31:0] first[4];
    logic [31:0] last[4];
    longint unsigned span;
    real percent;
    string name;
    macs = 0;
    target = 0;
    runs = 1;
    stamps = '0;
    void'($value$plusargs("rate_macs=%d", macs));
    void'($value$plusargs("rate_target=%d", target));
    void'($value$plusargs("rate_stamps=%h", stamps));
    void'($value$plusargs("rate_runs=%d", runs));
    if (macs == 0) return;
    if (runs < 1 || runs > MAX_RUNS) begin
      tb_error($sformatf("rate_runs=%0d outside 1 to %0d", runs, MAX_RUNS));
      return;
    end
    for (int h = 0; h < 16; h++) begin
      if (!hart_mask[h]) continue;
      for (int r = 0; r < runs; r++) begin
        for (int k = 0; k < 4; k++) begin
          host.read32(stamps + 20'(16 * runs * h + 16 * r + 4 * k), stamp[h][r][k]);
          if (k > 0 && stamp[h][r][k] < stamp[h][r][k-1])
            tb_error($sformatf("hart %0d run %0d: stamp %0d (%0d) before stamp %0d", h, r, k,
                               stamp[h][r][k], k - 1));
        end
        if (r > 0 && stamp[h][r][0] < stamp[h][r-1][3])
          tb_error($sformatf("hart %0d: run %0d starts before run %0d ends", h, r, r - 1));
      end
    end

    for (int r = 0; r < runs; r++) begin
      if (runs == 1) name = "";
      else if (r == runs - 1) name = "warm ";
      else name = "cold ";
      for (int k = 0; k < 4; k++) begin
        first[k] = '1;
        last[k]  = '0;
        for (int h = 0; h < 16; h++) begin
          if (!hart_mask[h]) continue;
          if (stamp[h][r][k] < first[k]) first[k] = stamp[h][r][k];
          if (stamp[h][r][k] > last[k]) last[k] = stamp[h][r][k];
        end
      end
      span = 64'(last[3] - first[0]);
      if (span == 0) begin
        tb_error($sformatf("run %0d: no cycles between the first start and the last finish", r));
        continue;
      end
      percent = 100.0 * real'(macs) / (real'(PEAK_MACS) * real'(span));
      $display("RATE %shorizontal pass: %0d cycles from the first start to the last end", name,
               last[1] - first[0]);
      $display("RATE %sbarrier: last end of the horizontal pass to the last vertical start: %0d cycles",
               name, last[2] - last[1]);
      $display("RATE %svertical pass: %0d cycles from the first vertical start to the last finish",
               name, last[3] - first[2]);
      if (tri_kernel_trace_pkg::kernel_trace::enabled) begin
        for (int h = 0; h < 16; h++) begin
          if (hart_mask[h])
            tri_kernel_trace_pkg::kernel_trace::report_hart(name, h, stamp[h][r], first[0],
                                                            last[3]);
        end
      end
      if (r == runs - 1) begin
        $display("RATE %skernel: %0d MACs over %0d cycles, %0.1f%% of %0d MACs per cycle (target %0d%%)",
                 name, macs, span, percent, PEAK_MACS, target);
        if (percent < real'(target))
          tb_error($sformatf("MAC rate %0.1f%% below %0d%%", percent, target));
      end else begin
        $display("RATE %skernel: %0d MACs over %0d cycles, %0.1f%% of %0d MACs per cycle", name,
                 macs, span, percent, PEAK_MACS);
      end
    end
  endtask

  task automatic report_monitors();
    logic [31:0] count;
    tb_info($sformatf(
            "core ports: %0d requests, worst load/AMO latency %0d cycles, worst store %0d",
            lat_requests,
            lat_max_all,
            lat_max_store
            ));
    if (lat_over_limit != 0)
      tb_error($sformatf("%0d loads or AMOs over %0d cycles", lat_over_limit, LAT_LIMIT));
    if (rsp_errors != 0) tb_error($sformatf("%0d response errors at core ports", rsp_errors));
    if (check_latency) begin
      $display("LATENCY worst scalar load or AMO under contention: %0d cycles (bound %0d)",
               lat_max_all, LAT_LIMIT);
      if (lat_requests == 0) tb_error("no core requests seen");
    end
    if (check_uncontended) begin
      $display("LATENCY load-to-use own tile: min %0d max %0d over %0d loads (target 2)",
               lat_local_min, lat_local_max, lat_local_n);
      $display("LATENCY load-to-use remote tile: min %0d max %0d over %0d loads (target 5)",
               lat_remote_min, lat_remote_max, lat_remote_n);
      if (lat_local_n == 0 || lat_local_max > 2) tb_error("own-tile load-to-use above 2");
      if (lat_remote_n == 0 || lat_remote_max > 5) tb_error("remote load-to-use above 5");
    end
    if (check_addr_use) begin
      $display("LATENCY address use own tile: min %0d max %0d over %0d loads (target 3)",
               addr_use_local_min, addr_use_local_max, addr_use_local_n);
      $display("LATENCY address use remote tile: min %0d max %0d over %0d loads (target 6)",
               addr_use_remote_min, addr_use_remote_max, addr_use_remote_n);
      if (addr_use_local_n == 0 || addr_use_local_min != 3 || addr_use_local_max != 3)
        tb_error("own-tile address use is not 3");
      if (addr_use_remote_n == 0 || addr_use_remote_min != 6 || addr_use_remote_max != 6)
        tb_error("remote address use is not 6");
    end
    if (check_wfi_exact) begin
      $display("BARRIER pulse in the first cycle of a WFI in execute: %0d", wfi_same_cycle_hits);
      if (wfi_same_cycle_hits == 0)
        tb_error("no release landed in the cycle a WFI starts to wait");
    end
    if (barrier_leave_on) begin
      $display("BARRIER leaves: %0d WFIs retired after an arrival over %0d releases, %0d without a release after the arrival",
               barrier_leaves, barrier_releases, barrier_early_leaves);
      if (barrier_leaves == 0) tb_error("no WFI retired after a barrier arrival");
    end
    if (check_barrier) begin
      $display("BARRIER release: worst %0d cycles over %0d waiting WFIs (target 4)", release_max,
               release_n);
      $display("BARRIER pulse in the cycle WFI starts waiting: %0d, while WFI in flight: %0d",
               wfi_same_cycle_hits, wfi_inflight_hits);
      if (release_n == 0 || release_max > 4) tb_error("barrier release above 4 cycles");
      if (wfi_same_cycle_hits + wfi_inflight_hits == 0)
        tb_error("no barrier completed while a hart was entering WFI");
    end
    if (inject_bank >= 0) begin
      host.read32(CTRL_ECC_CE_COUNT, count);
      tb_info($sformatf("ECC_CE_COUNT %0d after %0d injections", count, injections_applied));
      // An injected RAM copy that is overwritten before it is read from the
      // RAM (an AMO's write-back forwarded to the next access) is never
      // corrected, so only some correction is required.
      if (injections_applied == 0) tb_error("no injection was applied");
      if (count == 0) tb_error("no corrected read after the injections");
      expect_reg(CTRL_ECC_UE_COUNT, 0, '1, "no uncorrectable reads");
    end
  endtask

  `include "tb_cluster_tests.svh"
  `include "tb_dma_tests.svh"
  `include "tb_debug_smoke.svh"
  `include "tb_debug.svh"
  `include "tb_debug_tests.svh"
  `include "tb_debug_trig_tests.svh"
  `include "tb_debug_reset_tests.svh"
  `include "tb_debug_cover_tests.svh"
  `include "tb_debug_gate_tests.svh"

  // TEST SELECTION
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("hex=%s", hex_path));
    void'($value$plusargs("expect=%s", expect_path));
    void'($value$plusargs("state_log=%s", state_path));
    void'($value$plusargs("entry=%h", entry));
    void'($value$plusargs("harts=%h", hart_mask));
    void'($value$plusargs("bar_mask=%h", bar_mask));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("poll=%d", poll));
    if ($value$plusargs("host_traffic=%h", host_traffic)) host_traffic_on = 1;
    check_uncontended = $test$plusargs("check_uncontended");
    check_barrier = $test$plusargs("check_barrier");
    check_latency = $test$plusargs("check_latency");
    check_addr_use = $test$plusargs("check_addr_use");
    check_wfi_exact = $test$plusargs("check_wfi_exact");
    barrier_leave_on = $test$plusargs("check_barrier_leave");
    addr_use_on = check_addr_use;
    rng = new(seed);
    if (expect_path != "") load_expect(expect_path);

    do_reset();
    begin_case(test_name);
`ifdef TRI_GATE_TOP
    if ($test$plusargs("kernel_trace"))
      tb_error("+kernel_trace given, but the gate-level build has no kernel trace monitors");
`endif
    case (test_name)
      "host_regs": test_host_regs();
      "host_bursts": test_host_bursts();
      "program": run_program();
      "addr_probe": test_addr_probe();
      "secded": test_secded();
      "reset": test_reset();
      "reset_edge_ram": test_reset_edge_ram();
      "dma": test_dma();
      "dma_abort_ecc": test_dma_abort_ecc();
      "dma_window": test_dma_window();
      "dma_held": test_dma_held();
      "dbg_smoke": test_dbg_smoke();
      "dbg_halt": test_dbg_halt();
      "dbg_abstract": test_dbg_abstract();
      "dbgt_step", "dbgt_trig", "dbgt_ebreak", "dbgt_swbp", "dbgt_sba", "dbgt_sba_err",
          "dbgt_progbuf", "dbgt_pbvec", "dbgt_pberr", "dbgt_autoexec":
      test_dbgt(test_name);
      "dbgr_trap": test_dbgr_trap();
      "dbgr_irq": test_dbgr_irq();
      "dbgr_trigger": test_dbgr_trigger();
      "dbgr_loads": test_dbgr_loads();
      "dbgr_divide": test_dbgr_divide();
      "dbgr_vector": test_dbgr_vector();
      "dbgr_requests": test_dbgr_requests();
      "dbgr_kernel_wfi": test_dbgr_kernel_wfi();
      "dbgr_dmactive": test_dbgr_dmactive();
      "dbgr_dmactive_vector": test_dbgr_dmactive_vector();
      "dbgr_reset_held": test_dbgr_reset_held();
      "dbgr_reset_pulse": test_dbgr_reset_pulse();
      "dbgr_reset_halt": test_dbgr_reset_halt();
      "dbgr_reset_edge": test_dbgr_reset_edge();
      "dbgr_step": test_dbgr_step();
      "dbgc_cancel", "dbgc_reset_command": test_dbgc(test_name);
      "dbg_gate": test_dbg_gate();
      default: tb_error($sformatf("unknown test %s", test_name));
    endcase
    end_case();
    $display("top: %0d passed, %0d failed", cases_passed, cases_failed);
    $finish;
  end

endmodule
