// Unit testbench of tri_bank against a word-array reference model.
`include "tri_defs.vh"

module tb_bank;

  localparam int NDUT = 2;  // 0: SECDED build, 1: build without SECDED
  localparam int ROWS = `TRI_BANK_ROWS;
  localparam int HARTS = `TRI_NUM_HARTS;
  localparam int BANK_ECC = 5;
  localparam int BANK_PLAIN = 18;
  localparam int AMO_FIRST = (`TRI_OP_AMOSWAP);
  localparam int AMO_LAST = (`TRI_OP_AMOMAXU);

  typedef struct {
    bit [3:0]  op;
    bit [5:0]  src;
    bit [4:0]  tag;
    bit        cls;
    bit [31:0] data;
    bit [3:0]  be;
    bit [11:0] row;
    bit        debug;  // a hart or vector request of a command program
  } req_t;

  typedef struct {
    longint    due;
    bit [4:0]  tag;
    bit [5:0]  src;
    bit        cls;
    bit        chk_data;
    bit        chk_err;
    bit [31:0] data;
    bit        err;
    bit        resolve;   // first read of a word left uncertain by a reset
    int        row;
    bit [3:0]  op;
  } exp_t;

  typedef struct {
    bit valid;
    bit rmw;
    bit word_write;
    bit [11:0] row;
  } acc_t;

  typedef bit [31:0] value_q_t[$];

  // CLOCK AND DUT SIGNALS
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                   rst_n    [NDUT];
  logic                   req_valid[NDUT];
  logic                   req_ready[NDUT];
  logic [ `TRI_REQ_W-1:0] req_bus  [NDUT];
  logic                   rsp_valid[NDUT];
  logic [ `TRI_RSP_W-1:0] rsp_bus  [NDUT];
  logic                   inj_arm  [NDUT];
  logic [`TRI_CODE_W-1:0] inj_mask [NDUT];
  logic                   inj_done [NDUT];
  logic                   ecc_ce   [NDUT];
  logic                   ecc_ue   [NDUT];
  logic [ `TRI_ROW_W-1:0] ecc_row  [NDUT];

  tri_bank #(
      .ENABLE_SECDED(1)
  ) u_dut_ecc (
      .clk              (clk),
      .rst_n            (rst_n[0]),
      .s_req_valid      (req_valid[0]),
      .s_req_ready      (req_ready[0]),
      .s_req            (req_bus[0]),
      .m_rsp_valid      (rsp_valid[0]),
      .m_rsp            (rsp_bus[0]),
      .ecc_inject_arm   (inj_arm[0]),
      .ecc_inject_mask  (inj_mask[0]),
      .ecc_inject_done  (inj_done[0]),
      .ecc_corrected    (ecc_ce[0]),
      .ecc_uncorrectable(ecc_ue[0]),
      .ecc_row          (ecc_row[0])
  );

  tri_bank #(
      .ENABLE_SECDED(0)
  ) u_dut_plain (
      .clk              (clk),
      .rst_n            (rst_n[1]),
      .s_req_valid      (req_valid[1]),
      .s_req_ready      (req_ready[1]),
      .s_req            (req_bus[1]),
      .m_rsp_valid      (rsp_valid[1]),
      .m_rsp            (rsp_bus[1]),
      .ecc_inject_arm   (inj_arm[1]),
      .ecc_inject_mask  (inj_mask[1]),
      .ecc_inject_done  (inj_done[1]),
      .ecc_corrected    (ecc_ce[1]),
      .ecc_uncorrectable(ecc_ue[1]),
      .ecc_row          (ecc_row[1])
  );

  // SECDED CODEC UNDER TEST ON ITS OWN
  logic [31:0] codec_data;
  logic [ 6:0] codec_check;
  logic [38:0] codec_code;
  logic [31:0] codec_out;
  logic        codec_single;
  logic        codec_double;

  tri_secded_enc u_codec_enc (
      .data (codec_data),
      .check(codec_check)
  );

  tri_secded_dec u_codec_dec (
      .code        (codec_code),
      .data        (codec_out),
      .single_error(codec_single),
      .double_error(codec_double)
  );

  // TESTBENCH STATE
  longint cycle_count = 0;
  always @(posedge clk) cycle_count <= cycle_count + 1;

  int errors = 0;
  int tests_passed = 0;
  int tests_failed = 0;
  int test_errors_at_start;
  string test_name;
  int checks = 0;

  // reference model, one per DUT
  bit [31:0] model_mem[NDUT][ROWS];
  bit model_known[NDUT][ROWS];
  bit model_poison[NDUT][ROWS];
  bit model_uncertain[NDUT][ROWS];
  bit resv_valid[NDUT][HARTS];
  bit [11:0] resv_row[NDUT][HARTS];
  value_q_t history[int];  // values a word held since the last checkpoint
  bit tracking = 0;

  exp_t exp_q0[$];
  exp_t exp_q1[$];
  acc_t acc_prev1[NDUT];
  acc_t acc_prev2[NDUT];
  bit inj_clear[NDUT];
  bit inj_rearm[NDUT];  // keep arm high in the done cycle, as a re-arm write would
  int inj_done_count[NDUT];
  int ce_count[NDUT];
  int ue_count[NDUT];
  int ce_rows[NDUT][$];
  int ue_rows[NDUT][$];
  bit [4:0] next_tag[NDUT][64];

  // coverage of internal cases, read through hierarchy
  int cov_combine, cov_forward, cov_fwd_rmw, cov_drain_alloc, cov_through, cov_cancel, cov_sc_late;
  int cov_corr_taken, cov_corr_dropped, cov_take, cov_full;

  // TEST SEQUENCES
  // Kept in a class so that Verilator compiles each task once instead of
  // inlining every call into the main process.
  class bank_tests;

    function automatic void fail(string msg);
      errors++;
      $display("ERROR [%0t] %s: %s", $time, test_name, msg);
    endfunction

    task automatic begin_test(string name);
      test_name = name;
      test_errors_at_start = errors;
    endtask

    task automatic end_test();
      if (errors == test_errors_at_start) begin
        tests_passed++;
        $display("PASS %s", test_name);
      end else begin
        tests_failed++;
        $display("FAIL %s (%0d errors)", test_name, errors - test_errors_at_start);
      end
    endtask

    // REQUEST PACKING
    function automatic logic [`TRI_REQ_W-1:0] pack(req_t r, int bank);
      logic [`TRI_REQ_W-1:0] v;
      v = '0;
      v[`TRI_REQ_TAG_LSB+:`TRI_TAG_W] = r.tag;
      v[`TRI_REQ_SRC_LSB+:`TRI_SRC_W] = r.src;
      v[`TRI_REQ_CLS_LSB] = r.cls;
      v[`TRI_REQ_DATA_LSB+:32] = r.data;
      v[`TRI_REQ_BE_LSB+:4] = r.be;
      v[`TRI_REQ_BANK_LSB+:`TRI_BANK_W] = bank[`TRI_BANK_W-1:0];
      v[`TRI_REQ_ROW_LSB+:`TRI_ROW_W] = r.row;
      v[`TRI_REQ_OP_LSB+:`TRI_OP_W] = r.op;
      return v;
    endfunction

    function automatic req_t mk(bit [3:0] op, int row, bit [31:0] data = 0, int src = 0,
                                bit [3:0] be = 4'hf);
      req_t r;
      r.op   = op;
      r.row  = row[11:0];
      r.data = data;
      r.src  = src[5:0];
      r.be   = be;
      r.cls  = (src >= 16);
      r.tag  = 0;
      r.debug = 0;
      return r;
    endfunction

    // REFERENCE MODEL
    function automatic bit [31:0] amo_ref(bit [3:0] op, bit [31:0] a, bit [31:0] b);
      case (op)
        `TRI_OP_AMOSWAP: return b;
        `TRI_OP_AMOADD: return a + b;
        `TRI_OP_AMOXOR: return a ^ b;
        `TRI_OP_AMOAND: return a & b;
        `TRI_OP_AMOOR: return a | b;
        `TRI_OP_AMOMIN: return (int'(a) < int'(b)) ? a : b;
        `TRI_OP_AMOMAX: return (int'(a) > int'(b)) ? a : b;
        `TRI_OP_AMOMINU: return (a < b) ? a : b;
        `TRI_OP_AMOMAXU: return (a > b) ? a : b;
        default: return 32'hdead_beef;
      endcase
    endfunction

    function automatic bit [31:0] merge_ref(bit [31:0] old, bit [31:0] data, bit [3:0] be);
      bit [31:0] r = old;
      for (int b = 0; b < 4; b++) if (be[b]) r[b*8+:8] = data[b*8+:8];
      return r;
    endfunction

    function automatic bit is_amo(bit [3:0] op);
      return op >= `TRI_OP_AMOSWAP && op <= `TRI_OP_AMOMAXU;
    endfunction

    function automatic void note_value(int d, int row);
      int key = d * ROWS + row;
      if (tracking) history[key].push_back(model_mem[d][row]);
    endfunction

    function automatic void clear_resv_row(int d, int row);
      for (int h = 0; h < HARTS; h++) if (resv_row[d][h] == row[11:0]) resv_valid[d][h] = 0;
    endfunction

    function automatic void set_word(int d, int row, bit [31:0] value);
      model_mem[d][row] = value;
      model_known[d][row] = 1;
      model_poison[d][row] = 0;
      model_uncertain[d][row] = 0;
      note_value(d, row);
    endfunction

    // Applies one accepted request in grant order and returns the expected response.
    function automatic exp_t model_apply(int d, req_t r, output bit word_write);
      exp_t e;
      int row = r.row;
      bit known = model_known[d][row] && !model_uncertain[d][row];
      bit [31:0] old = model_mem[d][row];
      bit poison = model_poison[d][row];
      bit from_hart = r.src < HARTS;
      e.tag = r.tag;
      e.src = r.src;
      e.cls = r.cls;
      e.row = row;
      e.op = r.op;
      e.resolve = 0;
      e.chk_data = 1;
      e.chk_err = 1;
      e.err = 0;
      e.data = 0;
      word_write = 0;
      if (model_uncertain[d][row] && r.op != `TRI_OP_READ && r.op != `TRI_OP_LR &&
        !(r.op == `TRI_OP_WRITE && r.be == 4'hf))
        fail($sformatf("test drove op %0d to uncertain row %0d", r.op, row));
      case (r.op)
        `TRI_OP_READ, `TRI_OP_LR: begin
          e.data = old;
          e.err = poison;
          e.chk_data = known && !poison;
          e.chk_err = known;
          e.resolve = model_uncertain[d][row];
          if (r.op == `TRI_OP_LR && from_hart) begin
            resv_valid[d][r.src] = 1;
            resv_row[d][r.src]   = r.row;
          end
        end
        `TRI_OP_WRITE: begin
          if (r.be == 4'hf) begin
            set_word(d, row, r.data);
            word_write = 1;
          end else begin
            e.err = poison;
            e.chk_err = known;
            if (known) begin
              model_mem[d][row] = merge_ref(old, r.data, r.be);
              note_value(d, row);
            end
          end
          clear_resv_row(d, row);
        end
        `TRI_OP_SC: begin
          bit ok = from_hart && resv_valid[d][r.src] && resv_row[d][r.src] == r.row;
          if (from_hart) resv_valid[d][r.src] = 0;
          e.data = ok ? `TRI_SC_SUCCESS : `TRI_SC_FAIL;
          if (ok) begin
            set_word(d, row, r.data);
            clear_resv_row(d, row);
            word_write = 1;
          end
        end
        default: begin
          if (!is_amo(r.op)) fail("testbench drove a reserved op");
          e.data = old;
          e.err = poison;
          e.chk_data = known && !poison;
          e.chk_err = known;
          if (known) begin
            model_mem[d][row] = amo_ref(r.op, old, r.data);
            note_value(d, row);
          end
          clear_resv_row(d, row);
        end
      endcase
      return e;
    endfunction

    function automatic void push_exp(int d, exp_t e);
      if (d == 0) exp_q0.push_back(e);
      else exp_q1.push_back(e);
    endfunction

    function automatic int exp_size(int d);
      return d == 0 ? exp_q0.size() : exp_q1.size();
    endfunction

    function automatic exp_t pop_exp(int d);
      return d == 0 ? exp_q0.pop_front() : exp_q1.pop_front();
    endfunction

    function automatic exp_t peek_exp(int d);
      return d == 0 ? exp_q0[0] : exp_q1[0];
    endfunction

    function automatic void flush_exp(int d);
      if (d == 0) exp_q0.delete();
      else exp_q1.delete();
    endfunction

    // RESPONSE CHECK
    function automatic void check_outputs(int d);
      if (rsp_valid[d]) begin
        bit [4:0] tag = rsp_bus[d][`TRI_RSP_TAG_LSB+:`TRI_TAG_W];
        bit [5:0] src = rsp_bus[d][`TRI_RSP_SRC_LSB+:`TRI_SRC_W];
        bit cls = rsp_bus[d][`TRI_RSP_CLS_LSB];
        bit err = rsp_bus[d][`TRI_RSP_ERR_LSB];
        bit [31:0] data = rsp_bus[d][`TRI_RSP_DATA_LSB+:32];
        if (exp_size(d) == 0) begin
          if (rst_n[d]) fail($sformatf("dut%0d response without a request", d));
        end else begin
          exp_t e = pop_exp(d);
          checks++;
          if (e.due != cycle_count)
            fail($sformatf("dut%0d response in cycle %0d, expected %0d", d, cycle_count, e.due));
          if (tag != e.tag || src != e.src || cls != e.cls)
            fail($sformatf(
                 "dut%0d response id src %0d tag %0d, expected src %0d tag %0d",
                 d,
                 src,
                 tag,
                 e.src,
                 e.tag
                 ));
          if (e.chk_err && err != e.err)
            fail($sformatf("dut%0d row %0d op %0d err %0d, expected %0d", d, e.row, e.op, err, e.err
                 ));
          if (e.chk_data && data != e.data)
            fail($sformatf(
                 "dut%0d row %0d op %0d data %08x, expected %08x", d, e.row, e.op, data, e.data));
          if (e.resolve) begin
            int key = d * ROWS + e.row;
            bit found = 0;
            if (history.exists(key)) begin
              value_q_t seen = history[key];
              foreach (seen[i]) if (seen[i] == data) found = 1;
            end
            if (model_known[d][e.row] && model_mem[d][e.row] == data) found = 1;
            if (!found)
              fail($sformatf("dut%0d row %0d after reset holds %08x, never written", d, e.row, data
                   ));
            if (err) fail($sformatf("dut%0d row %0d error after reset", d, e.row));
            model_mem[d][e.row] = data;
            model_known[d][e.row] = 1;
            model_uncertain[d][e.row] = 0;
          end
        end
      end else if (exp_size(d) != 0 && peek_exp(d).due <= cycle_count) begin
        void'(pop_exp(d));
        fail($sformatf("dut%0d missing response", d));
      end
      if (ecc_ce[d]) begin
        ce_count[d]++;
        ce_rows[d].push_back(ecc_row[d]);
      end
      if (ecc_ue[d]) begin
        ue_count[d]++;
        ue_rows[d].push_back(ecc_row[d]);
      end
      if (inj_done[d]) begin
        inj_done_count[d]++;
        if (inj_rearm[d]) inj_rearm[d] = 0;
        else inj_clear[d] = 1;
      end
    endfunction

    function automatic void sample_coverage();
      if (u_dut_ecc.u_wfifo.write_valid && !u_dut_ecc.u_wfifo.write_alloc) cov_combine++;
      if (u_dut_ecc.p1_valid_reg && u_dut_ecc.p1_fwd_fifo_reg) cov_forward++;
      if (u_dut_ecc.p1_valid_reg && u_dut_ecc.p1_fwd_rmw_reg) cov_fwd_rmw++;
      if (u_dut_ecc.u_wfifo.write_alloc &&
        u_dut_ecc.drain_valid && u_dut_ecc.drain_row == u_dut_ecc.req_row)
        cov_drain_alloc++;
      if (u_dut_ecc.port_through) cov_through++;
      if (u_dut_ecc.cancel_next) cov_cancel++;
      if (u_dut_ecc.p1_valid_reg && u_dut_ecc.p1_sc_reg) cov_sc_late++;
      if (u_dut_ecc.u_wfifo.corr_taken) cov_corr_taken++;
      if (u_dut_ecc.corr_valid && !u_dut_ecc.u_wfifo.corr_taken) cov_corr_dropped++;
      if (u_dut_ecc.u_wfifo.take_valid) cov_take++;
      if (u_dut_ecc.fifo_full) cov_full++;
    endfunction

    // ONE CYCLE
    // Called at the falling edge: drives the request of this cycle, then checks
    // the outputs of this cycle and applies an accepted request to the model.
    req_t idle_req;
    bit   last_accepted;

    task automatic step_multi(bit valid[NDUT], req_t r[NDUT]);
      bit acc[NDUT];
      bit sc_full_miss[NDUT];
      for (int d = 0; d < NDUT; d++) begin
        if (inj_clear[d]) begin
          inj_arm[d]   = 0;
          inj_clear[d] = 0;
        end
        if (valid[d]) begin
          r[d].tag = next_tag[d][r[d].src];
          // Harts and vector units number their tags below the debug marker.
          if (r[d].src < `TRI_SRC_HOST) r[d].tag[`TRI_TAG_DEBUG_BIT] = r[d].debug;
        end
        req_valid[d] = valid[d];
        req_bus[d]   = pack(r[d], d == 0 ? BANK_ECC : BANK_PLAIN);
      end
      #1;
      for (int d = 0; d < NDUT; d++) begin
        bit exp_ready;
        exp_ready = rst_n[d] && !(acc_prev2[d].valid && acc_prev2[d].rmw &&
                  !(acc_prev1[d].valid && acc_prev1[d].word_write &&
                    acc_prev1[d].row == acc_prev2[d].row));
        if (req_ready[d] !== exp_ready)
          fail($sformatf("dut%0d ready %0b, expected %0b", d, req_ready[d], exp_ready));
        acc[d] = valid[d] && req_ready[d];
        sc_full_miss[d] = d == 0 ? (u_dut_ecc.fifo_full && !u_dut_ecc.fifo_hit) :
            (u_dut_plain.fifo_full && !u_dut_plain.fifo_hit);
      end
      sample_coverage();
      for (int d = 0; d < NDUT; d++) begin
        acc_t a;
        check_outputs(d);
        a.valid = 0;
        a.rmw = 0;
        a.word_write = 0;
        a.row = r[d].row;
        if (acc[d]) begin
          exp_t e;
          bit   ww;
          e = model_apply(d, r[d], ww);
          e.due = cycle_count + 1;
          push_exp(d, e);
          next_tag[d][r[d].src]++;
          a.valid = 1;
          // A successful SC that finds the FIFO full with no entry for its word
          // writes back like a read-modify-write.
          a.rmw = is_amo(r[d].op) || (r[d].op == `TRI_OP_WRITE && r[d].be != 4'hf) ||
              (r[d].op == `TRI_OP_SC && ww && sc_full_miss[d]);
          a.word_write = ww;
        end
        acc_prev2[d] = acc_prev1[d];
        acc_prev1[d] = a;
      end
      last_accepted = acc[0] || acc[1];
      @(negedge clk);
    endtask

    int cur = 0;  // DUT driven by the single-bank helpers

    task automatic step(bit valid, req_t r = idle_req);
      bit   v [NDUT];
      req_t rr[NDUT];
      for (int d = 0; d < NDUT; d++) begin
        v[d]  = (d == cur) && valid;
        rr[d] = (d == cur) ? r : idle_req;
      end
      step_multi(v, rr);
    endtask

    // Issues one request, repeating it until it is accepted.
    task automatic issue(req_t r);
      int guard = 0;
      do begin
        step(1, r);
        guard++;
      end while (!last_accepted && guard < 10);
      if (!last_accepted) fail("request never accepted");
    endtask

    task automatic idle(int n);
      repeat (n) step(0);
    endtask

    task automatic rd(int row, int src = 0);
      issue(mk(`TRI_OP_READ, row, 0, src));
    endtask

    task automatic wr(int row, bit [31:0] data, int src = 0, bit [3:0] be = 4'hf);
      issue(mk(`TRI_OP_WRITE, row, data, src, be));
    endtask

    task automatic drain_all();
      idle(8);
      if (exp_size(cur) != 0) fail("responses outstanding after drain");
    endtask

    // RAM PEEK
    function automatic bit [38:0] ram_peek(int d, int row);
      if (d == 0)
        return row < 2048 ? u_dut_ecc.u_ram.u_low.mem[row] : u_dut_ecc.u_ram.u_high.mem[row-2048];
      else
        return row < 2048 ? u_dut_plain.u_ram.u_low.mem[row] : u_dut_plain.u_ram.u_high.mem[row-2048];
    endfunction

    function automatic bit fifo_full(int d);
      return d == 0 ? u_dut_ecc.fifo_full : u_dut_plain.fifo_full;
    endfunction

    function automatic int fifo_count(int d);
      int n = 0;
      bit [3:0] v = d == 0 ? u_dut_ecc.u_wfifo.valid_reg : u_dut_plain.u_wfifo.valid_reg;
      for (int i = 0; i < 4; i++) n += v[i];
      return n;
    endfunction

    // Writes a word through an empty FIFO with the injection mask armed, so the
    // drain that follows is the bank's next RAM write.
    task automatic inject_word(int row, bit [31:0] value, bit [38:0] mask);
      int count_before = inj_done_count[cur];
      drain_all();
      if (fifo_count(cur) != 0) fail("FIFO not empty before injection");
      inj_mask[cur] = mask;
      inj_arm[cur]  = 1;
      wr(row, value);
      idle(3);
      if (inj_done_count[cur] != count_before + 1) fail("injection not applied exactly once");
      if (inj_arm[cur]) fail("injection still armed");
      if (($countones(mask) == 2) && cur == 0) model_poison[cur][row] = 1;
      drain_all();
    endtask

    function automatic int count_rows(int q[$], int row);
      int n = 0;
      foreach (q[i]) if (q[i] == row) n++;
      return n;
    endfunction

    function automatic bit [38:0] one_bit(int b);
      return 39'd1 << b;
    endfunction

    // TESTS
    task automatic test_codec();
      bit [31:0] words[$];
      int bad = 0;
      begin_test("secded_codec");
      words = '{32'h0, 32'hffff_ffff, 32'h8000_0000, 32'h0000_0001, 32'h5555_aaaa};
      repeat (40) words.push_back($urandom);
      foreach (words[w]) begin
        bit [38:0] good;
        codec_data = words[w];
        #1;
        good = {codec_check, codec_data};
        codec_code = good;
        #1;
        if (codec_out != words[w] || codec_single || codec_double) bad++;
        for (int i = 0; i < 39; i++) begin
          codec_code = good ^ one_bit(i);
          #1;
          if (codec_out != words[w] || !codec_single || codec_double) bad++;
          for (int j = i + 1; j < 39; j++) begin
            codec_code = good ^ one_bit(i) ^ one_bit(j);
            #1;
            if (codec_single || !codec_double) bad++;
          end
        end
      end
      if (bad != 0) fail($sformatf("%0d codec mismatches", bad));
      @(negedge clk);
      end_test();
    endtask

    task automatic test_init(int d);
      cur = d;
      begin_test($sformatf("dut%0d_init_all_rows", d));
      for (int row = 0; row < ROWS; row++) wr(row, row * 32'h9e37_79b1 ^ d);
      drain_all();
      for (int row = 0; row < ROWS; row += 7) rd(row);
      rd(2047);
      rd(2048);
      rd(4095);
      drain_all();
      end_test();
    endtask

    bit [31:0] edges[$] = '{
        32'h0,
        32'h1,
        32'hffff_ffff,
        32'h7fff_ffff,
        32'h8000_0000,
        32'h8000_0001,
        32'hffff_fffe,
        32'h1234_5678
    };

    task automatic test_ops(int d);
      bit [3:0] amo_ops[$];
      cur = d;
      for (int op = AMO_FIRST; op <= AMO_LAST; op++) amo_ops.push_back(4'(op));
      begin_test($sformatf("dut%0d_amo_edges", d));
      foreach (amo_ops[k]) begin
        foreach (edges[a]) begin
          foreach (edges[b]) begin
            int row = $urandom_range(0, ROWS - 1);
            wr(row, edges[a], $urandom_range(0, 34));
            idle($urandom_range(0, 2));
            issue(mk(amo_ops[k], row, edges[b], $urandom_range(0, 34)));
            idle($urandom_range(0, 2));
            rd(row);
          end
        end
      end
      drain_all();
      end_test();

      begin_test($sformatf("dut%0d_subword_writes", d));
      for (int be = 0; be < 16; be++) begin
        foreach (edges[a]) begin
          int row = $urandom_range(0, ROWS - 1);
          wr(row, edges[a]);
          idle($urandom_range(0, 2));
          wr(row, $urandom, $urandom_range(0, 34), be[3:0]);
          idle($urandom_range(0, 2));
          rd(row);
          issue(mk(`TRI_OP_LR, row, 0, $urandom_range(0, 15)));
        end
      end
      drain_all();
      end_test();
    endtask

    // Short sequences around one word with random fillers, checked by the model.
    task automatic filler(int w);
      int other = (w + 1 + $urandom_range(0, 5)) % ROWS;
      case ($urandom_range(
          0, 5
      ))
        0: step(0);
        1: rd(other);
        2: wr(other, $urandom);
        3: wr(other, $urandom, 0, 4'b0011);
        4: issue(mk(`TRI_OP_AMOADD, other, 1, 3));
        default: rd(w);
      endcase
    endtask

    task automatic test_fifo_sequences(int d, int count);
      cur = d;
      begin_test($sformatf("dut%0d_fifo_sequences", d));
      repeat (count) begin
        int w = $urandom_range(100, 130);
        int len = $urandom_range(2, 8);
        for (int i = 0; i < len; i++) begin
          case ($urandom_range(
              0, 7
          ))
            0, 1: wr(w, $urandom, $urandom_range(0, 34));
            2: wr(w, $urandom, $urandom_range(0, 34), $urandom_range(0, 14));
            3, 4: rd(w, $urandom_range(0, 34));
            5: issue(mk(`TRI_OP_AMOADD, w, 1, $urandom_range(0, 34)));
            6: issue(mk(`TRI_OP_AMOSWAP, w, $urandom, $urandom_range(0, 34)));
            default: issue(mk(`TRI_OP_LR, w, 0, $urandom_range(0, 15)));
          endcase
          repeat ($urandom_range(0, 2)) filler(w);
        end
      end
      drain_all();
      end_test();
    endtask

    task automatic test_draining_entry(int d);
      int w = 300;
      int count_before;
      cur = d;
      begin_test($sformatf("dut%0d_draining_entry", d));
      drain_all();
      count_before = cov_drain_alloc;
      wr(w, 32'haaaa_0001);  // allocates, FIFO was empty
      wr(w, 32'hbbbb_0002);  // same cycle the first entry drains
      if (d == 0 && cov_drain_alloc != count_before + 1)
        fail("write did not meet the draining entry");
      drain_all();
      if (ram_peek(d, w) [31:0] != 32'hbbbb_0002) fail("RAM does not hold the newer store");
      rd(w);
      drain_all();
      end_test();

      begin_test($sformatf("dut%0d_lock_release_take", d));
      for (int gap = 0; gap < 4; gap++) begin
        for (int kind = 0; kind < 3; kind++) begin
          wr(w, 1);
          drain_all();
          wr(w, 0, 0);  // release
          repeat (gap) begin
            if (kind == 0) step(0);
            else if (kind == 1) wr(w + 1, $urandom);
            else rd(w + 1);
          end
          issue(mk(`TRI_OP_AMOSWAP, w, 1, 1));  // taken: returns 0
          if (model_mem[d][w] != 1) fail("model lock state");
          issue(mk(`TRI_OP_AMOSWAP, w, 1, 2));  // held: returns 1
          idle($urandom_range(0, 3));
          rd(w);
          drain_all();
          if (ram_peek(d, w) [31:0] != 1)
            fail($sformatf("lock word %0d after gap %0d kind %0d", ram_peek(d, w) [31:0], gap, kind
                 ));
        end
      end
      end_test();
    endtask

    // Leaves four single-bit corrections of rows base..base+3 in the FIFO.
    task automatic fill_with_corrections(int base, bit with_extra_read);
      for (int i = 0; i < 4; i++) inject_word(base + i, 32'h0c0c_0000 + i, one_bit(3 + 5 * i));
      for (int i = 0; i < 4; i++) rd(base + i);
      if (with_extra_read) rd(base + 10);
    endtask

    task automatic test_case1_lock();
      int w = 500;
      cur = 0;
      begin_test("dut0_full_fifo_amoswap_then_store");
      wr(w, 1);
      drain_all();
      fill_with_corrections(600, 1);
      if (!fifo_full(0)) fail("FIFO not full before the AMO");
      issue(mk(`TRI_OP_AMOSWAP, w, 1, 1));
      if (!fifo_full(0)) fail("FIFO not full before the store");
      wr(w, 0, 2);
      idle(1);
      drain_all();
      if (ram_peek(0, w) [31:0] != 0) fail("stale AMO write-back overwrote the store");
      rd(w);
      drain_all();
      end_test();

      begin_test("dut0_write_through_when_full");
      fill_with_corrections(620, 1);
      if (!fifo_full(0)) fail("FIFO not full");
      begin
        int count_before = cov_through;
        wr(700, 32'h7777_0001);
        rd(700);
        wr(620, 32'h7777_0002);  // has an entry: combines
        rd(620);
        if (cov_through != count_before + 1) fail("expected exactly one write-through");
      end
      drain_all();
      rd(700);
      rd(620);
      drain_all();
      end_test();
    endtask

    // An SC that finds the FIFO full takes the read-modify-write path, and a
    // store accepted in the next cycle must survive its trailing write.
    task automatic test_sc_late();
      int w = 520;
      int late_before;
      int ue_before;
      cur = 0;
      begin_test("dut0_full_fifo_sc_then_store");
      wr(w, 1);
      drain_all();
      issue(mk(`TRI_OP_LR, w, 0, 3));
      fill_with_corrections(640, 1);
      if (!fifo_full(0)) fail("FIFO not full before the SC");
      late_before = cov_sc_late;
      issue(mk(`TRI_OP_SC, w, 32'h5c5c_0001, 3));
      wr(w, 0, 2);
      idle(1);
      if (cov_sc_late != late_before + 1) fail("SC did not take the read-modify-write path");
      drain_all();
      if (ram_peek(0, w) [31:0] != 0) fail("SC write-back overwrote the newer store");
      rd(w);
      drain_all();
      end_test();

      begin_test("dut0_full_fifo_sc_over_double_error");
      w = 530;
      inject_word(w, 32'h6a6a_0000, one_bit(2) | one_bit(21));
      issue(mk(`TRI_OP_LR, w, 0, 5));
      idle(3);
      ue_before = ue_count[0];
      fill_with_corrections(660, 1);
      if (!fifo_full(0)) fail("FIFO not full before the SC");
      late_before = cov_sc_late;
      issue(mk(`TRI_OP_SC, w, 32'h6a6a_0005, 5));
      idle(2);
      if (cov_sc_late != late_before + 1) fail("SC did not take the read-modify-write path");
      drain_all();
      if (ue_count[0] != ue_before) fail("SC reported the double-bit error under it");
      rd(w);
      drain_all();
      if (ue_count[0] != ue_before) fail("word still uncorrectable after the SC");
      end_test();
    endtask

    // A successful or failed late SC over a double-bit word, then a read, LR,
    // AMO or sub-word store to the word in the next cycle.
    task automatic test_sc_late_then_access();
      int late_before;
      int ue_before;
      cur = 0;
      begin_test("dut0_late_sc_then_access");
      for (int success = 0; success < 2; success++) begin
        for (int kind = 0; kind < 4; kind++) begin
          int w = 540 + 4 * kind + success;
          int hart = 6 + kind;
          req_t next;
          inject_word(w, 32'h5a5a_0000 + w, one_bit(5) | one_bit(27));
          if (success != 0) issue(mk(`TRI_OP_LR, w, 0, hart));
          idle(3);
          fill_with_corrections(1400 + 16 * (4 * success + kind), 1);
          if (!fifo_full(0)) fail("FIFO not full before the SC");
          case (kind)
            0: next = mk(`TRI_OP_READ, w, 0, 2);
            1: next = mk(`TRI_OP_LR, w, 0, 3);
            2: next = mk(`TRI_OP_AMOADD, w, 32'h10, 4);
            default: next = mk(`TRI_OP_WRITE, w, 32'h0000_00a5, 5, 4'b0001);
          endcase
          late_before = cov_sc_late;
          ue_before = ue_count[0];
          issue(mk(`TRI_OP_SC, w, 32'h5c00_0000 + w, hart));
          issue(next);
          idle(2);
          if (cov_sc_late != late_before + success)
            fail($sformatf("late SC count kind %0d success %0d", kind, success));
          drain_all();
          if (success != 0 && ue_count[0] != ue_before)
            fail($sformatf("error reported after a successful late SC, kind %0d", kind));
          rd(w);
          drain_all();
          if (success != 0 && ram_peek(0, w) [31:0] != model_mem[0][w])
            fail($sformatf("RAM %08x, expected %08x (kind %0d)", ram_peek(0, w) [31:0],
                           model_mem[0][w], kind));
          wr(w, 32'h0, 1);  // heal the word
          drain_all();
        end
      end
      end_test();
    endtask

    // Re-arm in the done cycle: the next RAM write must be injected as well.
    task automatic test_inject_rearm();
      int count_before;
      int seen_a;
      int seen_b;
      cur = 0;
      begin_test("dut0_inject_rearm_in_done_cycle");
      drain_all();
      count_before = inj_done_count[0];
      seen_a = count_rows(ce_rows[0], 1600);
      seen_b = count_rows(ce_rows[0], 1601);
      inj_mask[0] = one_bit(6);
      inj_arm[0] = 1;
      inj_rearm[0] = 1;
      wr(1600, 32'h1600_0000);
      idle(3);
      if (inj_done_count[0] != count_before + 1) fail("first injection not applied once");
      if (!inj_arm[0]) fail("arm fell although it was rewritten in the done cycle");
      wr(1601, 32'h1601_0000);
      idle(3);
      if (inj_done_count[0] != count_before + 2) fail("write after the re-arm not injected");
      if (inj_arm[0]) fail("arm still high after the second injection");
      inj_rearm[0] = 0;
      inj_arm[0] = 0;
      rd(1600);
      rd(1601);
      drain_all();
      if (count_rows(ce_rows[0], 1600) != seen_a + 1) fail("first word not injected");
      if (count_rows(ce_rows[0], 1601) != seen_b + 1) fail("second word not injected");
      end_test();
    endtask

    task automatic test_case5();
      cur = 0;
      begin_test("dut0_correction_vs_newer_write");
      for (int full = 0; full < 2; full++) begin
        for (int kind = 0; kind < 4; kind++) begin
          int w = 800 + kind + 4 * full;
          inject_word(w, 32'h5050_0000 + kind, one_bit(7 + kind));
          if (full != 0) fill_with_corrections(900 + 8 * kind, 1);
          if (full != 0 && !fifo_full(0)) fail("FIFO not full");
          if (kind == 3) issue(mk(`TRI_OP_LR, w, 0, 4));
          rd(w);
          case (kind)
            0: wr(w, 32'h4e45_5700, 1);
            1: wr(w, 32'h0000_00ee, 1, 4'b0001);
            2: issue(mk(`TRI_OP_AMOADD, w, 32'h100, 1));
            default: issue(mk(`TRI_OP_SC, w, 32'h4e45_5703, 4));
          endcase
          drain_all();
          if (ram_peek(0, w) [31:0] != model_mem[0][w])
            fail($sformatf(
                 "RAM %08x, expected %08x (kind %0d full %0d)",
                 ram_peek(
                     0, w
                 ) [31:0],
                 model_mem[0][w],
                 kind,
                 full
                 ));
          rd(w);
          drain_all();
        end
      end
      end_test();
    endtask

    task automatic test_review1();
      int w = 1000;
      int ce_before;
      cur = 0;
      begin_test("dut0_forwarded_read_bad_ram_copy");
      for (int weight = 1; weight <= 2; weight++) begin
        inject_word(w, 32'h1111_0000, weight == 1 ? one_bit(4) : (one_bit(4) | one_bit(9)));
        ce_before = ce_count[0] + ue_count[0];
        wr(w, 32'h2222_0000 + weight, 1);
        rd(w, 2);  // forwarded, the RAM copy is never checked
        idle(4);
        if (ce_count[0] + ue_count[0] != ce_before) fail("forwarded read reported an ECC error");
        drain_all();
        if (ram_peek(0, w) [31:0] != 32'h2222_0000 + weight) fail("RAM lost the store");
        rd(w);
        drain_all();
      end
      end_test();

      begin_test("dut0_amoadd_with_pending_correction");
      for (int gap = 0; gap < 4; gap++) begin
        for (int kind = 0; kind < 2; kind++) begin
          w = 1010 + gap;
          inject_word(w, 32'h0000_0100 * gap, one_bit(20));
          rd(w);
          repeat (gap) begin
            if (kind == 0) step(0);
            else rd(w + 100);
          end
          issue(mk(`TRI_OP_AMOADD, w, 1, 5));
          idle($urandom_range(0, 2));
          drain_all();
          if (ram_peek(0, w) [31:0] != model_mem[0][w])
            fail($sformatf("gap %0d kind %0d", gap, kind));
          rd(w);
          drain_all();
        end
      end
      end_test();

      begin_test("dut0_repeated_read_one_correction");
      begin
        int taken_before;
        int seen_before;
        w = 1060;
        inject_word(w, 32'h1060_0000, one_bit(12));
        taken_before = cov_corr_taken;
        seen_before  = count_rows(ce_rows[0], w);
        rd(w);
        rd(w);  // also corrects, the first write-back is not queued yet
        rd(w);  // forwarded from the queued write-back
        drain_all();
        if (cov_corr_taken != taken_before + 1) fail("expected exactly one queued correction");
        if (count_rows(ce_rows[0], w) != seen_before + 2) fail("expected two corrected reads");
        rd(w);  // the RAM copy is clean by now
        drain_all();
        if (count_rows(ce_rows[0], w) != seen_before + 2) fail("RAM copy not corrected");
      end
      end_test();

      begin_test("dut0_fifo_combine");
      begin
        int combine_before = cov_combine;
        inject_word(1050, 32'h1050_0000, one_bit(30));
        inject_word(1051, 32'h1051_0000, one_bit(31));
        rd(1050);
        rd(1051);
        rd(1053);
        wr(1052, 32'h0000_0001, 3);  // allocates behind the correction of 1051
        wr(1052, 32'h0000_0002, 4);  // 1051 drains, this combines
        rd(1052, 5);
        wr(1052, 32'h0000_0003, 6, 4'b0100);
        rd(1052, 5);
        if (cov_combine != combine_before + 1) fail("write did not combine");
        drain_all();
        rd(1052);
        drain_all();
      end
      end_test();

      begin_test("dut0_correction_three_entries_and_write");
      begin
        int dropped_before;
        int seen_before;
        w = 1150;
        seen_before = count_rows(ce_rows[0], w);
        inject_word(1100, 32'h3333_0000, one_bit(0));
        inject_word(1101, 32'h3333_0001, one_bit(1));
        inject_word(1102, 32'h3333_0002, one_bit(2));
        inject_word(w, 32'h3333_0003, one_bit(3));
        rd(1100);
        rd(1101);
        rd(1102);
        rd(w);
        if (fifo_count(0) != 3) fail($sformatf("%0d entries before the read of W", fifo_count(0)));
        dropped_before = cov_corr_dropped;
        wr(1200, 32'h4444_0000);  // three entries used, this write takes the fourth
        if (cov_corr_dropped != dropped_before + 1) fail("correction was not dropped");
        drain_all();
        rd(w);  // corrects again
        drain_all();
        if (count_rows(ce_rows[0], w) != seen_before + 2)
          fail($sformatf("corrections of W seen %0d", count_rows(ce_rows[0], w) - seen_before));
        rd(w);  // written back by now
        drain_all();
        if (count_rows(ce_rows[0], w) != seen_before + 2) fail("correction was not written back");
      end
      end_test();
    endtask

    // A marked hart read of a damaged word is answered as usual and not reported, and a host
    // read whose tag has the same bit set is reported.
    task automatic test_debug_marker();
      int w = 1320;
      req_t r;
      cur = 0;
      begin_test("dut0_debug_marker");
      begin
        int ce_before, ue_before;
        inject_word(w, 32'h7777_0000, one_bit(5));
        ce_before = ce_count[0];
        r = mk(`TRI_OP_READ, w, 0, 2);
        r.debug = 1;
        issue(r);
        r = mk(`TRI_OP_READ, w, 0, 16 + 2);
        r.debug = 1;
        issue(r);
        idle(3);
        if (ce_count[0] != ce_before) fail("marked read reported a corrected error");
        drain_all();
        inject_word(w + 1, 32'h7777_0001, one_bit(4) | one_bit(9));
        ue_before = ue_count[0];
        r = mk(`TRI_OP_READ, w + 1, 0, 2);
        r.debug = 1;
        issue(r);
        idle(3);
        if (ue_count[0] != ue_before) fail("marked read reported an uncorrectable error");
        next_tag[0][`TRI_SRC_HOST] = 5'h10;
        rd(w + 1, `TRI_SRC_HOST);
        idle(3);
        if (ue_count[0] != ue_before + 1) fail("host read with tag bit 4 not reported");
        drain_all();
        wr(w + 1, 32'd0);
        drain_all();
      end
      end_test();
    endtask

    task automatic test_double_error();
      int w = 1300;
      cur = 0;
      begin_test("dut0_double_error_poison");
      for (int kind = 0; kind < 2; kind++) begin
        int ue_before;
        inject_word(w, 32'h6666_0000, kind == 0 ? (one_bit(3) | one_bit(17)) : (one_bit(32
                    ) | one_bit(36)));
        ue_before = ue_count[0];
        rd(w);
        idle(2);
        if (ue_count[0] != ue_before + 1 || ue_rows[0][$] != w)
          fail("uncorrectable read not reported");
        issue(mk(`TRI_OP_AMOADD, w, 1, 3));
        rd(w);  // forwarded from the pending write-back, still poisoned
        idle(2);
        rd(w);
        wr(w, 32'h0000_ff00, 4, 4'b0010);
        rd(w);
        issue(mk(`TRI_OP_LR, w, 0, 6));
        issue(mk(`TRI_OP_AMOSWAP, w, 5, 7));
        drain_all();
        rd(w);
        wr(w, 32'h7070_7070, 1);  // a full write heals the word
        rd(w);
        drain_all();
        rd(w);
        drain_all();
      end
      end_test();
    endtask

    task automatic test_reservations(int d);
      bit [3:0] clear_ops[$];
      int w = 1400;
      cur = d;
      clear_ops.push_back(`TRI_OP_WRITE);
      for (int op = AMO_FIRST; op <= AMO_LAST; op++) clear_ops.push_back(4'(op));
      clear_ops.push_back(`TRI_OP_SC);
      begin_test($sformatf("dut%0d_reservation_cleared_by_writes", d));
      foreach (clear_ops[k]) begin
        for (int variant = 0; variant < 3; variant++) begin
          int other = variant == 0 ? 9 : (variant == 1 ? 33 : 20);
          int gap = $urandom_range(0, 2);
          issue(mk(`TRI_OP_LR, w, 0, 3));
          idle(gap);
          if (clear_ops[k] == `TRI_OP_SC) begin
            issue(mk(`TRI_OP_LR, w, 0, 9));
            issue(mk(`TRI_OP_SC, w, 32'h5c5c_0000 + k, 9));
          end else if (clear_ops[k] == `TRI_OP_WRITE) begin
            issue(mk(`TRI_OP_WRITE, w, $urandom, other, variant == 2 ? 4'b0100 : 4'hf));
          end else begin
            issue(mk(clear_ops[k], w, $urandom, other));
          end
          idle(gap);
          issue(mk(`TRI_OP_SC, w, 32'hdead_0000, 3));
          if (exp_q0.size() + exp_q1.size() > 0) begin
            exp_t e = d == 0 ? exp_q0[$] : exp_q1[$];
            if (e.data != `TRI_SC_FAIL) fail("model let the SC succeed");
          end
        end
      end
      drain_all();
      end_test();

      begin_test($sformatf("dut%0d_reservation_kept_and_own_sc", d));
      issue(mk(`TRI_OP_LR, w, 0, 4));
      wr(w + 1, 5, 8);
      issue(mk(`TRI_OP_AMOADD, w + 2, 5, 8));
      issue(mk(`TRI_OP_SC, w, 77, 4));  // succeeds
      issue(mk(`TRI_OP_SC, w, 78, 4));  // fails, entry already used
      issue(mk(`TRI_OP_LR, w, 0, 4));
      issue(mk(`TRI_OP_SC, w + 3, 79, 4));  // other word: fails and clears
      issue(mk(`TRI_OP_SC, w, 80, 4));  // fails
      issue(mk(`TRI_OP_LR, w, 0, 4));
      wr(w, 81, 4);  // own plain store clears
      issue(mk(`TRI_OP_SC, w, 82, 4));
      issue(mk(`TRI_OP_LR, w, 0, 20));  // vector unit: no reservation
      issue(mk(`TRI_OP_SC, w, 83, 20));
      issue(mk(`TRI_OP_LR, w, 0, 5));
      issue(mk(`TRI_OP_LR, w, 0, 6));
      issue(mk(`TRI_OP_SC, w, 84, 6));  // succeeds, clears hart 5 too
      issue(mk(`TRI_OP_SC, w, 85, 5));
      drain_all();
      if (model_mem[d][w] != 84) fail("model LR/SC sequence");
      end_test();

      if (d == 0) begin
        begin_test("dut0_correction_keeps_reservation");
        inject_word(w, 32'h0101_0101, one_bit(11));
        issue(mk(`TRI_OP_LR, w, 0, 7));  // corrects, write-back queued
        idle(6);
        issue(mk(`TRI_OP_SC, w, 32'h0101_0102, 7));
        drain_all();
        if (model_mem[0][w] != 32'h0101_0102) fail("model SC after correction");
        end_test();
      end
    endtask

    task automatic test_atomics_16(int d, int n, bit inject);
      int cnt_row = 1500;
      int lr_row = 1501;
      int done_sc[HARTS];
      int done_amo[HARTS];
      int state[HARTS];  // 0 idle, 1 waiting LR, 2 ready for SC, 3 waiting SC, 4 waiting AMO
      int total;
      cur = d;
      begin_test($sformatf("dut%0d_16_harts_lrsc_and_amoadd%s", d, inject ? "_injected" : ""));
      wr(cnt_row, 0);
      wr(lr_row, 0);
      drain_all();
      for (int h = 0; h < HARTS; h++) begin
        done_sc[h] = 0;
        done_amo[h] = 0;
        state[h] = 0;
      end
      total = 0;
      while (total < 2 * n * HARTS) begin
        int h = $urandom_range(0, HARTS - 1);
        bit issued = 0;
        if (inject && d == 0 && !inj_arm[0] && $urandom_range(0, 40) == 0) begin
          inj_mask[0] = one_bit($urandom_range(0, 38));
          inj_arm[0]  = 1;
        end
        if (state[h] == 0 && done_amo[h] < n && $urandom_range(0, 1) == 0) begin
          step(1, mk(`TRI_OP_AMOADD, cnt_row, 1, h));
          issued = last_accepted;
          if (issued) begin
            done_amo[h]++;
            total++;
          end
        end else if (state[h] == 0 && done_sc[h] < n) begin
          step(1, mk(`TRI_OP_LR, lr_row, 0, h));
          if (last_accepted) state[h] = 2;
        end else if (state[h] == 2) begin
          // SC value follows the model, which tracks the LR response
          step(1, mk(`TRI_OP_SC, lr_row, model_mem[d][lr_row] + 1, h));
          if (last_accepted) begin
            exp_t e = d == 0 ? exp_q0[$] : exp_q1[$];
            state[h] = 0;
            if (e.data == `TRI_SC_SUCCESS) begin
              done_sc[h]++;
              total++;
            end
          end
        end else begin
          if ($urandom_range(0, 3) == 0) wr(1600 + $urandom_range(0, 3), $urandom, 33);
          else step(0);
        end
      end
      inj_arm[0] = 0;
      drain_all();
      if (model_mem[d][cnt_row] != n * HARTS) fail("model AMO count");
      if (model_mem[d][lr_row] != n * HARTS) fail("model LR/SC count");
      rd(cnt_row);
      rd(lr_row);
      drain_all();
      if (ram_peek(d, cnt_row) [31:0] != n * HARTS) fail("AMO counter in RAM");
      if (ram_peek(d, lr_row) [31:0] != n * HARTS) fail("LR/SC counter in RAM");
      end_test();
    endtask

    // Mixed traffic on a small set of words, with optional single-bit injections.
    task automatic random_traffic(int d, int n, int rows_lo, int rows_n, int density, bit inject,
                                  bit far = 1);
      cur = d;
      repeat (n) begin
        req_t r;
        int   pick = $urandom_range(0, 99);
        r.row = (rows_lo + $urandom_range(0, rows_n - 1));
        if (far && $urandom_range(0, 30) == 0) r.row = $urandom_range(0, ROWS - 1);
        r.src  = $urandom_range(0, 34);
        r.data = $urandom_range(0, 3) == 0 ? edges[$urandom_range(0, edges.size()-1)] : $urandom;
        r.be   = 4'hf;
        r.cls  = r.src >= 16;
        if (pick < 30) r.op = `TRI_OP_READ;
        else if (pick < 55) r.op = `TRI_OP_WRITE;
        else if (pick < 62) begin
          r.op = `TRI_OP_WRITE;
          r.be = $urandom_range(0, 14);
        end else if (pick < 72) begin
          r.op  = `TRI_OP_LR;
          r.src = $urandom_range(0, 15);
        end else if (pick < 82) begin
          r.op  = `TRI_OP_SC;
          r.src = $urandom_range(0, 15);
        end else r.op = $urandom_range(AMO_FIRST, AMO_LAST);
        if (model_uncertain[d][r.row]) r.op = `TRI_OP_READ;
        if (inject && d == 0 && !inj_arm[0] && $urandom_range(0, 60) == 0) begin
          inj_mask[0] = one_bit($urandom_range(0, 38));
          inj_arm[0]  = 1;
        end
        step($urandom_range(0, 99) < density, r);
      end
    endtask

    task automatic test_random(int d, int seed_blocks);
      for (int s = 0; s < seed_blocks; s++) begin
        begin_test($sformatf("dut%0d_random_block%0d", d, s));
        random_traffic(d, 4000, 2000 + 40 * s, 6 + 4 * s, 60 + 10 * s, d == 0 && s > 0);
        inj_arm[0] = 0;
        drain_all();
        end_test();
      end
    endtask

    task automatic apply_reset(int d, int cycles, bit with_access);
      bit   v [NDUT];
      req_t rr[NDUT];
      rst_n[d] = 0;
      repeat (cycles) step(0);
      flush_exp(d);
      for (int h = 0; h < HARTS; h++) resv_valid[d][h] = 0;
      acc_prev1[d].valid = 0;
      acc_prev2[d].valid = 0;
      foreach (history[key]) begin
        int dd = key / ROWS;
        int row = key % ROWS;
        if (dd == d) model_uncertain[d][row] = 1;
      end
      // first cycle after reset: an access to a word untouched by the traffic
      rst_n[d] = 1;
      for (int k = 0; k < NDUT; k++) begin
        v[k]  = (k == d) && with_access;
        rr[k] = idle_req;
      end
      rr[d] = mk(`TRI_OP_WRITE, 3000, 32'hf1f1_0000 + cycles, 2);
      step_multi(v, rr);
      if (with_access && !last_accepted) fail("access in the first cycle after reset refused");
      rd(3000);
    endtask

    task automatic test_reset(int d);
      cur = d;
      begin_test($sformatf("dut%0d_reset_mid_traffic", d));
      for (int trial = 0; trial < 12; trial++) begin
        history.delete();
        tracking = 1;
        for (int row = 2500; row < 2508; row++) note_value(d, row);
        random_traffic(d, $urandom_range(5, 60), 2500, 8, 90, 0, 0);
        // reservation set just before reset must not survive it
        issue(mk(`TRI_OP_LR, 2520, 0, 1));
        apply_reset(d, 1 + trial % 3, 1);
        issue(mk(`TRI_OP_SC, 2520, 1, 1));
        for (int row = 2500; row < 2508; row++) if (model_uncertain[d][row]) rd(row);
        tracking = 0;
        drain_all();
        for (int row = 2500; row < 2508; row++) begin
          if (model_uncertain[d][row]) fail($sformatf("row %0d still uncertain", row));
        end
        random_traffic(d, 100, 2500, 8, 90, 0, 0);
        drain_all();
      end
      end_test();
    endtask

    task automatic test_coverage();
      begin_test("dut0_internal_cases_reached");
      $display("coverage: combine %0d forward %0d rmw-forward %0d draining-alloc %0d", cov_combine,
               cov_forward, cov_fwd_rmw, cov_drain_alloc);
      $display("coverage: write-through %0d rmw-cancel %0d corr-taken %0d corr-dropped %0d",
               cov_through, cov_cancel, cov_corr_taken, cov_corr_dropped);
      $display("coverage: take-over %0d full-cycles %0d ce %0d ue %0d", cov_take, cov_full,
               ce_count[0], ue_count[0]);
      if (cov_combine == 0 || cov_forward == 0 || cov_fwd_rmw == 0 || cov_drain_alloc == 0 ||
        cov_through == 0 || cov_cancel == 0 || cov_corr_taken == 0 || cov_corr_dropped == 0 ||
        cov_take == 0 || cov_full == 0)
        fail("an internal case was never reached");
      end_test();
    endtask

    task automatic run();
      idle_req = mk(`TRI_OP_READ, 0);
      test_codec();
      for (int d = 0; d < NDUT; d++) begin
        test_init(d);
        test_ops(d);
        test_fifo_sequences(d, 3000);
        test_draining_entry(d);
        test_reservations(d);
        test_atomics_16(d, 20, 0);
        test_reset(d);
        test_random(d, 4);
      end
      test_case1_lock();
      test_sc_late();
      test_sc_late_then_access();
      test_inject_rearm();
      test_case5();
      test_review1();
      test_double_error();
      test_debug_marker();
      test_atomics_16(0, 20, 1);
      test_coverage();

      $display("bank: %0d passed, %0d failed (%0d responses checked)", tests_passed, tests_failed,
               checks);
      if (tests_failed != 0 || errors != 0) $fatal(1, "bank: %0d errors", errors);
    endtask

  endclass

  // MAIN
  bank_tests tests;

  initial begin
    for (int d = 0; d < NDUT; d++) begin
      rst_n[d] = 0;
      req_valid[d] = 0;
      req_bus[d] = '0;
      inj_arm[d] = 0;
      inj_mask[d] = '0;
      acc_prev1[d].valid = 0;
      acc_prev2[d].valid = 0;
      for (int s = 0; s < 64; s++) next_tag[d][s] = 0;
    end
    codec_data = 0;
    codec_code = 0;
    @(negedge clk);
    repeat (3) @(negedge clk);
    rst_n[0] = 1;
    rst_n[1] = 1;
    tests = new;
    tests.run();
    $finish;
  end

endmodule
