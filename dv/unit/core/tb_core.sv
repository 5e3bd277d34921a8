// Core-level testbench with behavioural fetch, data and interrupt responders.
`include "tri_defs.vh"

module tb_core #(
    parameter int ENABLE_PMP = 1,
    parameter int ENABLE_VECTOR = 1,
    parameter int ENABLE_VLSU = 0
);

  localparam logic [31:0] WINDOW_BASE = `TRI_WINDOW_BASE_DEFAULT;
  localparam logic [31:0] CODE_BASE = 32'h8000_0000;
  localparam int CODE_WORDS = 262144;
  localparam int SPM_WORDS = 131072;
  localparam logic [31:0] DEFAULT_TOHOST = 32'h1007_FF00;

  // window offsets
  localparam logic [19:0] REGS_OFS = 20'h8_0000;
  localparam logic [19:0] REGS_END = 20'h8_3000;
  localparam logic [19:0] ERR_OFS = 20'h7_E000;
  localparam logic [19:0] ERR_END = 20'h7_F000;

  // testbench registers
  localparam logic [19:0] TB_IRQ_EXT = 20'h8_0F00;
  localparam logic [19:0] TB_IRQ_DMA = 20'h8_0F04;
  localparam logic [19:0] TB_EVENT_DELAY = 20'h8_0F08;
  localparam logic [19:0] TB_EXT_DELAY = 20'h8_0F0C;
  localparam logic [19:0] TB_PATCH_ADDR = 20'h8_0F10;
  localparam logic [19:0] TB_PATCH_DATA = 20'h8_0F14;
  localparam logic [19:0] SYNC_MTIME_LO = 20'h8_1000;
  localparam logic [19:0] SYNC_MTIME_HI = 20'h8_1004;
  localparam logic [19:0] SYNC_EVENT_SEND = 20'h8_1010;
  localparam logic [19:0] SYNC_MSIP = 20'h8_1100;
  localparam logic [19:0] SYNC_MTIMECMP_LO = 20'h8_1200;
  localparam logic [19:0] SYNC_MTIMECMP_HI = 20'h8_1204;

  // fetch error lines
  localparam logic [31:0] FETCH_ERR_BASE = 32'h8007_F000;
  localparam logic [31:0] FETCH_ERR_END = 32'h8008_0000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint unsigned cycle = 0;
  int errors = 0;

  // PLUSARGS
  string code_file, data_file, store_log_file, test_name;
  logic [31:0] boot_addr_value;
  logic [31:0] tohost_addr;
  longint unsigned max_cycles;
  int fetch_ready_low_pct, fetch_miss_pct, fetch_miss_max;
  int data_ready_low_pct, local_extra_pct, local_extra_max;
  int remote_min, remote_max, regs_min, regs_max;
  int fetch_enable_delay;
  int irq_random;
  int irq_gap = 0;
  int store_log_fd = 0;

  initial begin
    if (!$value$plusargs("code=%s", code_file)) code_file = "";
    if (!$value$plusargs("data=%s", data_file)) data_file = "";
    if (!$value$plusargs("store_log=%s", store_log_file)) store_log_file = "";
    if (!$value$plusargs("name=%s", test_name)) test_name = "builtin";
    if (!$value$plusargs("boot=%h", boot_addr_value)) boot_addr_value = CODE_BASE;
    if (!$value$plusargs("tohost=%h", tohost_addr)) tohost_addr = DEFAULT_TOHOST;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("fetch_ready_low=%d", fetch_ready_low_pct)) fetch_ready_low_pct = 10;
    if (!$value$plusargs("fetch_miss=%d", fetch_miss_pct)) fetch_miss_pct = 10;
    if (!$value$plusargs("fetch_miss_max=%d", fetch_miss_max)) fetch_miss_max = 20;
    if (!$value$plusargs("data_ready_low=%d", data_ready_low_pct)) data_ready_low_pct = 10;
    if (!$value$plusargs("local_extra=%d", local_extra_pct)) local_extra_pct = 10;
    if (!$value$plusargs("local_extra_max=%d", local_extra_max)) local_extra_max = 6;
    if (!$value$plusargs("remote_min=%d", remote_min)) remote_min = 4;
    if (!$value$plusargs("remote_max=%d", remote_max)) remote_max = 12;
    if (!$value$plusargs("regs_min=%d", regs_min)) regs_min = 6;
    if (!$value$plusargs("regs_max=%d", regs_max)) regs_max = 14;
    if (!$value$plusargs("fetch_enable_delay=%d", fetch_enable_delay)) fetch_enable_delay = 3;
    if (!$value$plusargs("irq_random=%d", irq_random)) irq_random = 0;
    if (store_log_file != "") store_log_fd = $fopen(store_log_file, "w");
  end

  function automatic int unsigned chance(int pct);
    return ($urandom_range(99) < pct) ? 1 : 0;
  endfunction

  // DUT
  logic                   fetch_enable;
  logic                   m_fetch_req_valid;
  logic                   m_fetch_req_ready;
  logic                   fetch_ready_reg;
  logic [           31:0] m_fetch_req_addr;
  logic                   m_fetch_rsp_valid;
  logic [`TRI_LINE_W-1:0] m_fetch_rsp_data;
  logic                   m_fetch_rsp_err;
  logic                   fence_i;
  logic                   m_data_req_valid;
  logic                   m_data_req_ready;
  logic                   data_ready_reg;
  logic [           31:0] m_data_req_addr;
  logic [  `TRI_OP_W-1:0] m_data_req_op;
  logic [            3:0] m_data_req_be;
  logic [           31:0] m_data_req_wdata;
  logic                   m_data_req_tag;
  logic [            1:0] m_data_rsp_valid;
  logic [           63:0] m_data_rsp_data;
  logic [            1:0] m_data_rsp_err;
  logic                   irq_software;
  logic                   irq_timer;
  logic                   irq_external;
  logic                   irq_dma;
  logic                   event_pulse;
  logic [           63:0] mtime;
  logic [`TRI_PERF_W-1:0] perf_event;
  logic                   buserr_valid;
  logic [           31:0] buserr_addr;
  logic                   m_vec_req_valid;
  logic [           31:0] m_vec_req_instr;
  logic [           31:0] m_vec_req_rs1;
  logic [           31:0] m_vec_req_rs2;
  logic [           31:0] m_vec_req_vtype;
  logic [           31:0] m_vec_req_vl;
  logic [           31:0] m_vec_req_vstart;
  logic [            1:0] m_vec_req_vxrm;
  logic                   m_vec_req_checked;
  logic                   m_vec_credit;
  logic                   m_vec_rsp_valid;
  logic [           31:0] m_vec_rsp_data;
  logic                   m_vec_sat;
  logic                   m_vec_idle;
  logic                   m_vec_check_valid;
  logic                   m_vec_check_fault;
  logic                   m_vec_check_trim;
  logic                   m_vec_check_misaligned;
  logic [           31:0] m_vec_check_vstart;
  logic [           31:0] m_vec_check_tval;
  logic                   m_vec_done_valid;
  logic                   m_vec_range_valid;
  logic [           31:0] m_vec_range_first;
  logic [           31:0] m_vec_range_last;
  logic                   m_vec_probe_valid;
  logic [           29:0] m_vec_probe_word;
  logic                   m_vec_probe_store;
  logic                   m_vec_probe_done;
  logic                   m_vec_probe_hit;
  logic                   m_vec_buserr_valid;
  logic [           31:0] m_vec_buserr_addr;
  logic [           63:0] pmp_cfg;
  logic [          255:0] pmp_addr;
  logic                   pmp_machine;
  logic                   dbg_halt_req = 1'b0;
  logic                   dbg_resume_req = 1'b0;
  logic                   dbg_reset_halt = 1'b0;
  logic                   dbg_stop = 1'b0;
  logic                   dbg_cmd_start = 1'b0;
  logic                   dbg_cmd_abort = 1'b0;
  logic [           31:0] dbg_cmd_data0 = 32'd0;
  logic [           31:0] dbg_cmd_data1 = 32'd0;
  logic                   dbg_fetch_rsp_valid;
  logic                   dbg_fetch_rsp_err;
  logic [`TRI_LINE_W-1:0] dbg_fetch_rsp_data;
  logic                   dbg_start_held = 1'b0;  // halted before the first fetch

  tri_core #(
      .WINDOW_BASE(WINDOW_BASE),
      .ENABLE_PMP(ENABLE_PMP),
      .ENABLE_VECTOR(ENABLE_VECTOR),
      .ENABLE_VLSU(ENABLE_VLSU)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .hart_id(4'd0),
      .boot_addr(boot_addr_value),
      .fetch_enable(fetch_enable),
      .m_fetch_req_valid(m_fetch_req_valid),
      .m_fetch_req_ready(m_fetch_req_ready),
      .m_fetch_req_addr(m_fetch_req_addr),
      .m_fetch_rsp_valid(m_fetch_rsp_valid),
      .m_fetch_rsp_data(m_fetch_rsp_data),
      .m_fetch_rsp_err(m_fetch_rsp_err),
      .fence_i(fence_i),
      .m_data_req_valid(m_data_req_valid),
      .m_data_req_ready(m_data_req_ready),
      .m_data_req_addr(m_data_req_addr),
      .m_data_req_op(m_data_req_op),
      .m_data_req_be(m_data_req_be),
      .m_data_req_wdata(m_data_req_wdata),
      .m_data_req_tag(m_data_req_tag),
      .m_data_req_dest(),
      .m_data_req_index(),
      .m_map_addr(),
      .m_map_dest(`TRI_DEST_BANK),
      .m_map_index({`TRI_INDEX_W{1'b0}}),
      .m_data_rsp_valid(m_data_rsp_valid),
      .m_data_rsp_data(m_data_rsp_data),
      .m_data_rsp_err(m_data_rsp_err),
      .irq_software(irq_software),
      .irq_timer(irq_timer),
      .irq_external(irq_external),
      .irq_dma(irq_dma),
      .event_pulse(event_pulse),
      .mtime(mtime),
      .perf_event(perf_event),
      .buserr_valid(buserr_valid),
      .buserr_addr(buserr_addr),
      .m_vec_req_valid(m_vec_req_valid),
      .m_vec_req_instr(m_vec_req_instr),
      .m_vec_req_rs1(m_vec_req_rs1),
      .m_vec_req_rs2(m_vec_req_rs2),
      .m_vec_req_vtype(m_vec_req_vtype),
      .m_vec_req_vl(m_vec_req_vl),
      .m_vec_req_vstart(m_vec_req_vstart),
      .m_vec_req_vxrm(m_vec_req_vxrm),
      .m_vec_req_checked(m_vec_req_checked),
      .m_vec_credit(m_vec_credit),
      .m_vec_rsp_valid(m_vec_rsp_valid),
      .m_vec_rsp_data(m_vec_rsp_data),
      .m_vec_sat(m_vec_sat),
      .m_vec_idle(m_vec_idle),
      .m_vec_check_valid(m_vec_check_valid),
      .m_vec_check_fault(m_vec_check_fault),
      .m_vec_check_trim(m_vec_check_trim),
      .m_vec_check_misaligned(m_vec_check_misaligned),
      .m_vec_check_vstart(m_vec_check_vstart),
      .m_vec_check_tval(m_vec_check_tval),
      .m_vec_done_valid(m_vec_done_valid),
      .m_vec_range_valid(m_vec_range_valid),
      .m_vec_range_store(1'b0),
      .m_vec_range_indexed(1'b0),
      .m_vec_range_first(m_vec_range_first),
      .m_vec_range_last(m_vec_range_last),
      .m_vec_probe_valid(m_vec_probe_valid),
      .m_vec_probe_word(m_vec_probe_word),
      .m_vec_probe_store(m_vec_probe_store),
      .m_vec_probe_done(m_vec_probe_done),
      .m_vec_probe_hit(m_vec_probe_hit),
      .m_vec_buserr_valid(m_vec_buserr_valid),
      .m_vec_buserr_addr(m_vec_buserr_addr),
      .pmp_cfg(pmp_cfg),
      .pmp_addr(pmp_addr),
      .pmp_machine(pmp_machine),
      .dbg_halt_req(dbg_halt_req),
      .dbg_resume_req(dbg_resume_req),
      .dbg_reset_halt(dbg_reset_halt),
      .dbg_stop(dbg_stop),
      .dbg_cmd_start(dbg_cmd_start),
      .dbg_cmd_abort(dbg_cmd_abort),
      .dbg_cmd_data0(dbg_cmd_data0),
      .dbg_cmd_data1(dbg_cmd_data1),
      .dbg_halted(),
      .dbg_running(),
      .dbg_stopped(),
      .dbg_resume_ack(),
      .dbg_done_valid(),
      .dbg_done_exception(),
      .dbg_done_data0(),
      .dbg_done_data1(),
      .dbg_fetch_valid(),
      .dbg_fetch_addr(),
      .dbg_fetch_rsp_valid(dbg_fetch_rsp_valid),
      .dbg_fetch_rsp_err(dbg_fetch_rsp_err),
      .dbg_fetch_rsp_data(dbg_fetch_rsp_data)
  );

  // MEMORIES
  logic [31:0] code_mem[CODE_WORDS];
  logic [31:0] spm_mem [ SPM_WORDS];

  // Built-in program when no image is given: the word at 0x1000_1000 (zero)
  // plus one goes to tohost.
  localparam int SMOKE_WORDS = 12;
  localparam logic [31:0] SMOKE_PROGRAM[SMOKE_WORDS] = '{
      32'h1008_02b7,  // lui   t0, 0x10080
      32'hf002_8293,  // addi  t0, t0, -256
      32'h1000_1337,  // lui   t1, 0x10001
      32'h0003_2383,  // lw    t2, 0(t1)
      32'h0013_8393,  // addi  t2, t2, 1
      32'h0072_a023,  // sw    t2, 0(t0)
      32'h0000_006f,  // j     .
      32'h0000_0013,
      32'h0000_0013,
      32'h0000_0013,
      32'h0000_0013,
      32'h0000_0013
  };

  initial begin
    for (int i = 0; i < CODE_WORDS; i++) code_mem[i] = 32'h0000_0000;
    for (int i = 0; i < SPM_WORDS; i++) spm_mem[i] = 32'h0000_0000;
    if (code_file != "") begin
      $readmemh(code_file, code_mem);
      if (data_file != "") $readmemh(data_file, spm_mem);
    end else begin
      $display("tb_core: no +code image, running the built-in program");
      for (int i = 0; i < SMOKE_WORDS; i++) code_mem[i] = SMOKE_PROGRAM[i];
      spm_mem[32'h1000/4] = 32'd0;
    end
  end

  // RESET AND START
  // A second reset can be applied in mid-program (+reset_at, +reset_len). It
  // clears fetch_enable like the FETCH_EN register and keeps the scratchpad,
  // so a program that sets up its own data runs again from the start.
  longint unsigned reset_at;
  int reset_len;
  int reset_count = 0;

  initial begin
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("reset_len=%d", reset_len)) reset_len = 3;
    fetch_enable = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (fetch_enable_delay) @(posedge clk);
    fetch_enable <= 1'b1;
    if (reset_at != 0) begin
      wait (cycle >= reset_at);
      @(posedge clk);
      rst_n <= 1'b0;
      fetch_enable <= 1'b0;
      reset_count++;
      repeat (reset_len) @(posedge clk);
      rst_n <= 1'b1;
      repeat (fetch_enable_delay) @(posedge clk);
      fetch_enable <= 1'b1;
    end
  end

  // no request may be presented while the core is in reset
  int reset_cycles = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_cycles <= reset_cycles + 1;
      if (reset_cycles >= 1 && (m_fetch_req_valid || m_data_req_valid)) begin
        $display("tb_core: ERROR cycle %0d request presented during reset", cycle);
        errors++;
      end
    end else begin
      reset_cycles <= 0;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // READY
  // Both ready signals come from flops, are low in reset and high in the
  // first cycle after it.
  assign m_fetch_req_ready = rst_n && fetch_ready_reg;
  assign m_data_req_ready  = rst_n && data_ready_reg;

  // FETCH RESPONDER
  logic               fetch_busy;
  int                 fetch_wait;
  logic        [31:0] fetch_line_addr;
  int unsigned        fetch_count = 0;
  int unsigned        fence_i_count = 0;

  function automatic logic [`TRI_LINE_W-1:0] code_line(logic [31:0] addr);
    logic [`TRI_LINE_W-1:0] line;
    int index;
    line  = '0;
    index = int'((addr - CODE_BASE) >> 2);
    for (int i = 0; i < 8; i++) line[i*32+:32] = code_mem[index+i];
    return line;
  endfunction

  function automatic logic fetch_is_error(logic [31:0] addr);
    if (addr[31:20] == WINDOW_BASE[31:20]) return 1'b1;
    if (addr >= FETCH_ERR_BASE && addr < FETCH_ERR_END) return 1'b1;
    if (addr < CODE_BASE || addr >= CODE_BASE + CODE_WORDS * 4) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_ready_reg   <= 1'b1;
      m_fetch_rsp_valid <= 1'b0;
      m_fetch_rsp_err   <= 1'b0;
      m_fetch_rsp_data  <= '0;
      fetch_busy        <= 1'b0;
      fetch_wait = 0;
    end else begin
      m_fetch_rsp_valid <= 1'b0;
      if (fence_i) fence_i_count++;

      if (m_fetch_req_valid && m_fetch_req_ready) begin
        if (fetch_busy) begin
          $display("tb_core: ERROR cycle %0d fetch request 0x%08x while one is outstanding", cycle,
                   m_fetch_req_addr);
          errors++;
        end
        if (m_fetch_req_addr[4:0] != 5'd0) begin
          $display("tb_core: ERROR cycle %0d fetch address 0x%08x not line aligned", cycle,
                   m_fetch_req_addr);
          errors++;
        end
        fetch_busy <= 1'b1;
        fetch_line_addr <= {m_fetch_req_addr[31:5], 5'd0};
        fetch_count++;
        fetch_wait = chance(fetch_miss_pct) ? $urandom_range(fetch_miss_max, 2) : 1;
      end

      // answer when the wait runs out, one cycle after acceptance on a hit
      if (fetch_busy || (m_fetch_req_valid && m_fetch_req_ready)) begin
        if (fetch_wait <= 1) begin
          logic [31:0] line_addr;
          line_addr = (m_fetch_req_valid && m_fetch_req_ready) ? {m_fetch_req_addr[31:5], 5'd0}
                                                               : fetch_line_addr;
          m_fetch_rsp_valid <= 1'b1;
          m_fetch_rsp_err <= fetch_is_error(line_addr);
          m_fetch_rsp_data <= fetch_is_error(line_addr) ? '0 : code_line(line_addr);
          fetch_busy <= 1'b0;
        end else begin
          fetch_wait = fetch_wait - 1;
        end
      end

      fetch_ready_reg <= !chance(fetch_ready_low_pct);
    end
  end

  // DATA RESPONDER
  // Every request is performed when it is accepted and answered on the lane of
  // its slot after a latency chosen by address range. Responses to one bank
  // keep issue order.
  logic [1:0] lane_busy;
  longint unsigned lane_due[2];
  longint unsigned lane_accept[2];
  int unsigned fence_count = 0;
  logic [31:0] lane_data[2];
  logic lane_err[2];
  logic [31:0] lane_addr[2];
  logic lane_debug[2];
  longint unsigned bank_last_due[32];
  logic reservation_valid;
  logic [31:0] reservation_addr;
  logic [63:0] mtimecmp;
  logic msip;
  logic irq_ext_level;
  logic irq_dma_level;
  int event_countdown;
  int ext_countdown;
  logic [31:0] patch_addr;
  logic tohost_seen;
  logic [31:0] tohost_value;
  longint unsigned tohost_cycle;
  logic [31:0] buserr_expected[$];
  logic [31:0] buserr_alternate[$];
  int unsigned data_count = 0;
  int unsigned both_lanes_count = 0;

  function automatic logic [31:0] amo_result(logic [3:0] op, logic [31:0] old,
                                             logic [31:0] operand);
    case (op)
      `TRI_OP_AMOSWAP: return operand;
      `TRI_OP_AMOADD:  return old + operand;
      `TRI_OP_AMOXOR:  return old ^ operand;
      `TRI_OP_AMOAND:  return old & operand;
      `TRI_OP_AMOOR:   return old | operand;
      `TRI_OP_AMOMIN:  return ($signed(old) < $signed(operand)) ? old : operand;
      `TRI_OP_AMOMAX:  return ($signed(old) > $signed(operand)) ? old : operand;
      `TRI_OP_AMOMINU: return (old < operand) ? old : operand;
      `TRI_OP_AMOMAXU: return (old > operand) ? old : operand;
      default:         return old;
    endcase
  endfunction

  function automatic logic [31:0] byte_mask(logic [3:0] be);
    return {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
  endfunction

  function automatic void log_write(logic [31:0] addr, logic [3:0] be, logic [31:0] data);
    if (store_log_fd != 0)
      $fdisplay(store_log_fd, "W %08x %1x %08x", addr, be, data & byte_mask(be));
  endfunction

  // register block writes with testbench side effects
  task automatic register_write(logic [19:0] offset, logic [3:0] be, logic [31:0] data);
    case (offset)
      TB_IRQ_EXT:       irq_ext_level = data[0];
      TB_IRQ_DMA:       irq_dma_level = data[0];
      TB_EVENT_DELAY:   event_countdown = (data == 0) ? 1 : int'(data);
      TB_EXT_DELAY:     ext_countdown = (data == 0) ? 1 : int'(data);
      TB_PATCH_ADDR:    patch_addr = data;
      TB_PATCH_DATA: begin
        if (patch_addr >= CODE_BASE && patch_addr < CODE_BASE + CODE_WORDS * 4)
          code_mem[int'((patch_addr-CODE_BASE)>>2)] = data;
      end
      SYNC_MTIME_LO:    mtime[31:0] = data;
      SYNC_MTIME_HI:    mtime[63:32] = data;
      SYNC_EVENT_SEND:  if (data[0]) event_countdown = 1;
      SYNC_MSIP:        msip = data[0];
      SYNC_MTIMECMP_LO: mtimecmp[31:0] = data;
      SYNC_MTIMECMP_HI: mtimecmp[63:32] = data;
      default:          ;
    endcase
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      data_ready_reg   <= 1'b1;
      m_data_rsp_valid <= 2'b00;
      m_data_rsp_data  <= '0;
      m_data_rsp_err   <= 2'b00;
      lane_busy = 2'b00;
      for (int b = 0; b < 32; b++) bank_last_due[b] = 0;
      reservation_valid = 1'b0;
      reservation_addr = '0;
      mtimecmp = 64'hFFFF_FFFF_FFFF_FFFF;
      mtime = 64'd0;
      msip = 1'b0;
      irq_ext_level = 1'b0;
      irq_dma_level = 1'b0;
      event_countdown = 0;
      ext_countdown = 0;
      patch_addr = '0;
      tohost_seen <= 1'b0;
      event_pulse <= 1'b0;
      irq_software <= 1'b0;
      irq_timer <= 1'b0;
      irq_external <= 1'b0;
      irq_dma <= 1'b0;
    end else begin
      // lanes shown in the cycle that just ended are free again
      for (int l = 0; l < 2; l++) if (m_data_rsp_valid[l]) lane_busy[l] = 1'b0;

      // a FENCE retires only after every older access is acknowledged; a
      // younger access may have issued in the last cycles
      if (u_dut.trace_valid && !u_dut.trace_trap && u_dut.trace_instr[6:0] == 7'b0001111 &&
          u_dut.trace_instr[14:12] == 3'b000) begin
        fence_count++;
        for (int l = 0; l < 2; l++) begin
          if (lane_busy[l] && lane_accept[l] + 3 < cycle) begin
            $display("tb_core: ERROR cycle %0d FENCE at 0x%08x retired, slot %0d busy since %0d",
                     cycle, u_dut.trace_pc, l, lane_accept[l]);
            errors++;
          end
        end
      end

      if (m_data_req_valid && m_data_req_ready) begin
        logic [31:0] addr;
        logic [19:0] offset;
        logic [31:0] rdata;
        logic err;
        int lane;
        int bank;
        int latency;
        int word;
        longint unsigned due;

        addr = m_data_req_addr;
        offset = addr[19:0] - WINDOW_BASE[19:0];
        lane = int'(m_data_req_tag);
        bank = int'(addr[6:2]);
        word = int'(offset[18:2]);
        rdata = 32'd0;
        err = 1'b0;
        data_count++;

        if (addr[1:0] != 2'b00) begin
          $display("tb_core: ERROR cycle %0d data address 0x%08x not word aligned", cycle, addr);
          errors++;
        end
        if (lane_busy[lane]) begin
          $display("tb_core: ERROR cycle %0d data request on busy slot %0d", cycle, lane);
          errors++;
        end

        if (addr[31:20] != WINDOW_BASE[31:20] || offset >= REGS_END) begin
          // the core must trap these before issue
          $display("tb_core: ERROR cycle %0d data request to 0x%08x outside the window", cycle,
                   addr);
          errors++;
          err = 1'b1;
          latency = remote_min;
        end else if (offset >= REGS_OFS) begin
          latency = $urandom_range(regs_max, regs_min);
          if (m_data_req_op == `TRI_OP_WRITE) begin
            register_write(offset, m_data_req_be, m_data_req_wdata);
            log_write(addr, m_data_req_be, m_data_req_wdata);
          end else if (m_data_req_op != `TRI_OP_READ) begin
            $display("tb_core: ERROR cycle %0d op %0d to the register block at 0x%08x", cycle,
                     m_data_req_op, addr);
            errors++;
            err = 1'b1;
          end
        end else begin
          if (offset[6:5] == 2'b00) begin
            latency = chance(local_extra_pct) ? 1 + $urandom_range(local_extra_max, 1) : 1;
          end else begin
            latency = $urandom_range(remote_max, remote_min);
          end

          if (offset >= ERR_OFS && offset < ERR_END) begin
            err = 1'b1;
          end else begin
            case (m_data_req_op)
              `TRI_OP_READ: rdata = spm_mem[word];
              `TRI_OP_WRITE: begin
                spm_mem[word] = (spm_mem[word] & ~byte_mask(m_data_req_be)) |
                    (m_data_req_wdata & byte_mask(m_data_req_be));
                if (reservation_valid && reservation_addr == addr) reservation_valid = 1'b0;
                log_write(addr, m_data_req_be, m_data_req_wdata);
                if (addr == tohost_addr && !tohost_seen) begin
                  tohost_seen  <= 1'b1;
                  tohost_value <= m_data_req_wdata;
                  tohost_cycle <= cycle;
                end
              end
              `TRI_OP_LR: begin
                rdata = spm_mem[word];
                reservation_valid = 1'b1;
                reservation_addr = addr;
              end
              `TRI_OP_SC: begin
                if (reservation_valid && reservation_addr == addr) begin
                  spm_mem[word] = m_data_req_wdata;
                  rdata = `TRI_SC_SUCCESS;
                  log_write(addr, 4'hf, m_data_req_wdata);
                end else begin
                  rdata = `TRI_SC_FAIL;
                end
                reservation_valid = 1'b0;
              end
              default: begin
                if (m_data_req_op >= `TRI_OP_AMOSWAP && m_data_req_op <= `TRI_OP_AMOMAXU) begin
                  rdata = spm_mem[word];
                  spm_mem[word] = amo_result(m_data_req_op, rdata, m_data_req_wdata);
                  if (reservation_valid && reservation_addr == addr) reservation_valid = 1'b0;
                  log_write(addr, 4'hf, spm_mem[word]);
                end else begin
                  $display("tb_core: ERROR cycle %0d unknown op %0d", cycle, m_data_req_op);
                  errors++;
                  err = 1'b1;
                end
              end
            endcase
          end
        end

        due = cycle + longint'(latency);
        if (!err && offset < REGS_OFS && due <= bank_last_due[bank]) due = bank_last_due[bank] + 1;
        if (offset < REGS_OFS) bank_last_due[bank] = due;
        lane_busy[lane] = 1'b1;
        lane_accept[lane] = cycle;
        lane_due[lane] = due;
        lane_data[lane] = rdata;
        lane_err[lane] = err;
        lane_addr[lane] = addr;
        lane_debug[lane] = u_dut.dbg_running;
      end

      // drive lanes for the next cycle; two errors in one cycle are
      // reported once, with either address. Errors of a command program are not reported.
      if (lane_busy == 2'b11 && lane_due[0] == cycle + 1 && lane_due[1] == cycle + 1 &&
          lane_err[0] && lane_err[1] && !lane_debug[0] && !lane_debug[1]) begin
        buserr_expected.push_back(lane_addr[0]);
        buserr_alternate.push_back(lane_addr[1]);
      end else begin
        for (int l = 0; l < 2; l++) begin
          if (lane_busy[l] && lane_due[l] == cycle + 1 && lane_err[l] && !lane_debug[l]) begin
            buserr_expected.push_back(lane_addr[l]);
            buserr_alternate.push_back(lane_addr[l]);
          end
        end
      end
      if (lane_busy == 2'b11 && lane_due[0] == cycle + 1 && lane_due[1] == cycle + 1)
        both_lanes_count++;
      for (int l = 0; l < 2; l++) begin
        if (lane_busy[l] && lane_due[l] == cycle + 1) begin
          m_data_rsp_valid[l] <= 1'b1;
          m_data_rsp_data[l*32+:32] <= lane_data[l];
          m_data_rsp_err[l] <= lane_err[l];
        end else begin
          m_data_rsp_valid[l] <= 1'b0;
          m_data_rsp_data[l*32+:32] <= $urandom;
          m_data_rsp_err[l] <= 1'b0;
        end
      end
      data_ready_reg <= !chance(data_ready_low_pct);

      // random interrupts: once every source is low again, one is raised
      // after a random gap of up to twice irq_random cycles
      if (irq_random != 0 && !msip && !irq_ext_level && !irq_dma_level) begin
        if (irq_gap == 0) begin
          case ($urandom_range(
              2
          ))
            0: msip = 1'b1;
            1: irq_ext_level = 1'b1;
            default: irq_dma_level = 1'b1;
          endcase
          irq_gap = $urandom_range(2 * irq_random);
        end else begin
          irq_gap--;
        end
      end

      // interrupt and event drivers
      mtime = mtime + 1;
      if (event_countdown > 0) begin
        event_countdown--;
        event_pulse <= (event_countdown == 0);
      end else begin
        event_pulse <= 1'b0;
      end
      if (ext_countdown > 0) begin
        ext_countdown--;
        if (ext_countdown == 0) irq_ext_level = 1'b1;
      end
      irq_software <= msip;
      irq_timer <= (mtime >= mtimecmp);
      irq_external <= irq_ext_level;
      irq_dma <= irq_dma_level;
    end
  end

  // DEBUG LOG
  // +debug prints every data request, response and retired instruction with its cycle.
  logic debug = 1'b0;
  initial debug = $test$plusargs("debug");

  always @(posedge clk) begin
    if (rst_n && debug) begin
      if (m_data_req_valid)
        $display(
            "%0d: req %s addr 0x%08x op %0d be %h wdata 0x%08x tag %0d",
            cycle,
            m_data_req_ready ? "accepted" : "waiting",
            m_data_req_addr,
            m_data_req_op,
            m_data_req_be,
            m_data_req_wdata,
            m_data_req_tag
        );
      for (int l = 0; l < 2; l++)
      if (m_data_rsp_valid[l])
        $display(
            "%0d: rsp lane %0d data 0x%08x err %0d",
            cycle,
            l,
            m_data_rsp_data[l*32+:32],
            m_data_rsp_err[l]
        );
      if (u_dut.trace_valid)
        $display(
            "%0d: retire pc 0x%08x instr 0x%08x trap %0d cause 0x%08x",
            cycle,
            u_dut.trace_pc,
            u_dut.trace_instr,
            u_dut.trace_trap,
            u_dut.trace_cause
        );
      if (irq_software || irq_external || irq_dma)
        $display("%0d: irq sw %0d ext %0d dma %0d", cycle, irq_software, irq_external, irq_dma);
    end
  end

  // HANDSHAKE STABILITY
  // A request that was presented and not accepted stays unchanged until it
  // is accepted.
  logic data_held = 1'b0;
  logic fetch_held = 1'b0;
  logic [31:0] held_addr, held_wdata, held_fetch_addr;
  logic [3:0] held_op, held_be;
  logic held_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      data_held  <= 1'b0;
      fetch_held <= 1'b0;
    end else begin
      if (data_held && (!m_data_req_valid || m_data_req_addr != held_addr ||
                        m_data_req_op != held_op || m_data_req_be != held_be ||
                        m_data_req_wdata != held_wdata || m_data_req_tag != held_tag)) begin
        $display("tb_core: ERROR cycle %0d data request 0x%08x op %0d changed before acceptance",
                 cycle, held_addr, held_op);
        errors++;
      end
      if (fetch_held && (!m_fetch_req_valid || m_fetch_req_addr != held_fetch_addr)) begin
        $display(
            "tb_core: ERROR cycle %0d fetch request 0x%08x withdrawn or changed before acceptance",
            cycle, held_fetch_addr);
        errors++;
      end
      data_held <= m_data_req_valid && !m_data_req_ready;
      held_addr <= m_data_req_addr;
      held_op <= m_data_req_op;
      held_be <= m_data_req_be;
      held_wdata <= m_data_req_wdata;
      held_tag <= m_data_req_tag;
      fetch_held <= m_fetch_req_valid && !m_fetch_req_ready;
      held_fetch_addr <= m_fetch_req_addr;
    end
  end

  // WFI RELEASE
  // An event pulse seen while a WFI waits must retire the WFI within two
  // cycles, which keeps the barrier release inside its budget.
  localparam logic [31:0] WFI_INSTR = 32'h1050_0073;
  logic wfi_measuring = 1'b0;
  longint unsigned wfi_pulse_cycle;
  int wfi_release_max = -1;
  int wfi_release_count = 0;

  function automatic void wfi_released(int latency);
    wfi_release_count++;
    if (latency > wfi_release_max) wfi_release_max = latency;
    if (latency > 2) begin
      $display("tb_core: ERROR cycle %0d WFI retired %0d cycles after the event pulse", cycle,
               latency);
      errors++;
    end
  endfunction

  longint unsigned wfi_wait_cycles = 0;
  logic wfi_wait_last = 1'b0;  // the release may drop trace_wfi_wait in the pulse cycle

  always @(posedge clk) begin
    if (rst_n) begin
      logic wfi_retires;
      if (u_dut.trace_wfi_wait) wfi_wait_cycles++;
      wfi_wait_last <= u_dut.trace_wfi_wait;
      wfi_retires = u_dut.trace_valid && u_dut.trace_instr == WFI_INSTR;
      if (wfi_measuring) begin
        if (wfi_retires) begin
          wfi_released(int'(cycle - wfi_pulse_cycle));
          wfi_measuring <= 1'b0;
        end
      end else if (event_pulse && (u_dut.trace_wfi_wait || wfi_wait_last)) begin
        if (wfi_retires) begin
          wfi_released(0);
        end else begin
          wfi_measuring   <= 1'b1;
          wfi_pulse_cycle <= cycle;
        end
      end
    end
  end

  // PERFORMANCE EVENTS
  // Each event bit is counted and compared with what the trace and the data
  // port show.
  longint unsigned perf_count[`TRI_PERF_W];
  longint unsigned retired_count = 0;
  longint unsigned atomic_retired_count = 0;
  longint unsigned fence_i_retired_count = 0;
  longint unsigned vector_retired_count = 0;
  longint unsigned read_accept_count = 0;
  longint unsigned write_accept_count = 0;
  longint unsigned enabled_cycles = 0;
  logic enable_seen = 1'b0;

  initial for (int e = 0; e < `TRI_PERF_W; e++) perf_count[e] = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < `TRI_PERF_W; e++) if (perf_event[e]) perf_count[e]++;
      if (u_dut.trace_valid && !u_dut.trace_trap) begin
        retired_count++;
        if (u_dut.trace_instr[6:0] == 7'b0001111 && u_dut.trace_instr[14:12] == 3'b001)
          fence_i_retired_count++;
        if (u_dut.trace_instr[6:0] == 7'b0101111) atomic_retired_count++;
        if (is_vector_encoding(u_dut.trace_instr)) vector_retired_count++;
      end
      if (m_data_req_valid && m_data_req_ready) begin
        if (m_data_req_op == `TRI_OP_READ) read_accept_count++;
        if (m_data_req_op == `TRI_OP_WRITE) write_accept_count++;
      end
      // a hart halted before its first fetch starts at the resume
      if (enable_seen) enabled_cycles++;
      if ((fetch_enable && !dbg_start_held) || u_dut.dbg_resume_ack) enable_seen <= 1'b1;
    end else begin
      enable_seen <= 1'b0;
    end
  end

  function automatic void perf_check(string name, longint unsigned observed,
                                     longint unsigned expected, longint unsigned slack);
    if (observed + slack < expected || observed > expected + slack) begin
      $display("tb_core: ERROR perf_event %s counted %0d, expected %0d", name, observed, expected);
      errors++;
    end
  endfunction

  // BUS ERROR REPORTS
  // One address per cycle: a scalar report first, then a vector error that had to wait, then
  // a vector error of this cycle. A vector error that meets a scalar report waits, and a newer
  // one replaces it while it waits.
  longint unsigned vec_buserr_passed = 0;
  longint unsigned vec_buserr_dropped = 0;
  longint unsigned vec_buserr_replaced = 0;
  logic vec_buserr_alone;
  logic vec_wait_valid = 1'b0;
  logic [31:0] vec_wait_addr;

  assign vec_buserr_alone = !u_dut.lsu_buserr_valid && (vec_wait_valid || m_vec_buserr_valid);

  always @(posedge clk) begin
    if (!rst_n) begin
      vec_wait_valid <= 1'b0;
    end else begin
      if (vec_buserr_alone) begin
        if (!buserr_valid || buserr_addr != (vec_wait_valid ? vec_wait_addr : m_vec_buserr_addr)) begin
          $display("tb_core: ERROR cycle %0d vector bus error at 0x%08x not passed on", cycle,
                   vec_wait_valid ? vec_wait_addr : m_vec_buserr_addr);
          errors++;
        end else begin
          vec_buserr_passed++;
        end
      end
      if (m_vec_buserr_valid && (u_dut.lsu_buserr_valid || vec_wait_valid)) begin
        if (u_dut.lsu_buserr_valid) vec_buserr_dropped++;
        if (vec_wait_valid && u_dut.lsu_buserr_valid) vec_buserr_replaced++;
        vec_wait_valid <= 1'b1;
        vec_wait_addr  <= m_vec_buserr_addr;
      end else if (!u_dut.lsu_buserr_valid) begin
        vec_wait_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && buserr_valid && !vec_buserr_alone) begin
      int found;
      found = -1;
      foreach (buserr_expected[i])
      if (found < 0 && (buserr_expected[i] == buserr_addr || buserr_alternate[i] == buserr_addr))
        found = i;
      if (found < 0) begin
        $display("tb_core: ERROR cycle %0d buserr_addr 0x%08x without an error response", cycle,
                 buserr_addr);
        errors++;
      end else begin
        buserr_expected.delete(found);
        buserr_alternate.delete(found);
      end
    end
  end

  // RETIREMENT HOLD AFTER VECTOR ACCESSES
  // For each vector memory access, the cycles in which an instruction waits in execute for an
  // unchecked vector access, from the cycle the access leaves execute until the next
  // instruction leaves. The fast-check result comes with the dispatch two cycles later.
  typedef struct {
    logic [31:0] pc;
    int          cycles;
    logic        measured;
    logic        checked;
    logic        known;
  } hold_t;

  hold_t hold_list[$];
  int hold_open = -1;
  longint unsigned hold_count[2] = '{0, 0};
  longint unsigned hold_total[2] = '{0, 0};
  int hold_max[2] = '{0, 0};
  logic hold_trace;

  initial hold_trace = $test$plusargs("hold_trace");

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_list.delete();
      hold_open = -1;
    end else begin
      if (hold_open >= 0) begin
        if (u_dut.e_valid && !u_dut.e_fire && u_dut.vmem_unclean) hold_list[hold_open].cycles++;
        if (u_dut.e_fire || u_dut.e_trap) begin
          hold_list[hold_open].measured = 1'b1;
          hold_open = -1;
        end
      end
      if (m_vec_req_valid && m_vec_req_instr[6:0] != 7'b1010111) begin
        foreach (hold_list[i]) begin
          if (!hold_list[i].known) begin
            hold_list[i].checked = m_vec_req_checked;
            hold_list[i].known = 1'b1;
            break;
          end
        end
      end
      if (u_dut.e_fire && u_dut.e_is_vmem) begin
        hold_t h;
        h.pc = u_dut.e_pc;
        h.cycles = 0;
        h.measured = 1'b0;
        h.checked = 1'b0;
        h.known = 1'b0;
        hold_list.push_back(h);
        hold_open = hold_list.size() - 1;
      end
      while (hold_list.size() != 0 && hold_list[0].measured && hold_list[0].known) begin
        hold_t h;
        int k;
        h = hold_list.pop_front();
        if (hold_open > 0) hold_open--;
        k = h.checked ? 1 : 0;
        hold_count[k]++;
        hold_total[k] += longint'(h.cycles);
        if (h.cycles > hold_max[k]) hold_max[k] = h.cycles;
        if (hold_trace)
          $display("tb_core: vector access at pc 0x%08x %s the fast check, next instruction held %0d cycles",
                   h.pc, h.checked ? "passed" : "failed", h.cycles);
      end
    end
  end

  task automatic hold_report();
    int expected;
    for (int k = 1; k >= 0; k--) begin
      if (hold_count[k] != 0)
        $display("tb_core: retirement hold after %0d vector accesses that %s the fast check: %0d cycles in all, at most %0d",
                 hold_count[k], k ? "passed" : "failed", hold_total[k], hold_max[k]);
    end
    if ($value$plusargs("expect_checked_hold_max=%d", expected) && hold_max[1] > expected) begin
      $display("tb_core: ERROR an access that passed the fast check held the next instruction %0d cycles, expected at most %0d",
               hold_max[1], expected);
      errors++;
    end
    if ($value$plusargs("expect_checked=%d", expected) && longint'(expected) != hold_count[1]) begin
      $display("tb_core: ERROR %0d accesses passed the fast check, expected %0d", hold_count[1],
               expected);
      errors++;
    end
    if ($value$plusargs("expect_unchecked=%d", expected) && longint'(expected) != hold_count[0]) begin
      $display("tb_core: ERROR %0d accesses failed the fast check, expected %0d", hold_count[0],
               expected);
      errors++;
    end
  endtask

  // VECTOR UNIT
  localparam logic [6:0] OPC_OP_V = 7'b1010111;
  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;

  function automatic logic is_vector_encoding(logic [31:0] instr);
    logic [2:0] width;
    width = instr[14:12];
    if (instr[6:0] == OPC_OP_V) return 1'b1;
    if (instr[6:0] == OPC_LOAD_FP || instr[6:0] == OPC_STORE_FP)
      return width == 3'b000 || width == 3'b101 || width == 3'b110 || width == 3'b111;
    return 1'b0;
  endfunction

`include "tb_debug_model.svh"

`ifdef TB_VEC_MODEL
`include "tb_vec_model.svh"
`else
  // tri_vec beside the core, with its load-store ports idle as in the tile
  longint unsigned vec_dispatched = 0;

  always @(posedge clk) if (rst_n && m_vec_req_valid) vec_dispatched++;

  assign m_vec_check_valid      = 1'b0;
  assign m_vec_check_fault      = 1'b0;
  assign m_vec_check_trim       = 1'b0;
  assign m_vec_check_misaligned = 1'b0;
  assign m_vec_check_vstart     = 32'd0;
  assign m_vec_check_tval       = 32'd0;
  assign m_vec_done_valid       = 1'b0;
  assign m_vec_range_valid = 1'b0;
  assign m_vec_range_first = 32'd0;
  assign m_vec_range_last  = 32'd0;
  assign m_vec_probe_done  = 1'b0;
  assign m_vec_probe_hit   = 1'b0;
  assign m_vec_buserr_valid = 1'b0;
  assign m_vec_buserr_addr = 32'd0;

  if (ENABLE_VECTOR != 0) begin : g_vec
    logic         vlsu_req_valid;
    logic         vlsu_issue;
    logic [ 31:0] vlsu_req_instr;
    logic [ 31:0] vlsu_req_rs1;
    logic [ 31:0] vlsu_req_rs2;
    logic [ 31:0] vlsu_req_vtype;
    logic [  7:0] vlsu_req_vl;
    logic [  7:0] vlsu_req_vstart;
    logic         vlsu_rd_grant;
    logic [127:0] vlsu_rd_data;
    logic         vlsu_wr_grant;

    tri_vec u_vec (
        .clk(clk),
        .rst_n(rst_n),
        .s_vec_req_valid(m_vec_req_valid),
        .s_vec_req_instr(m_vec_req_instr),
        .s_vec_req_rs1(m_vec_req_rs1),
        .s_vec_req_rs2(m_vec_req_rs2),
        .s_vec_req_vtype(m_vec_req_vtype),
        .s_vec_req_vl(m_vec_req_vl),
        .s_vec_req_vstart(m_vec_req_vstart),
        .s_vec_req_vxrm(m_vec_req_vxrm),
        .s_vec_req_checked(m_vec_req_checked),
        .s_vec_credit(m_vec_credit),
        .s_vec_rsp_valid(m_vec_rsp_valid),
        .s_vec_rsp_data(m_vec_rsp_data),
        .s_vec_sat(m_vec_sat),
        .s_vec_idle(m_vec_idle),
        .m_vlsu_req_valid(vlsu_req_valid),
        .m_vlsu_req_instr(vlsu_req_instr),
        .m_vlsu_req_rs1(vlsu_req_rs1),
        .m_vlsu_req_rs2(vlsu_req_rs2),
        .m_vlsu_req_vtype(vlsu_req_vtype),
        .m_vlsu_req_vl(vlsu_req_vl),
        .m_vlsu_req_vstart(vlsu_req_vstart),
        .m_vlsu_req_checked(),
        .m_vlsu_issue(vlsu_issue),
        .s_vlsu_rd_slot(2'd0),
        .s_vlsu_wr_slot(2'd0),
        .s_vlsu_done_slot(2'd0),
        .s_vlsu_rd_valid(1'b0),
        .s_vlsu_rd_grant(vlsu_rd_grant),
        .s_vlsu_rd_reg(5'd0),
        .s_vlsu_rd_last(1'b0),
        .s_vlsu_rd_data(vlsu_rd_data),
        .s_vlsu_wr_valid(1'b0),
        .s_vlsu_wr_grant(vlsu_wr_grant),
        .s_vlsu_wr_reg(5'd0),
        .s_vlsu_wr_data(128'd0),
        .s_vlsu_wr_be(16'd0),
        .s_vlsu_wr_last(1'b0),
        .s_vlsu_done(1'b0)
    );

    // The idle load-store ports are legal only while the core traps every vector load and
    // store (ENABLE_VLSU 0), so an access offered to them is an error rather than a hang.
    always @(posedge clk) begin
      if (rst_n && (vlsu_req_valid || vlsu_issue)) begin
        $display("tb_core: ERROR cycle %0d tri_vec hands 0x%08x to the idle load-store port",
                 cycle, vlsu_req_instr);
        errors++;
      end
    end
  end else begin : g_no_vec
    assign m_vec_credit    = 1'b0;
    assign m_vec_rsp_valid = 1'b0;
    assign m_vec_rsp_data  = 32'd0;
    assign m_vec_sat       = 1'b0;
    assign m_vec_idle      = 1'b1;
  end

  task automatic vec_model_report();
    if (vec_dispatched != 0)
      $display("tb_core: %0d vector instructions dispatched", vec_dispatched);
    if (!m_vec_idle) begin
      $display("tb_core: ERROR the vector unit is still busy at the end");
      errors++;
    end
  endtask
`endif

  // END OF TEST
  always @(posedge clk) begin
    if (rst_n && tohost_seen && cycle == tohost_cycle + 200) finish_test();
    if (cycle >= max_cycles) begin
      $display("tb_core: ERROR watchdog after %0d cycles (pc of last fetch line 0x%08x)", cycle,
               fetch_line_addr);
      $display("tb_core: slots outstanding %b, data request valid %b, WFI waiting %b", lane_busy,
               m_data_req_valid, u_dut.trace_wfi_wait);
      errors++;
      finish_test();
    end
  end

  task automatic finish_test();
    if (tohost_seen && buserr_expected.size() != 0) begin
      $display("tb_core: ERROR %0d error responses never reported on buserr_valid",
               buserr_expected.size());
      errors++;
    end
    perf_check("cycle", perf_count[`TRI_PERF_CYCLE], enabled_cycles, 2 * (1 + reset_count));
    perf_check("retired", perf_count[`TRI_PERF_RETIRED], retired_count, 0);
    perf_check("load", perf_count[`TRI_PERF_LOAD], read_accept_count, 0);
    perf_check("store", perf_count[`TRI_PERF_STORE], write_accept_count, 0);
    // an AMO counts when it leaves execute, so a reset can drop a counted one
    perf_check("amo", perf_count[`TRI_PERF_AMO], atomic_retired_count, 2 * reset_count);
    if (fence_i_count < fence_i_retired_count) begin
      $display("tb_core: ERROR %0d FENCE.I retired but fence_i pulsed %0d times",
               fence_i_retired_count, fence_i_count);
      errors++;
    end
    perf_check("fetch miss", perf_count[`TRI_PERF_FETCH_MISS], 0, 0);
    perf_check("vector", perf_count[`TRI_PERF_VECTOR], vector_retired_count, 0);
    vec_model_report();
    hold_report();
    debug_report();
    $display("tb_core: retired %0d, memory stall cycles %0d", retired_count,
             perf_count[`TRI_PERF_MEM_STALL]);
    if (store_log_fd != 0) $fclose(store_log_fd);
    $display("tb_core: cycles %0d, fetches %0d, data requests %0d, fences %0d, fence_i pulses %0d",
             cycle, fetch_count, data_count, fence_count, fence_i_count);
    $display("tb_core: %0d cycles with both response lanes valid", both_lanes_count);
    if (reset_count != 0) $display("tb_core: reset applied at cycle %0d", reset_at);
    if (wfi_wait_cycles != 0) $display("tb_core: %0d cycles with a WFI waiting", wfi_wait_cycles);
    if (wfi_release_count != 0)
      $display(
          "tb_core: WFI released by an event %0d times, at most %0d cycles after the pulse",
          wfi_release_count,
          wfi_release_max
      );
    if (errors == 0 && tohost_seen && tohost_value == 32'd1) begin
      $display("tb_core: PASS");
      $display("CASE %s: PASS", test_name);
      $display("core: 1 passed, 0 failed");
    end else begin
      if (tohost_seen && tohost_value != 32'd1)
        $display("tb_core: program reported failure code 0x%0x", tohost_value >> 1);
      $display("tb_core: FAIL (%0d testbench errors)", errors);
      $display("CASE %s: FAIL", test_name);
      $display("core: 0 passed, 1 failed");
    end
    $finish;
  endtask

endmodule
