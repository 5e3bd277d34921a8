// Unit testbench of tri_vec: runs the cases of a case file through the core port and checks
// scalar results, saturation and register contents read back through vmv.x.s.
module tb_vec;

  localparam int QUEUE_DEPTH = 4;
  localparam int TAGS = 8;
  localparam int CASE_CYCLES = 200000;
  localparam int VTYPE_E32_M1 = 32'h10;
  localparam int RS1_REG = 11;
  localparam int RD_REG = 12;

  // ENCODINGS OF THE LOAD AND READ-BACK SEQUENCES (e32, m1)
  localparam logic [31:0] VMV_V_X = 32'h5e05c057;
  localparam logic [31:0] VMV_X_S = 32'h42002657;
  localparam logic [31:0] VSLIDEDOWN_VI1 = 32'h3e00b057;
  localparam logic [31:0] VSE32_V = 32'h0205e027;

  // Busy prelude of the reset cases
  localparam logic [31:0] VDIVU_V0_V5_V6 = 32'h82532057;
  localparam logic [31:0] VLE32_V_MASKED = 32'h0005e007;
  localparam logic [31:0] VADD_V16_V0_V24 = 32'h020c0857;
  localparam logic [31:0] VTYPE_E32_M8 = 32'h13;
  localparam logic [31:0] PRELUDE_BASE = 32'h1001_0000;

  // Register checks store the register through the load-store model into this area
  localparam logic [31:0] CHECK_BASE = 32'h2000_0000;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;

  logic         req_valid;
  logic [ 31:0] req_instr;
  logic [ 31:0] req_rs1;
  logic [ 31:0] req_rs2;
  logic [ 31:0] req_vtype;
  logic [ 31:0] req_vl;
  logic [ 31:0] req_vstart;
  logic [  1:0] req_vxrm;
  logic         credit;
  logic         rsp_valid;
  logic [ 31:0] rsp_data;
  logic         sat;
  logic         idle;

  logic         vlsu_req_valid;
  logic         vlsu_issue;
  logic [ 31:0] vlsu_req_instr;
  logic [ 31:0] vlsu_req_rs1;
  logic [ 31:0] vlsu_req_rs2;
  logic [ 31:0] vlsu_req_vtype;
  logic [  7:0] vlsu_req_vl;
  logic [  7:0] vlsu_req_vstart;
  logic [  1:0] vlsu_rd_slot;
  logic         vlsu_rd_valid;
  logic         vlsu_rd_grant;
  logic [  4:0] vlsu_rd_reg;
  logic         vlsu_rd_last;
  logic [127:0] vlsu_rd_data;
  logic         vlsu_wr_valid;
  logic         vlsu_wr_grant;
  logic [  1:0] vlsu_wr_slot;
  logic [  4:0] vlsu_wr_reg;
  logic [127:0] vlsu_wr_data;
  logic [ 15:0] vlsu_wr_be;
  logic         vlsu_wr_last;
  logic [  1:0] vlsu_done_slot;
  logic         vlsu_done;

  always #5 clk = ~clk;

  tri_vec u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_vec_req_valid  (req_valid),
      .s_vec_req_instr  (req_instr),
      .s_vec_req_rs1    (req_rs1),
      .s_vec_req_rs2    (req_rs2),
      .s_vec_req_vtype  (req_vtype),
      .s_vec_req_vl     (req_vl),
      .s_vec_req_vstart (req_vstart),
      .s_vec_req_vxrm   (req_vxrm),
      .s_vec_req_checked(1'b0),
      .s_vec_credit     (credit),
      .s_vec_rsp_valid  (rsp_valid),
      .s_vec_rsp_data   (rsp_data),
      .s_vec_sat        (sat),
      .s_vec_idle       (idle),
      .m_vlsu_req_valid (vlsu_req_valid),
      .m_vlsu_req_instr (vlsu_req_instr),
      .m_vlsu_req_rs1   (vlsu_req_rs1),
      .m_vlsu_req_rs2   (vlsu_req_rs2),
      .m_vlsu_req_vtype (vlsu_req_vtype),
      .m_vlsu_req_vl    (vlsu_req_vl),
      .m_vlsu_req_vstart(vlsu_req_vstart),
      .m_vlsu_req_checked(),
      .m_vlsu_issue     (vlsu_issue),
      .s_vlsu_rd_slot   (vlsu_rd_slot),
      .s_vlsu_wr_slot   (vlsu_wr_slot),
      .s_vlsu_done_slot (vlsu_done_slot),
      .s_vlsu_rd_valid  (vlsu_rd_valid),
      .s_vlsu_rd_grant  (vlsu_rd_grant),
      .s_vlsu_rd_reg    (vlsu_rd_reg),
      .s_vlsu_rd_last   (vlsu_rd_last),
      .s_vlsu_rd_data   (vlsu_rd_data),
      .s_vlsu_wr_valid  (vlsu_wr_valid),
      .s_vlsu_wr_grant  (vlsu_wr_grant),
      .s_vlsu_wr_reg    (vlsu_wr_reg),
      .s_vlsu_wr_data   (vlsu_wr_data),
      .s_vlsu_wr_be     (vlsu_wr_be),
      .s_vlsu_wr_last   (vlsu_wr_last),
      .s_vlsu_done      (vlsu_done)
  );

  // LOAD-STORE UNIT MODEL
  tb_vec_vlsu u_vlsu (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_req_valid    (vlsu_req_valid),
      .s_req_instr    (vlsu_req_instr),
      .s_req_rs1      (vlsu_req_rs1),
      .s_req_rs2      (vlsu_req_rs2),
      .s_req_vtype    (vlsu_req_vtype),
      .s_req_vl       (vlsu_req_vl),
      .s_req_vstart   (vlsu_req_vstart),
      .s_issue        (vlsu_issue),
      .m_rd_slot      (vlsu_rd_slot),
      .m_rd_valid     (vlsu_rd_valid),
      .s_rd_grant     (vlsu_rd_grant),
      .m_rd_reg       (vlsu_rd_reg),
      .m_rd_last      (vlsu_rd_last),
      .s_rd_data      (vlsu_rd_data),
      .m_wr_slot      (vlsu_wr_slot),
      .m_wr_valid     (vlsu_wr_valid),
      .s_wr_grant     (vlsu_wr_grant),
      .m_wr_reg       (vlsu_wr_reg),
      .m_wr_data      (vlsu_wr_data),
      .m_wr_be        (vlsu_wr_be),
      .m_wr_last      (vlsu_wr_last),
      .m_done_slot    (vlsu_done_slot),
      .m_done         (vlsu_done)
  );

  // DISPATCH ITEMS
  typedef struct {
    logic [31:0] instr;
    logic [31:0] rs1;
    logic [31:0] vtype;
    logic [31:0] vl;
    logic [31:0] vstart;
    logic [1:0]  vxrm;
    int          delay;
    string       text;
  } item_t;

  typedef struct {
    logic [31:0] value;
    string       what;
  } expect_t;

  typedef struct {
    logic [31:0] address;
    logic [31:0] value;
    string       what;
  } check_t;

  item_t   items[$];
  expect_t expected[$];
  check_t  checks[$];
  // register checks: regfile (read the register file at the end of the case), store or scalar
  string   readback = "regfile";
  logic [32*128-1:0] rf_state;
  logic [31:0] responses[$];
  int      credits = QUEUE_DEPTH;
  int      sat_count = 0;
  int      credit_errors = 0;
  int      min_credits = QUEUE_DEPTH;
  int      most_tags = 0;
  int      passed = 0;
  int      failed = 0;
  string   prelude_error = "";

  // the register file through the trace wires of tri_vec
  always_comb rf_state = u_dut.trace_regs;

  // MONITORS
  always @(posedge clk) begin
    if (rst_n) begin
      if (rsp_valid) responses.push_back(rsp_data);
      if (sat) sat_count <= sat_count + 1;
      if ($countones(u_dut.u_issue.tag_held_reg) > most_tags) begin
        most_tags <= $countones(u_dut.u_issue.tag_held_reg);
      end
    end
  end

  // credit counter, updated at the clock edge that samples a dispatch; loads and stores take
  // no credit
  wire credit_taken = req_valid && !is_memory(req_instr);

  always @(posedge clk) begin
    if (!rst_n) credits <= QUEUE_DEPTH;
    else begin
      if (credits - (credit_taken ? 1 : 0) + (credit ? 1 : 0) > QUEUE_DEPTH)
        credit_errors <= credit_errors + 1;
      credits <= credits - (credit_taken ? 1 : 0) + (credit ? 1 : 0);
      if (credits - (credit_taken ? 1 : 0) + (credit ? 1 : 0) < min_credits)
        min_credits <= credits - (credit_taken ? 1 : 0) + (credit ? 1 : 0);
    end
  end

  // MEMORY INSTRUCTIONS PENDING
  // As the core does, no vector memory instruction is dispatched while four are pending from
  // dispatch until done.
  localparam int MEMORY_PENDING = 4;
  int memory_pending = 0;

  always @(posedge clk) begin
    if (!rst_n) memory_pending <= 0;
    else memory_pending <= memory_pending + int'(vlsu_req_valid) - int'(vlsu_done);
  end

  function automatic bit is_memory(logic [31:0] instr);
    return instr[6:0] == 7'b0000111 || instr[6:0] == 7'b0100111;
  endfunction

  // V0 IN PROGRAM ORDER
  // v0 after the last write of every dispatch that wrote it, numbered from reset, and the
  // dispatch number of every hand-over. The trace gives a write's dispatch number modulo 256,
  // and the writer is always among the last few dispatches.
  int           dispatched = 0;
  logic [127:0] v0_start;
  bit           v0_start_due = 1'b1;
  logic [127:0] v0_written[int];
  int           handed_number[$];

  always @(posedge clk) begin
    logic [7:0] back;
    if (!rst_n) begin
      dispatched = 0;
      v0_start_due = 1'b1;
      v0_written.delete();
      handed_number.delete();
    end else begin
      if (v0_start_due) begin
        v0_start = rf_state[127:0];
        v0_start_due = 1'b0;
      end
      for (int p = 0; p < 4; p++) begin
        if (u_dut.trace_wr_valid[p] && u_dut.trace_wr_reg[p*5+:5] == 5'd0) begin
          back = 8'(dispatched - 1) - u_dut.trace_wr_seq[p*8+:8];
          v0_written[dispatched-1-int'(back)] = u_dut.trace_wr_value[p*128+:128];
        end
      end
      if (req_valid) begin
        if (vlsu_req_valid) handed_number.push_back(dispatched);
        dispatched++;
      end
    end
  end

  // Every v0 read of the load-store model must give v0 as the last older writer left it. Once
  // the unit is idle, v0 as it stands is the start for the next case.
  function automatic string mask_read_error();
    string text = "";
    foreach (u_vlsu.mask_reads[k]) begin
      int number = u_vlsu.mask_reads[k].number;
      logic [127:0] want = v0_start;
      if (number >= handed_number.size()) begin
        text = $sformatf("v0 read for hand-over %0d, which never happened", number);
        break;
      end
      foreach (v0_written[n]) begin
        if (n < handed_number[number]) want = v0_written[n];
      end
      if (u_vlsu.mask_reads[k].value !== want) begin
        text = $sformatf("v0 read %s issue by dispatch %0d (slot %0d) observed %032x expected %032x",
                         u_vlsu.mask_reads[k].ahead ? "ahead of" : "after",
                         handed_number[number], u_vlsu.mask_reads[k].slot,
                         u_vlsu.mask_reads[k].value, want);
        break;
      end
    end
    u_vlsu.mask_reads.delete();
    v0_written.delete();
    v0_start = rf_state[127:0];
    return text;
  endfunction

  function automatic item_t plain(logic [31:0] instr, logic [31:0] rs1, string text);
    item_t item;
    item.instr = instr;
    item.rs1 = rs1;
    item.vtype = VTYPE_E32_M1;
    item.vl = 32'd4;
    item.vstart = 32'd0;
    item.vxrm = 2'd0;
    item.delay = -1;
    item.text = text;
    return item;
  endfunction

  function automatic logic [31:0] with_reg(logic [31:0] base, int vd, int vs2);
    return base | (32'(vd) << 7) | (32'(vs2) << 20);
  endfunction

  task automatic idle_inputs();
    req_valid  = 1'b0;
    req_instr  = '0;
    req_rs1    = '0;
    req_rs2    = '0;
    req_vtype  = '0;
    req_vl     = '0;
    req_vstart = '0;
    req_vxrm   = '0;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    idle_inputs();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // Dispatch the leading register loads of a case, reset for one cycle while they execute,
  // and return in the first cycle after reset so that the case starts there.
  task automatic reset_mid_traffic();
    bit timed_out;
    int sent = 0;
    foreach (items[k]) begin
      if (items[k].text != "load" || sent == 3) break;
      dispatch(items[k], 1'b0, timed_out);
      sent++;
    end
    rst_n = 1'b0;
    idle_inputs();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Reset while every unit and four memory instructions are in flight: a divide writes v0,
  // four loads masked by v0 wait for it, and a slide and an ALU instruction wait for the loads.
  task automatic reset_busy();
    bit timed_out;
    item_t item;
    item_t prelude[$];
    int waited = 0;
    prelude.push_back(plain(VDIVU_V0_V5_V6, 32'h0, "busy"));
    for (int r = 1; r <= 4; r++) begin
      prelude.push_back(plain(VLE32_V_MASKED | (32'(r) << 7), PRELUDE_BASE + 32'(r) * 16, "busy"));
    end
    prelude.push_back(plain(with_reg(VSLIDEDOWN_VI1, 8, 1), 32'h0, "busy"));
    item = plain(VADD_V16_V0_V24, 32'h0, "busy");
    item.vtype = VTYPE_E32_M8;
    item.vl = 32'd32;
    prelude.push_back(item);
    foreach (prelude[k]) begin
      dispatch(prelude[k], 1'b0, timed_out);
    end
    while (credits != QUEUE_DEPTH && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    if (u_vlsu.in_flight != 4 || $countones(u_dut.u_issue.tag_held_reg) != 7 ||
        !u_dut.u_issue.perm_busy_reg || u_dut.u_issue.alu_count_reg != 3'd1 ||
        u_dut.u_issue.md_count_reg != 3'd1) begin
      prelude_error = $sformatf("reset prelude not in flight (loads %0d, tags %b)",
                                u_vlsu.in_flight, u_dut.u_issue.tag_held_reg);
    end
    rst_n = 1'b0;
    idle_inputs();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Dispatch one item on a falling edge once a credit is free.
  task automatic dispatch(item_t item, bit gaps, output bit timed_out);
    int waited = 0;
    timed_out = 0;
    if (item.delay > 0) repeat (item.delay) @(negedge clk);
    while (is_memory(item.instr) ? memory_pending == MEMORY_PENDING : credits == 0) begin
      @(negedge clk);
      waited++;
      if (waited > CASE_CYCLES) begin
        timed_out = 1;
        return;
      end
    end
    req_valid  = 1'b1;
    req_instr  = item.instr;
    req_rs1    = item.rs1;
    req_rs2    = 32'h0;
    req_vtype  = item.vtype;
    req_vl     = item.vl;
    req_vstart = item.vstart;
    req_vxrm   = item.vxrm;
    @(negedge clk);
    idle_inputs();
    if (gaps && item.delay < 0) repeat ($urandom_range(0, 3)) @(negedge clk);
  endtask

  task automatic run_case(string name, string mode, logic sat_known, logic sat_expect);
    bit timed_out = 0;
    int waited = 0;
    bit ok = 1;
    string why = "";
    string mask_why;
    sat_count = 0;
    min_credits = QUEUE_DEPTH;
    most_tags = 0;
    u_vlsu.reads_ahead = 0;
    u_vlsu.reads_held = 0;
    responses.delete();
    foreach (items[k]) begin
      dispatch(items[k], mode == "gap", timed_out);
      if (timed_out) break;
    end
    while (!timed_out && !(idle && credits == QUEUE_DEPTH && !req_valid)) begin
      @(negedge clk);
      waited++;
      if (waited > CASE_CYCLES) timed_out = 1;
    end
    // let the last response and pulse land
    repeat (2) @(negedge clk);
    if (timed_out) begin
      ok = 0;
      why = $sformatf("watchdog: not idle after %0d cycles (credits %0d)", CASE_CYCLES,
                      credits);
    end else if (responses.size() != expected.size()) begin
      ok = 0;
      why = $sformatf("%0d scalar results, expected %0d", responses.size(), expected.size());
    end else begin
      foreach (expected[k]) begin
        if (responses[k] !== expected[k].value) begin
          ok = 0;
          why = $sformatf("%s expected %08x observed %08x", expected[k].what, expected[k].value,
                          responses[k]);
          break;
        end
      end
    end
    mask_why = mask_read_error();
    if (ok && mask_why != "") begin
      ok = 0;
      why = mask_why;
    end
    if (ok && u_vlsu.errors != 0) begin
      ok = 0;
      why = u_vlsu.first_error;
    end
    u_vlsu.errors = 0;
    if (ok) begin
      foreach (checks[k]) begin
        logic [31:0] word;
        if (readback == "regfile") begin
          word = rf_state[checks[k].address*32+:32];
        end else begin
          for (int b = 0; b < 4; b++) begin
            logic [31:0] address = checks[k].address + b;
            word[b*8+:8] = u_vlsu.stored.exists(address) ? u_vlsu.stored[address] : 8'hxx;
          end
        end
        if (word !== checks[k].value) begin
          ok = 0;
          why = $sformatf("%s expected %08x observed %08x", checks[k].what, checks[k].value,
                          word);
          break;
        end
      end
    end
    if (ok && sat_known && ((sat_count != 0) != sat_expect)) begin
      ok = 0;
      why = $sformatf("vxsat expected %0d, %0d saturation pulses", sat_expect, sat_count);
    end
    // a queue-full case must have used every credit
    if (ok && name.substr(0, 9) == "queue_full" && min_credits != 0) begin
      ok = 0;
      why = $sformatf("the queue never filled (fewest credits %0d)", min_credits);
    end
    // so must an all-tags case have held every tag in one cycle
    if (ok && name.substr(0, 12) == "tags_all_held" && most_tags != TAGS) begin
      ok = 0;
      why = $sformatf("at most %0d tags held at once", most_tags);
    end
    // a mask_ahead case must have read v0 before its access issued, and a mask_wait case must
    // have had such a read refused
    if (ok && name.substr(0, 9) == "mask_ahead" && u_vlsu.reads_ahead == 0) begin
      ok = 0;
      why = "no v0 read granted ahead of issue";
    end
    if (ok && name.substr(0, 8) == "mask_wait" && u_vlsu.reads_held == 0) begin
      ok = 0;
      why = "no v0 read ahead of issue held back";
    end
    if (ok && prelude_error != "") begin
      ok = 0;
      why = prelude_error;
    end
    prelude_error = "";
    if (ok && credit_errors != 0) begin
      ok = 0;
      why = $sformatf("%0d credits returned beyond the queue depth", credit_errors);
    end
    if (ok) passed++;
    else begin
      failed++;
      $display("CASE %s: FAIL %s", name, why);
    end
    if (timed_out || credit_errors != 0) begin
      credit_errors = 0;
      reset_dut();
    end
  endtask

  // CASE FILE
  initial begin
    string path, line, name, mode, only, tag, text;
    int fd, code, reg_index, count, delay;
    logic [31:0] w[4];
    logic [31:0] instr, rs1, vtype, value;
    int vl, vstart, vxrm;
    logic sat_known, sat_expect;
    item_t item;
    expect_t want;
    check_t check;
    logic [31:0] address;

    idle_inputs();
    if (!$value$plusargs("cases=%s", path)) begin
      $display("tb_vec: no +cases=<file>");
      $display("vec: 0 passed, 1 failed");
      $fatal(1, "no case file");
    end
    if (!$value$plusargs("only=%s", only)) only = "";
    // +readback=store or +readback=scalar checks registers through vector stores or
    // through vmv.x.s and slides instead of reading the register file
    if ($value$plusargs("readback=%s", text)) readback = text;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("tb_vec: cannot open %s", path);
      $display("vec: 0 passed, 1 failed");
      $fatal(1, "no case file");
    end
    reset_dut();
    count = 0;
    while ($fgets(line, fd)) begin
      if (line.len() == 0 || line[0] == "#") continue;
      tag = "";
      code = $sscanf(line, "%s", tag);
      if (tag == "case") begin
        code = $sscanf(line, "case %s %s", name, mode);
        items.delete();
        expected.delete();
        checks.delete();
        sat_known = 1'b0;
        sat_expect = 1'b0;
      end else if (tag == "v") begin
        code = $sscanf(line, "v %d %h %h %h %h", reg_index, w[0], w[1], w[2], w[3]);
        // vmv.v.x with vl 4, 3, 2, 1: word k is written last by the move with vl k + 1, and
        // the tail stays undisturbed, so only the ALU is needed
        for (int k = 3; k >= 0; k--) begin
          item = plain(with_reg(VMV_V_X, reg_index, 0), w[k], "load");
          item.vl = 32'(k + 1);
          items.push_back(item);
        end
      end else if (tag == "i") begin
        // an optional seventh field gives the idle cycles before this dispatch
        delay = -1;
        code = $sscanf(line, "i %h %h %h %d %d %d %d", instr, rs1, vtype, vl, vstart, vxrm,
                       delay);
        item.instr = instr;
        item.rs1 = rs1;
        item.vtype = vtype;
        item.vl = vl;
        item.vstart = vstart;
        item.vxrm = vxrm[1:0];
        item.delay = code == 7 ? delay : -1;
        item.text = line;
        items.push_back(item);
      end else if (tag == "r") begin
        code = $sscanf(line, "r %h", value);
        want.value = value;
        want.what = $sformatf("result of instruction %0d", items.size() - 1);
        expected.push_back(want);
      end else if (tag == "s") begin
        code = $sscanf(line, "s %s", text);
        sat_known = text != "x";
        sat_expect = text == "1";
      end else if (tag == "c") begin
        code = $sscanf(line, "c %d %h %h %h %h", reg_index, w[0], w[1], w[2], w[3]);
        if (readback == "regfile") begin
          // word k of register r is word 4r+k of the register file
          for (int k = 0; k < 4; k++) begin
            check.address = 32'(reg_index * 4 + k);
            check.value = w[k];
            check.what = $sformatf("v%0d word %0d", reg_index, k);
            checks.push_back(check);
          end
        end else if (readback == "scalar") begin
          // read word k, then slide the register down by one element
          for (int k = 0; k < 4; k++) begin
            items.push_back(plain(with_reg(VMV_X_S, 0, reg_index), 32'h0, "read"));
            want.value = w[k];
            want.what = $sformatf("v%0d word %0d", reg_index, k);
            expected.push_back(want);
            if (k != 3) begin
              items.push_back(plain(with_reg(VSLIDEDOWN_VI1, reg_index, reg_index), 32'h0,
                                    "read"));
            end
          end
        end else begin
          // store the register into its own 16 bytes of the check area
          address = CHECK_BASE + 32'(checks.size()) * 4;
          items.push_back(plain(with_reg(VSE32_V, reg_index, 0), address, "check"));
          for (int k = 0; k < 4; k++) begin
            check.address = address + 32'(k) * 4;
            check.value = w[k];
            check.what = $sformatf("v%0d word %0d", reg_index, k);
            checks.push_back(check);
          end
        end
      end else if (tag == "m") begin
        u_vlsu.stored.delete();
      end else if (tag == "end") begin
        if (only == "" || name == only) begin
          // every eighth case starts right after a reset in the middle of its loads
          if (name.substr(0, 9) == "reset_busy") reset_busy();
          else if (count % 8 == 7) reset_mid_traffic();
          run_case(name, mode, sat_known, sat_expect);
          count++;
        end
      end else begin
        $display("tb_vec: line not understood: %s", line);
        failed++;
      end
    end
    $fclose(fd);
    if (count == 0) begin
      if (only != "") $display("tb_vec: no test matches %s", only);
      else $display("tb_vec: no case ran");
      failed++;
    end
    $display("vec: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_vec failed");
    $finish;
  end

endmodule
