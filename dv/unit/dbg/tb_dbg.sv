`include "tri_defs.vh"

module tb_dbg;

  localparam int NH = `TRI_NUM_HARTS;
  localparam int NT = `TRI_NUM_TILES;
  localparam int CPT = `TRI_CORES_PER_TILE;
  localparam logic [31:0] WBASE = 32'h1000_0000;
  localparam logic [31:0] PROG_BASE = WBASE + 32'h0008_3800;
  localparam int RESET_CYCLES = `TRI_DBG_RESET_CYCLES;

  // DMI ADDRESSES
  localparam logic [6:0] A_DATA0 = 7'h04;
  localparam logic [6:0] A_DATA1 = 7'h05;
  localparam logic [6:0] A_DMCONTROL = 7'h10;
  localparam logic [6:0] A_DMSTATUS = 7'h11;
  localparam logic [6:0] A_HARTINFO = 7'h12;
  localparam logic [6:0] A_HAWINDOWSEL = 7'h14;
  localparam logic [6:0] A_HAWINDOW = 7'h15;
  localparam logic [6:0] A_ABSTRACTCS = 7'h16;
  localparam logic [6:0] A_COMMAND = 7'h17;
  localparam logic [6:0] A_ABSTRACTAUTO = 7'h18;
  localparam logic [6:0] A_PROGBUF0 = 7'h20;
  localparam logic [6:0] A_SBCS = 7'h38;
  localparam logic [6:0] A_SBADDRESS0 = 7'h39;
  localparam logic [6:0] A_SBDATA0 = 7'h3C;
  localparam logic [6:0] A_HALTSUM0 = 7'h40;

  // DMSTATUS BITS
  localparam int ST_NDMRESETPENDING = 24;
  localparam int ST_ALLHAVERESET = 19;
  localparam int ST_ANYHAVERESET = 18;
  localparam int ST_ALLRESUMEACK = 17;
  localparam int ST_ANYRESUMEACK = 16;
  localparam int ST_ALLNONEXISTENT = 15;
  localparam int ST_ANYNONEXISTENT = 14;
  localparam int ST_ALLUNAVAIL = 13;
  localparam int ST_ANYUNAVAIL = 12;
  localparam int ST_ALLRUNNING = 11;
  localparam int ST_ANYRUNNING = 10;
  localparam int ST_ALLHALTED = 9;
  localparam int ST_ANYHALTED = 8;
  // impebreak, authenticated, hasresethaltreq and version 3
  localparam logic [31:0] ST_CONSTANT = 32'h0040_00A3;

  // Constant register values from the interface specification
  localparam logic [31:0] HARTINFO_VALUE = 32'h0020_27C0;
  localparam logic [31:0] ABSTRACTCS_RESET = 32'h0800_0002;
  localparam logic [31:0] SBCS_RESET = 32'h2004_0407;

  // INSTRUCTIONS
  localparam logic [31:0] NOP = 32'h0000_0013;
  localparam logic [31:0] EBREAK = 32'h0010_0073;
  localparam logic [31:0] ILLEGAL = 32'h0000_0000;
  localparam logic [31:0] LOOP = 32'h0000_006F;  // jal x0, 0

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  int errors = 0;
  int case_errors = 0;
  int cases_passed = 0;
  int cases_failed = 0;

  task automatic fail(input string msg);
    errors++;
    case_errors++;
    if (errors <= 60) $display("ERROR %0d @%0d: %s", errors, cyc, msg);
  endtask

  task automatic check32(input string what, input logic [31:0] got, input logic [31:0] exp);
    if (got !== exp) fail($sformatf("%s: got %08h, expected %08h", what, got, exp));
  endtask

  // DUT PORTS
  logic s_reg_valid = 1'b0;
  logic s_reg_write = 1'b0;
  logic [3:0] s_reg_be = 4'h0;
  logic [31:0] s_reg_wdata = 32'd0;
  logic [9:0] s_reg_addr = 10'd0;
  logic [31:0] s_reg_rdata;

  logic [NH-1:0] m_dbg_halt_req, m_dbg_resume_req, m_dbg_reset_halt;
  logic m_dbg_stop, m_dbg_hart_reset, m_dbg_cache_inval;
  logic [NT-1:0] m_dbg_cmd_start, m_dbg_cmd_abort, m_dbg_fetch_valid;
  logic [1:0] m_dbg_cmd_core, m_dbg_fetch_core;
  logic [31:0] m_dbg_cmd_data0, m_dbg_cmd_data1;
  logic m_dbg_fetch_err;
  logic [255:0] m_dbg_fetch_data;

  logic [NH-1:0] s_dbg_halted, s_dbg_running, s_dbg_stopped, s_dbg_resume_ack;
  logic [NT-1:0] s_dbg_fetch_valid, s_dbg_done_valid, s_dbg_done_exception;
  logic [NT*2-1:0] s_dbg_fetch_core, s_dbg_done_core;
  logic [NT*27-1:0] s_dbg_fetch_addr;
  logic [NT*32-1:0] s_dbg_done_data0, s_dbg_done_data1;

  logic m_sba_ar_valid, m_sba_aw_valid;
  logic m_sba_ar_ready, m_sba_aw_ready;
  logic [31:0] m_sba_ar_addr, m_sba_aw_addr;
  logic [2:0] m_sba_ar_size, m_sba_aw_size;
  logic s_sba_r_valid, s_sba_b_valid;
  logic [127:0] s_sba_r_data, m_sba_w_data;
  logic [1:0] s_sba_r_resp, s_sba_b_resp;
  logic [15:0] m_sba_w_strb;

  tri_dbg #(
      .WINDOW_BASE(WBASE)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_reg_valid         (s_reg_valid),
      .s_reg_write         (s_reg_write),
      .s_reg_be            (s_reg_be),
      .s_reg_wdata         (s_reg_wdata),
      .s_reg_addr          (s_reg_addr),
      .s_reg_rdata         (s_reg_rdata),
      .m_dbg_halt_req      (m_dbg_halt_req),
      .m_dbg_resume_req    (m_dbg_resume_req),
      .m_dbg_reset_halt    (m_dbg_reset_halt),
      .m_dbg_stop          (m_dbg_stop),
      .m_dbg_hart_reset    (m_dbg_hart_reset),
      .m_dbg_cache_inval   (m_dbg_cache_inval),
      .m_dbg_cmd_start     (m_dbg_cmd_start),
      .m_dbg_cmd_abort     (m_dbg_cmd_abort),
      .m_dbg_cmd_core      (m_dbg_cmd_core),
      .m_dbg_cmd_data0     (m_dbg_cmd_data0),
      .m_dbg_cmd_data1     (m_dbg_cmd_data1),
      .m_dbg_fetch_valid   (m_dbg_fetch_valid),
      .m_dbg_fetch_core    (m_dbg_fetch_core),
      .m_dbg_fetch_err     (m_dbg_fetch_err),
      .m_dbg_fetch_data    (m_dbg_fetch_data),
      .s_dbg_halted        (s_dbg_halted),
      .s_dbg_running       (s_dbg_running),
      .s_dbg_stopped       (s_dbg_stopped),
      .s_dbg_resume_ack    (s_dbg_resume_ack),
      .s_dbg_fetch_valid   (s_dbg_fetch_valid),
      .s_dbg_fetch_core    (s_dbg_fetch_core),
      .s_dbg_fetch_addr    (s_dbg_fetch_addr),
      .s_dbg_done_valid    (s_dbg_done_valid),
      .s_dbg_done_core     (s_dbg_done_core),
      .s_dbg_done_exception(s_dbg_done_exception),
      .s_dbg_done_data0    (s_dbg_done_data0),
      .s_dbg_done_data1    (s_dbg_done_data1),
      .m_sba_ar_valid      (m_sba_ar_valid),
      .m_sba_ar_ready      (m_sba_ar_ready),
      .m_sba_ar_addr       (m_sba_ar_addr),
      .m_sba_ar_size       (m_sba_ar_size),
      .s_sba_r_valid       (s_sba_r_valid),
      .s_sba_r_data        (s_sba_r_data),
      .s_sba_r_resp        (s_sba_r_resp),
      .m_sba_aw_valid      (m_sba_aw_valid),
      .m_sba_aw_ready      (m_sba_aw_ready),
      .m_sba_aw_addr       (m_sba_aw_addr),
      .m_sba_aw_size       (m_sba_aw_size),
      .m_sba_w_data        (m_sba_w_data),
      .m_sba_w_strb        (m_sba_w_strb),
      .s_sba_b_valid       (s_sba_b_valid),
      .s_sba_b_resp        (s_sba_b_resp)
  );

  // TILE REGISTERS TOWARD THE HARTS
  logic [NH-1:0] t_halt_req, t_resume_req, t_reset_halt;
  logic t_stop, t_hart_reset, t_cache_inval;
  logic [NT-1:0] t_cmd_start, t_cmd_abort, t_fetch_valid;
  logic [1:0] t_cmd_core, t_fetch_core;
  logic [31:0] t_cmd_data0, t_cmd_data1;
  logic t_fetch_err;
  logic [255:0] t_fetch_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      t_halt_req    <= '0;
      t_resume_req  <= '0;
      t_reset_halt  <= '0;
      t_stop        <= 1'b0;
      t_hart_reset  <= 1'b0;
      t_cache_inval <= 1'b0;
      t_cmd_start   <= '0;
      t_cmd_abort   <= '0;
      t_fetch_valid <= '0;
    end else begin
      t_halt_req    <= m_dbg_halt_req;
      t_resume_req  <= m_dbg_resume_req;
      t_reset_halt  <= m_dbg_reset_halt;
      t_stop        <= m_dbg_stop;
      t_hart_reset  <= m_dbg_hart_reset;
      t_cache_inval <= m_dbg_cache_inval;
      t_cmd_start   <= m_dbg_cmd_start;
      t_cmd_abort   <= m_dbg_cmd_abort;
      t_fetch_valid <= m_dbg_fetch_valid;
    end
    t_cmd_core   <= m_dbg_cmd_core;
    t_cmd_data0  <= m_dbg_cmd_data0;
    t_cmd_data1  <= m_dbg_cmd_data1;
    t_fetch_core <= m_dbg_fetch_core;
    t_fetch_err  <= m_dbg_fetch_err;
    t_fetch_data <= m_dbg_fetch_data;
  end

  // HART MODEL OUTPUTS AND TILE REGISTERS TOWARD THE MODULE
  logic [NH-1:0] h_halted, h_running, h_stopped, h_resume_ack, h_fetch_valid, h_done_valid;
  logic [NH-1:0] h_done_exception;
  logic [26:0] h_fetch_addr[NH];
  logic [31:0] h_done_data0[NH];
  logic [31:0] h_done_data1[NH];

  // One core of a tile uses the shared fetch and done fields in a cycle, the lowest one first
  always @(posedge clk) begin
    if (!rst_n) begin
      s_dbg_halted      <= '0;
      s_dbg_running     <= '0;
      s_dbg_stopped     <= '0;
      s_dbg_resume_ack  <= '0;
      s_dbg_fetch_valid <= '0;
      s_dbg_done_valid  <= '0;
    end else begin
      s_dbg_halted     <= h_halted;
      s_dbg_running    <= h_running;
      s_dbg_stopped    <= h_stopped;
      s_dbg_resume_ack <= h_resume_ack;
      for (int t = 0; t < NT; t++) begin
        s_dbg_fetch_valid[t] <= 1'b0;
        s_dbg_done_valid[t]  <= 1'b0;
        for (int c = CPT - 1; c >= 0; c--) begin
          if (h_fetch_valid[t*CPT+c]) begin
            s_dbg_fetch_valid[t] <= 1'b1;
            s_dbg_fetch_core[t*2+:2] <= 2'(c);
            s_dbg_fetch_addr[t*27+:27] <= h_fetch_addr[t*CPT+c];
          end
          if (h_done_valid[t*CPT+c]) begin
            s_dbg_done_valid[t] <= 1'b1;
            s_dbg_done_core[t*2+:2] <= 2'(c);
            s_dbg_done_exception[t] <= h_done_exception[t*CPT+c];
            s_dbg_done_data0[t*32+:32] <= h_done_data0[t*CPT+c];
            s_dbg_done_data1[t*32+:32] <= h_done_data1[t*CPT+c];
          end
        end
      end
    end
  end

  // EXPECTED COMMAND
  // A test sets these before an access that must start a command, and the
  // hart model checks the start, the program lines and the transfer against them.
  bit exp_start = 0;
  int exp_hart = 0;
  logic [31:0] exp_word0, exp_word1, exp_data0, exp_data1;
  logic [31:0] tb_progbuf[8];
  int starts_seen = 0;
  int aborts_seen = 0;
  int dones_sent = 0;
  int fetches_checked = 0;
  int fetch_errors_seen = 0;
  int last_done_cycle = 0;

  // Hart model controls
  int halt_delay_max = 6;
  int stop_delay_max = 20;
  int end_delay_max = 4;
  int end_delay_fixed = -1;
  logic [NH-1:0] stray_done = '0;
  logic [NH-1:0] stray_fetch = '0;

  // HART ARCHITECTURAL STATE
  logic [31:0] gpr[NH][32];
  logic [31:0] csr_mstatus[NH];
  logic [31:0] csr_mscratch[NH];
  logic [31:0] csr_dscratch0[NH];

  function automatic logic [31:0] gpr_reset_value(int h, int n);
    return (n == 0) ? 32'd0 : (32'hA000_0000 | (32'(h) << 8) | 32'(n));
  endfunction

  // HART MODEL
  typedef enum int {
    S_RUNNING,
    S_HALTING,
    S_HALTED,
    S_RESUMING,
    S_PROG,
    S_DRAINING,
    S_STOPPED,
    S_RESET
  } hart_state_t;

  typedef enum int {
    P_FETCH,
    P_WAIT,
    P_EXEC,
    P_END
  } prog_state_t;

  hart_state_t hs[NH];
  prog_state_t ps[NH];
  int timer[NH];
  logic [31:0] pc[NH];
  logic [26:0] line_addr[NH];
  logic [255:0] line_data[NH];
  logic line_err[NH];
  bit fetch_pending[NH];
  int fetch_cycle[NH];
  bit prog_exception[NH];
  bit stop_after_done[NH];
  logic [31:0] ddata0[NH];
  logic [31:0] ddata1[NH];
  int resets_seen[NH];
  int halts_seen[NH];
  int released_cycle = 0;

  function automatic int random_delay(int maximum);
    return (maximum <= 0) ? 0 : $urandom_range(0, maximum);
  endfunction

  function automatic int end_delay();
    return (end_delay_fixed >= 0) ? end_delay_fixed : random_delay(end_delay_max);
  endfunction

  // The transfer word as the hart decodes it, with its effect on ddata0
  task automatic run_transfer(int h, logic [31:0] word);
    logic [6:0] opcode;
    logic [2:0] funct3;
    logic [4:0] rd, rs1;
    logic [11:0] csr;
    opcode = word[6:0];
    funct3 = word[14:12];
    rd = word[11:7];
    rs1 = word[19:15];
    csr = word[31:20];
    if (exp_start && word !== exp_word0)
      fail($sformatf("hart %0d: transfer word %08h, expected %08h", h, word, exp_word0));
    if (word == NOP) return;
    if (opcode == 7'b1110011 && funct3 == 3'b001 && csr == 12'h7C0 && rd == 0) begin
      ddata0[h] = gpr[h][rs1];
    end else if (opcode == 7'b1110011 && funct3 == 3'b010 && csr == 12'h7C0 && rs1 == 0) begin
      if (rd != 0) gpr[h][rd] = ddata0[h];
    end else if (opcode == `TRI_OPC_CUSTOM0 && rd == 0 && rs1 == 0 &&
                 funct3 == `TRI_DMOVE_FROM_CSR) begin
      case (csr)
        12'h300: ddata0[h] = csr_mstatus[h];
        12'h340: ddata0[h] = csr_mscratch[h];
        12'h7B2: ddata0[h] = csr_dscratch0[h];
        12'hF14: ddata0[h] = 32'(h);
        default: prog_exception[h] = 1;
      endcase
    end else if (opcode == `TRI_OPC_CUSTOM0 && rd == 0 && rs1 == 0 &&
                 funct3 == `TRI_DMOVE_TO_CSR) begin
      case (csr)
        12'h300: csr_mstatus[h] = ddata0[h];
        12'h340: csr_mscratch[h] = ddata0[h];
        12'h7B2: csr_dscratch0[h] = ddata0[h];
        default: prog_exception[h] = 1;  // unimplemented, or mhartid which is read only
      endcase
    end else begin
      fail($sformatf("hart %0d: transfer word %08h is no transfer", h, word));
      prog_exception[h] = 1;
    end
  endtask

  task automatic check_line(int h, logic [26:0] addr, logic [255:0] data);
    logic [31:0] expected[8];
    if (addr == PROG_BASE[31:5]) begin
      expected[0] = exp_word0;
      expected[1] = exp_word1;
      for (int i = 2; i < 8; i++) expected[i] = tb_progbuf[i-2];
    end else begin
      expected[0] = tb_progbuf[6];
      expected[1] = tb_progbuf[7];
      for (int i = 2; i < 8; i++) expected[i] = EBREAK;
    end
    for (int i = 0; i < 8; i++) begin
      if (data[32*i+:32] !== expected[i])
        fail($sformatf("hart %0d: line %07h word %0d is %08h, expected %08h", h, addr, i,
                       data[32*i+:32], expected[i]));
    end
  endtask

  function automatic logic [31:0] jal_offset(logic [31:0] word);
    return {{12{word[31]}}, word[19:12], word[20], word[30:21], 1'b0};
  endfunction

  task automatic model_reset_hart(int h);
    hs[h] = S_RUNNING;
    ps[h] = P_FETCH;
    timer[h] = 0;
    fetch_pending[h] = 0;
    stop_after_done[h] = 0;
    prog_exception[h] = 0;
    h_halted[h] <= 1'b0;
    h_running[h] <= 1'b0;
    h_stopped[h] <= 1'b0;
  endtask

  task automatic finish_program(int h);
    h_done_valid[h] <= 1'b1;
    h_done_exception[h] <= prog_exception[h];
    h_done_data0[h] <= ddata0[h];
    h_done_data1[h] <= ddata1[h];
    h_running[h] <= 1'b0;
    dones_sent++;
    last_done_cycle = cyc + 1;
    if (stop_after_done[h]) begin
      hs[h] = S_DRAINING;
      timer[h] = random_delay(2);
    end else begin
      hs[h] = S_HALTED;
    end
  endtask

  task automatic model_step(int h);
    int t, c;
    bit start, abort, answer, expected_answer;
    logic [31:0] word;
    t = h / CPT;
    c = h % CPT;
    start = t_cmd_start[t] && t_cmd_core == 2'(c);
    abort = t_cmd_abort[t] && t_cmd_core == 2'(c);
    answer = t_fetch_valid[t] && t_fetch_core == 2'(c);
    expected_answer = fetch_pending[h] && cyc == fetch_cycle[h] + 4;

    h_resume_ack[h] <= 1'b0;
    h_fetch_valid[h] <= 1'b0;
    h_done_valid[h] <= 1'b0;

    // Link checks
    if (answer && !expected_answer) fail($sformatf("hart %0d: fetch answer without a fetch", h));
    if (!answer && expected_answer) fail($sformatf("hart %0d: no answer four cycles after its fetch", h));
    if (expected_answer) begin
      fetch_pending[h] = 0;
      if (answer) begin
        fetches_checked++;
        line_data[h] = t_fetch_data;
        line_err[h] = t_fetch_err;
        if (t_fetch_err) fetch_errors_seen++;
        if (line_addr[h][26:1] == PROG_BASE[31:6]) begin
          if (t_fetch_err) fail($sformatf("hart %0d: program line answered with an error", h));
          else check_line(h, line_addr[h], t_fetch_data);
        end else if (!t_fetch_err) begin
          fail($sformatf("hart %0d: line %07h outside the program area answered", h, line_addr[h]));
        end
      end
    end
    if (start) begin
      starts_seen++;
      if (!exp_start) fail($sformatf("hart %0d: unexpected command start", h));
      else if (h != exp_hart) fail($sformatf("hart %0d: start meant for hart %0d", h, exp_hart));
      if (t_cmd_data0 !== exp_data0 || t_cmd_data1 !== exp_data1)
        fail($sformatf("hart %0d: start data %08h %08h, expected %08h %08h", h, t_cmd_data0,
                       t_cmd_data1, exp_data0, exp_data1));
      if (hs[h] != S_HALTED) fail($sformatf("hart %0d: start while not halted (state %0d)", h, hs[h]));
    end
    if (abort) aborts_seen++;
    if (t_resume_req[h] && hs[h] != S_HALTED)
      fail($sformatf("hart %0d: resume while not halted (state %0d)", h, hs[h]));
    if (t_hart_reset && hs[h] != S_STOPPED && hs[h] != S_RESET)
      fail($sformatf("hart %0d: reset before it stopped (state %0d)", h, hs[h]));

    // Stray requests from harts that run no command
    if (stray_fetch[h]) begin
      h_fetch_valid[h] <= 1'b1;
      h_fetch_addr[h]  <= PROG_BASE[31:5];
      stray_fetch[h] = 1'b0;
    end
    if (stray_done[h]) begin
      h_done_valid[h] <= 1'b1;
      h_done_exception[h] <= 1'b1;
      h_done_data0[h] <= 32'hDEAD_0000 | 32'(h);
      h_done_data1[h] <= 32'hDEAD_1000 | 32'(h);
      stray_done[h] = 1'b0;
    end

    case (hs[h])
      S_RUNNING, S_HALTING: begin
        if (t_stop) begin
          hs[h] = S_DRAINING;
          timer[h] = random_delay(stop_delay_max);
        end else if (hs[h] == S_RUNNING && t_halt_req[h]) begin
          hs[h] = S_HALTING;
          timer[h] = 1 + random_delay(halt_delay_max);
        end else if (hs[h] == S_HALTING) begin
          if (timer[h] == 0) begin
            hs[h] = S_HALTED;
            h_halted[h] <= 1'b1;
            halts_seen[h]++;
          end else begin
            timer[h]--;
          end
        end
      end
      S_HALTED: begin
        if (t_stop) begin
          hs[h] = S_DRAINING;
          timer[h] = random_delay(4);
        end else if (start) begin
          hs[h] = S_PROG;
          ps[h] = P_FETCH;
          pc[h] = PROG_BASE;
          prog_exception[h] = 0;
          stop_after_done[h] = 0;
          ddata0[h] = t_cmd_data0;
          ddata1[h] = t_cmd_data1;
          h_running[h] <= 1'b1;
        end else if (t_resume_req[h]) begin
          hs[h] = S_RESUMING;
          timer[h] = random_delay(3);
        end
      end
      S_RESUMING: begin
        if (t_stop) begin
          hs[h] = S_DRAINING;
          timer[h] = random_delay(4);
        end else if (timer[h] == 0) begin
          hs[h] = S_RUNNING;
          h_halted[h] <= 1'b0;
          h_resume_ack[h] <= 1'b1;
        end else begin
          timer[h]--;
        end
      end
      S_PROG: begin
        if ((abort || t_stop) && ps[h] != P_END) begin
          ps[h] = P_END;
          timer[h] = end_delay();
        end
        if (t_stop) stop_after_done[h] = 1;
        case (ps[h])
          P_FETCH: begin
            h_fetch_valid[h] <= 1'b1;
            h_fetch_addr[h] <= pc[h][31:5];
            line_addr[h] = pc[h][31:5];
            fetch_pending[h] = 1;
            fetch_cycle[h] = cyc + 1;
            ps[h] = P_WAIT;
          end
          P_WAIT: begin
            if (!fetch_pending[h]) begin
              ps[h] = P_EXEC;
              timer[h] = random_delay(2);
            end
          end
          P_EXEC: begin
            if (timer[h] != 0) begin
              timer[h]--;
            end else if (line_err[h]) begin
              prog_exception[h] = 1;
              ps[h] = P_END;
              timer[h] = end_delay();
            end else begin
              word = line_data[h][32*pc[h][4:2]+:32];
              if (pc[h] == PROG_BASE) begin
                run_transfer(h, word);
                pc[h] += 4;
              end else if (word == EBREAK) begin
                ps[h] = P_END;
                timer[h] = end_delay();
              end else if (word == ILLEGAL) begin
                prog_exception[h] = 1;
              end else if (word[11:0] == 12'h06F) begin
                pc[h] += jal_offset(word);
              end else begin
                pc[h] += 4;
              end
              if (prog_exception[h] && ps[h] != P_END) begin
                ps[h] = P_END;
                timer[h] = end_delay();
              end else if (ps[h] == P_EXEC) begin
                timer[h] = random_delay(2);
                if (pc[h][31:5] != line_addr[h]) ps[h] = P_FETCH;
              end
            end
          end
          default: begin
            if (timer[h] == 0) finish_program(h);
            else timer[h]--;
          end
        endcase
      end
      S_DRAINING: begin
        if (timer[h] == 0) begin
          hs[h] = S_STOPPED;
          h_stopped[h] <= 1'b1;
        end else begin
          timer[h]--;
        end
      end
      S_STOPPED: begin
        if (t_hart_reset) begin
          hs[h] = S_RESET;
          h_halted[h] <= 1'b0;
          h_running[h] <= 1'b0;
          h_stopped[h] <= 1'b0;
        end else if (!t_stop) begin
          fail($sformatf("hart %0d: stop dropped without a reset", h));
        end
      end
      default: begin
        if (!t_hart_reset) begin
          if (t_stop) fail($sformatf("hart %0d: released while the stop is still up", h));
          resets_seen[h]++;
          released_cycle = cyc;
          for (int n = 0; n < 32; n++) gpr[h][n] = gpr_reset_value(h, n);
          if (t_reset_halt[h] || t_halt_req[h]) begin
            hs[h] = S_HALTING;
            timer[h] = random_delay(2);
          end else begin
            hs[h] = S_RUNNING;
          end
        end
      end
    endcase
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int h = 0; h < NH; h++) begin
        model_reset_hart(h);
        h_resume_ack[h] <= 1'b0;
        h_fetch_valid[h] <= 1'b0;
        h_done_valid[h] <= 1'b0;
      end
    end else begin
      for (int h = 0; h < NH; h++) model_step(h);
    end
  end

  // CACHE INVALIDATION CHECK
  // A resume that reaches a tile after a completed bus write must come with or after an invalidation.
  bit inval_owed = 0;
  int invals_seen = 0;
  int resumes_after_write = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (t_cache_inval) begin
        inval_owed = 0;
        invals_seen++;
      end
      if (t_resume_req != '0 && inval_owed) fail("resume reached the tiles before the cache invalidation");
      if (m_sba_aw_valid && m_sba_aw_ready) begin
        inval_owed = 1;
        resumes_after_write++;
      end
    end
  end

  // Commands dropped before their start left the module
  int cancels_seen = 0;
  always @(posedge clk) if (rst_n && dut.u_cmd.cancel) cancels_seen++;

  // TILE-SIDE MONITOR
  int resume_pulses[NH];
  int stop_rise = -1, stop_fall = -1, reset_rise = -1, reset_fall = -1;
  int invals_in_sequence = 0;
  bit stop_prev = 0, reset_prev = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      for (int h = 0; h < NH; h++) if (t_resume_req[h]) resume_pulses[h]++;
      if (t_stop && !stop_prev) stop_rise = cyc;
      if (!t_stop && stop_prev) stop_fall = cyc;
      if (t_hart_reset && !reset_prev) reset_rise = cyc;
      if (!t_hart_reset && reset_prev) reset_fall = cyc;
      if (t_cache_inval && (t_stop || stop_prev)) invals_in_sequence++;
      stop_prev  = t_stop;
      reset_prev = t_hart_reset;
    end
  end

  // SYSTEM BUS RESPONDER
  // Addresses with top nibble E answer SLVERR and F answer DECERR, every other address is memory.
  logic [7:0] memory[logic [31:0]];
  int sba_ready_max = 3;
  int sba_rsp_max = 6;
  int sba_rsp_fixed = -1;
  int sba_reads = 0;
  int sba_writes = 0;
  int sba_resp_count[4];
  bit sba_outstanding = 0;
  bit sba_read_outstanding = 0;
  logic [31:0] sba_addr;
  logic [2:0] sba_size;
  int sba_timer = 0;
  int sba_last_response = -1;
  int ready_timer = -1;

  function automatic logic [7:0] memory_byte(logic [31:0] addr);
    if (memory.exists(addr)) return memory[addr];
    return addr[7:0] ^ addr[15:8] ^ 8'h5A;
  endfunction

  function automatic logic [1:0] region_resp(logic [31:0] addr);
    if (addr[31:28] == 4'hE) return 2'b10;
    if (addr[31:28] == 4'hF) return 2'b11;
    return 2'b00;
  endfunction

  always @(posedge clk) begin
    s_sba_r_valid  <= 1'b0;
    s_sba_b_valid  <= 1'b0;
    m_sba_ar_ready <= 1'b0;
    m_sba_aw_ready <= 1'b0;
    if (!rst_n) begin
      sba_outstanding = 0;
      ready_timer = -1;
    end else begin
      // Address handshake
      if ((m_sba_ar_valid && m_sba_ar_ready) || (m_sba_aw_valid && m_sba_aw_ready)) begin
        if (sba_outstanding) fail("second system bus access while one is outstanding");
        sba_outstanding = 1;
        sba_read_outstanding = m_sba_ar_valid;
        sba_addr = m_sba_ar_valid ? m_sba_ar_addr : m_sba_aw_addr;
        sba_size = m_sba_ar_valid ? m_sba_ar_size : m_sba_aw_size;
        sba_timer = (sba_rsp_fixed >= 0) ? sba_rsp_fixed : random_delay(sba_rsp_max);
        ready_timer = -1;
        if (m_sba_ar_valid && m_sba_aw_valid) fail("read and write requested together");
        if (sba_size > 3'd2) fail($sformatf("system bus access of size %0d", sba_size));
        if (m_sba_aw_valid) begin
          logic [127:0] expected_data;
          logic [15:0] expected_strb;
          int bytes;
          bytes = 1 << sba_size;
          for (int b = 0; b < 16; b++) expected_data[8*b+:8] = m_sba_w_data[8*(b%bytes)+:8];
          expected_strb = 16'((1 << bytes) - 1) << sba_addr[3:0];
          if (m_sba_w_data !== expected_data) fail("write data not replicated across the beat");
          if (m_sba_w_strb !== expected_strb)
            fail($sformatf("write strobes %04h, expected %04h", m_sba_w_strb, expected_strb));
          if (region_resp(sba_addr) == 2'b00) begin
            for (int b = 0; b < 16; b++) begin
              if (m_sba_w_strb[b]) memory[{sba_addr[31:4], 4'(b)}] = m_sba_w_data[8*b+:8];
            end
          end
          sba_writes++;
        end else begin
          sba_reads++;
        end
      end else if (m_sba_ar_valid || m_sba_aw_valid) begin
        if (sba_outstanding) fail("request while a system bus access is outstanding");
        if (ready_timer < 0) ready_timer = random_delay(sba_ready_max);
        if (ready_timer == 0) begin
          m_sba_ar_ready <= m_sba_ar_valid;
          m_sba_aw_ready <= m_sba_aw_valid;
        end else begin
          ready_timer--;
        end
      end

      // Response
      if (sba_outstanding && !(m_sba_ar_valid && m_sba_ar_ready) &&
          !(m_sba_aw_valid && m_sba_aw_ready)) begin
        if (sba_timer == 0) begin
          logic [1:0] resp;
          resp = region_resp(sba_addr);
          sba_resp_count[resp]++;
          sba_last_response = cyc + 1;
          sba_outstanding = 0;
          if (sba_read_outstanding) begin
            s_sba_r_valid <= 1'b1;
            s_sba_r_resp  <= resp;
            for (int b = 0; b < 16; b++) begin
              s_sba_r_data[8*b+:8] <= memory_byte({sba_addr[31:4], 4'(b)});
            end
          end else begin
            s_sba_b_valid <= 1'b1;
            s_sba_b_resp  <= resp;
          end
        end else begin
          sba_timer--;
        end
      end
    end
  end

  // REGISTER ACCESS
  int access_cycle = 0;  // cycle of the last access

  task automatic dmi_access(input bit write, input logic [6:0] addr, input logic [31:0] data,
                            input logic [3:0] be, output logic [31:0] value, input int offset = -1);
    @(negedge clk);
    s_reg_valid = 1'b1;
    s_reg_write = write;
    s_reg_addr  = (offset >= 0) ? 10'(offset) : {3'd0, addr};
    s_reg_wdata = data;
    s_reg_be    = be;
    #1;
    value = s_reg_rdata;
    access_cycle = cyc;
    @(posedge clk);
    #1;
    s_reg_valid = 1'b0;
  endtask

  task automatic dmi_write(input logic [6:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    dmi_access(1'b1, addr, data, 4'hf, unused);
  endtask

  task automatic dmi_read(input logic [6:0] addr, output logic [31:0] value);
    dmi_access(1'b0, addr, 32'd0, 4'h0, value);
  endtask

  task automatic expect_reg(input string what, input logic [6:0] addr, input logic [31:0] exp,
                            input logic [31:0] mask = 32'hffff_ffff);
    logic [31:0] value;
    dmi_read(addr, value);
    if ((value & mask) !== (exp & mask))
      fail($sformatf("%s: read %08h, expected %08h (mask %08h)", what, value, exp, mask));
  endtask

  task automatic tick(input int n = 1);
    repeat (n) @(posedge clk);
  endtask

  function automatic logic [31:0] dmcontrol(input bit haltreq = 0, input bit resumereq = 0,
                                            input int hartsel = 0, input bit hasel = 0,
                                            input bit ackhavereset = 0, input bit setrh = 0,
                                            input bit clrrh = 0, input bit ndmreset = 0,
                                            input bit dmactive = 1);
    logic [31:0] value;
    value = 0;
    value[31] = haltreq;
    value[30] = resumereq;
    value[28] = ackhavereset;
    value[26] = hasel;
    value[25:16] = 10'(hartsel);
    value[3] = setrh;
    value[2] = clrrh;
    value[1] = ndmreset;
    value[0] = dmactive;
    return value;
  endfunction

  function automatic logic [31:0] access_register(input int regno, input bit write = 0,
                                                  input bit transfer = 1, input bit postexec = 0,
                                                  input bit postincrement = 0, input int aarsize = 2);
    return {8'd0, 1'b0, 3'(aarsize), postincrement, postexec, transfer, write, 16'(regno)};
  endfunction

  // Program word 0 of a command, from the transfer rules of the specification
  function automatic logic [31:0] transfer_word(input logic [31:0] command);
    logic [15:0] regno;
    regno = command[15:0];
    if (!command[17]) return NOP;
    if (regno >= 16'h1000) begin
      if (command[16]) return {12'h7C0, 5'd0, 3'b010, regno[4:0], 7'b1110011};
      return {12'h7C0, regno[4:0], 3'b001, 5'd0, 7'b1110011};
    end
    if (command[16]) return {regno[11:0], 5'd0, 3'd1, 5'd0, 7'b0001011};
    return {regno[11:0], 5'd0, 3'd2, 5'd0, 7'b0001011};
  endfunction

  task automatic expect_command(input int h, input logic [31:0] command, input logic [31:0] data0,
                                input logic [31:0] data1);
    exp_start = 1;
    exp_hart  = h;
    exp_word0 = transfer_word(command);
    exp_word1 = command[18] ? NOP : EBREAK;
    exp_data0 = data0;
    exp_data1 = data1;
  endtask

  task automatic wait_idle(input string what, input int limit = 400);
    logic [31:0] value;
    int n;
    n = 0;
    do begin
      dmi_read(A_ABSTRACTCS, value);
      n++;
    end while (value[12] && n < limit);
    if (value[12]) fail($sformatf("%s: busy never fell", what));
    exp_start = 0;
  endtask

  task automatic wait_status(input string what, input int bit_index, input bit level,
                             input int limit = 300);
    logic [31:0] value;
    int n;
    n = 0;
    do begin
      dmi_read(A_DMSTATUS, value);
      n++;
    end while (value[bit_index] !== level && n < limit);
    if (value[bit_index] !== level) fail($sformatf("%s: dmstatus bit %0d never read %0d", what, bit_index, level));
  endtask

  task automatic wait_sb_idle(input string what, input int limit = 200);
    logic [31:0] value;
    int n;
    n = 0;
    do begin
      dmi_read(A_SBCS, value);
      n++;
    end while (value[21] && n < limit);
    if (value[21]) fail($sformatf("%s: sbbusy never fell", what));
  endtask

  task automatic expect_cmderr(input string what, input int code);
    expect_reg($sformatf("%s cmderr", what), A_ABSTRACTCS, 32'(code) << 8, 32'h0000_0700);
  endtask

  task automatic clear_cmderr();
    dmi_write(A_ABSTRACTCS, 32'h0000_0700);
  endtask

  task automatic halt_harts(input string what, input int hartsel, input logic [15:0] window = 0);
    if (window != 0) dmi_write(A_HAWINDOW, {16'd0, window});
    dmi_write(A_DMCONTROL, dmcontrol(.haltreq(1), .hartsel(hartsel), .hasel(window != 0)));
    wait_status(what, ST_ALLHALTED, 1);
  endtask

  task automatic resume_harts(input string what, input int hartsel, input logic [15:0] window = 0);
    if (window != 0) dmi_write(A_HAWINDOW, {16'd0, window});
    dmi_write(A_DMCONTROL, dmcontrol(.resumereq(1), .hartsel(hartsel), .hasel(window != 0)));
    wait_status(what, ST_ALLRESUMEACK, 1);
    expect_reg({what, " running"}, A_DMSTATUS, 32'd1 << ST_ALLRUNNING, 32'd1 << ST_ALLRUNNING);
  endtask

  task automatic write_progbuf(input int i, input logic [31:0] value);
    dmi_write(7'(A_PROGBUF0 + i), value);
    tb_progbuf[i] = value;
  endtask

  // Runs a command on a halted hart and waits for it, checking cmderr afterwards
  task automatic run_command(input string what, input int h, input logic [31:0] command,
                             input int cmderr = 0);
    logic [31:0] data0, data1;
    dmi_read(A_DATA0, data0);
    dmi_read(A_DATA1, data1);
    expect_command(h, command, data0, data1);
    dmi_write(A_COMMAND, command);
    wait_idle(what);
    expect_cmderr(what, cmderr);
  endtask

  // CASES
  task automatic begin_case();
    case_errors = 0;
  endtask

  task automatic end_case(input string name);
    if (case_errors == 0) begin
      cases_passed++;
      $display("CASE %s: PASS", name);
    end else begin
      cases_failed++;
      $display("CASE %s: FAIL (%0d errors)", name, case_errors);
    end
  endtask

  task automatic cluster_reset();
    @(negedge clk);
    rst_n = 1'b0;
    exp_start = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int h = 0; h < NH; h++) begin
      for (int n = 0; n < 32; n++) gpr[h][n] = gpr_reset_value(h, n);
      csr_mstatus[h] = 32'h0000_1800;
      csr_mscratch[h] = 32'd0;
      csr_dscratch0[h] = 32'd0;
    end
    for (int i = 0; i < 8; i++) tb_progbuf[i] = 32'd0;
    tick(2);
  endtask

  task automatic activate();
    dmi_write(A_DMCONTROL, dmcontrol());
  endtask

`include "tb_dbg_cases.svh"

  initial begin
    cluster_reset();

    case_reset_values();
    case_registers();
    case_halt_resume();
    case_selection();
    case_resume_with_halt();
    case_commands();
    case_command_errors();
    case_busy();
    case_abstractauto();
    case_command_after_resume();
    case_deactivate_command();
    case_deactivate_bus();
    case_ndmreset_pulse();
    case_ndmreset_held();
    case_ndmreset_command();
    case_command_cancel();
    case_halt_on_reset();
    case_sb_errors();
    case_sb_busyerror();
    case_sb_streams();
    case_cache_inval();
    case_cluster_reset();

    $display("coverage: %0d cycles, starts %0d, aborts %0d, dones %0d, fetches %0d, fetch errors %0d", cyc,
             starts_seen, aborts_seen, dones_sent, fetches_checked, fetch_errors_seen);
    $display("coverage: bus reads %0d, writes %0d, OKAY %0d, SLVERR %0d, DECERR %0d, invalidations %0d",
             sba_reads, sba_writes, sba_resp_count[0], sba_resp_count[2], sba_resp_count[3],
             invals_seen);
    $display("dbg: %0d passed, %0d failed", cases_passed, cases_failed);
    if (cases_failed != 0 || errors != 0) $fatal(1, "dbg: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (200000) @(posedge clk);
    $display("CASE watchdog: FAIL simulation ran past 200000 cycles");
    $display("dbg: %0d passed, %0d failed", cases_passed, cases_failed + 1);
    $fatal(1, "dbg: watchdog");
  end

endmodule
