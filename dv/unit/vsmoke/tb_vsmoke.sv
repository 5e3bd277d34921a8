// Smoke test of tri_vec: dispatch a generated program and compare the register file with Spike.
`include "tri_vec_defs.vh"

module tb_vsmoke;

  localparam int MAX_INSTR = 4096;
  localparam int MAX_CYCLES = 400000;
  localparam int GROUPS = 4;
  localparam int GROUP_REGS = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic        req_valid;
  logic [31:0] req_instr;
  logic [31:0] req_rs1;
  logic [31:0] req_vtype;
  logic [31:0] req_vl;
  logic [31:0] req_vstart;
  logic [ 1:0] req_vxrm;
  logic        credit;
  logic        rsp_valid;
  logic [31:0] rsp_data;
  logic        sat;
  logic        idle;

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
  logic         vlsu_wr_valid;
  logic         vlsu_wr_grant;
  logic [  4:0] vlsu_wr_reg;
  logic [127:0] vlsu_wr_data;
  logic         vlsu_done;
  logic [  1:0] vlsu_run_slot;

  tri_vec u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_vec_req_valid  (req_valid),
      .s_vec_req_instr  (req_instr),
      .s_vec_req_rs1    (req_rs1),
      .s_vec_req_rs2    (32'd0),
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
      .s_vlsu_rd_slot   (2'd0),
      .s_vlsu_wr_slot   (vlsu_run_slot),
      .s_vlsu_done_slot (vlsu_run_slot),
      .s_vlsu_rd_valid  (1'b0),
      .s_vlsu_rd_grant  (vlsu_rd_grant),
      .s_vlsu_rd_reg    (5'd0),
      .s_vlsu_rd_last   (1'b0),
      .s_vlsu_rd_data   (vlsu_rd_data),
      .s_vlsu_wr_valid  (vlsu_wr_valid),
      .s_vlsu_wr_grant  (vlsu_wr_grant),
      .s_vlsu_wr_reg    (vlsu_wr_reg),
      .s_vlsu_wr_data   (vlsu_wr_data),
      .s_vlsu_wr_be     (16'hffff),
      .s_vlsu_wr_last   (1'b1),
      .s_vlsu_done      (vlsu_done)
  );

  // TEST FILES
  logic [127:0] init_regs  [0:31];
  logic [127:0] expect_regs[0:31];
  logic [191:0] stim       [0:MAX_INSTR-1];
  logic [ 31:0] rsp_expect [0:MAX_INSTR-1];
  int           stim_count;
  int           rsp_count;
  string        cases;

  initial begin
    int fd;
    logic [191:0] line;
    if (!$value$plusargs("cases=%s", cases)) cases = "dv/tests/cases/vsmoke";
    $readmemh({cases, "/init.hex"}, init_regs);
    $readmemh({cases, "/expect.hex"}, expect_regs);
    fd = $fopen({cases, "/stim.hex"}, "r");
    if (fd == 0) $fatal(1, "FAIL vsmoke cannot open %s/stim.hex", cases);
    stim_count = 0;
    while ($fscanf(fd, "%h\n", line) == 1) begin
      stim[stim_count] = line;
      stim_count++;
    end
    $fclose(fd);
    if (stim_count == 0) $fatal(1, "FAIL vsmoke no instructions in %s/stim.hex", cases);
    fd = $fopen({cases, "/rsp.hex"}, "r");
    if (fd == 0) $fatal(1, "FAIL vsmoke cannot open %s/rsp.hex", cases);
    rsp_count = 0;
    while ($fscanf(fd, "%h\n", rsp_expect[rsp_count]) == 1) rsp_count++;
    $fclose(fd);
  end

  // SCALAR RESULTS
  int rsp_seen;
  int rsp_failed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_seen   <= 0;
      rsp_failed <= 0;
    end else if (rsp_valid) begin
      if (rsp_seen >= rsp_count || rsp_data !== rsp_expect[rsp_seen]) begin
        $display("CASE rsp%0d: FAIL expected %08x got %08x", rsp_seen,
                 (rsp_seen < rsp_count) ? rsp_expect[rsp_seen] : 32'hx, rsp_data);
        rsp_failed <= rsp_failed + 1;
      end
      rsp_seen <= rsp_seen + 1;
    end
  end

  // LOAD-STORE MODEL
  // Each whole-group load writes eight registers from the initial image. The n-th load handed
  // over takes slot n mod 4, and the loads run one after the other in slot order, each once
  // issued. tri_vec must never hand over a fifth while four are not done, and must issue only
  // loads it handed over.
  localparam int SLOTS = 4;

  logic [      4:0] vlsu_base     [SLOTS];
  logic [SLOTS-1:0] vlsu_held;
  logic [SLOTS-1:0] vlsu_issued;
  logic [      1:0] vlsu_hand_slot;
  logic [      1:0] vlsu_issue_slot;
  logic [      3:0] vlsu_count;
  int               vlsu_errors;

  wire vlsu_running = vlsu_held[vlsu_run_slot] && vlsu_issued[vlsu_run_slot];

  assign vlsu_wr_valid = vlsu_running && (vlsu_count < GROUP_REGS);
  assign vlsu_wr_reg   = vlsu_base[vlsu_run_slot] + vlsu_count[2:0];
  assign vlsu_wr_data  = init_regs[vlsu_wr_reg];
  assign vlsu_done     = vlsu_running && (vlsu_count == GROUP_REGS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vlsu_held       <= '0;
      vlsu_issued     <= '0;
      vlsu_hand_slot  <= '0;
      vlsu_issue_slot <= '0;
      vlsu_run_slot   <= '0;
      vlsu_count      <= '0;
      vlsu_errors     <= 0;
    end else begin
      if (vlsu_req_valid) begin
        if (vlsu_held[vlsu_hand_slot]) begin
          $display("CASE vlsu_handover: FAIL %08x handed over with four loads not done",
                   vlsu_req_instr);
          vlsu_errors <= vlsu_errors + 1;
        end
        vlsu_held[vlsu_hand_slot]   <= 1'b1;
        vlsu_issued[vlsu_hand_slot] <= 1'b0;
        vlsu_base[vlsu_hand_slot]   <= vlsu_req_instr[11:7];
        vlsu_hand_slot              <= vlsu_hand_slot + 2'd1;
      end
      if (vlsu_issue) begin
        if (!vlsu_held[vlsu_issue_slot] || vlsu_issued[vlsu_issue_slot]) begin
          $display("CASE vlsu_issue: FAIL issue of slot %0d, which holds no load waiting for it",
                   vlsu_issue_slot);
          vlsu_errors <= vlsu_errors + 1;
        end
        vlsu_issued[vlsu_issue_slot] <= 1'b1;
        vlsu_issue_slot              <= vlsu_issue_slot + 2'd1;
      end
      if (vlsu_done) begin
        vlsu_held[vlsu_run_slot] <= 1'b0;
        vlsu_run_slot            <= vlsu_run_slot + 2'd1;
        vlsu_count               <= '0;
      end else if (vlsu_wr_valid && vlsu_wr_grant) begin
        vlsu_count <= vlsu_count + 1'b1;
      end
    end
  end

  // DISPATCH
  int credits;
  int sent;
  wire req_load = (req_instr[6:0] == 7'h07);
  int cycles;
  int failed;
  int passed;

  function automatic logic [31:0] load_group(input int group);
    return (32'd1 << 25) | (32'd10 << 15) | (32'd6 << 12) | (32'(group * GROUP_REGS) << 7) | 32'h07;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits <= `TRI_VEC_QUEUE_DEPTH;
    end else begin
      credits <= credits - int'(req_valid && !req_load) + int'(credit);
    end
  end

  initial begin
    req_valid = 1'b0;
    req_instr = '0;
    req_rs1 = '0;
    req_vtype = '0;
    req_vl = '0;
    req_vstart = '0;
    req_vxrm = '0;
    sent = 0;
    failed = 0;
    passed = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    while (sent < stim_count + GROUPS) begin
      #1;
      req_valid = 1'b0;
      // the group loads take no credit
      if ((sent < GROUPS || credits > 0) && ($urandom_range(0, 3) != 0)) begin
        req_valid = 1'b1;
        if (sent < GROUPS) begin
          req_instr = load_group(sent);
          req_rs1 = '0;
          req_vtype = 32'h13;
          req_vl = 32'd32;
          req_vstart = '0;
          req_vxrm = '0;
        end else begin
          {req_instr, req_rs1, req_vtype, req_vl, req_vstart} = stim[sent-GROUPS][191:32];
          req_vxrm = stim[sent-GROUPS][1:0];
        end
        sent++;
      end
      @(posedge clk);
    end
    #1;
    req_valid = 1'b0;

    while (!(idle && credits == `TRI_VEC_QUEUE_DEPTH)) @(posedge clk);
    repeat (2) @(posedge clk);

    for (int r = 0; r < 32; r++) begin
      if (u_dut.u_regfile.regs_reg[r] !== expect_regs[r]) begin
        $display("CASE v%0d: FAIL expected %032x got %032x", r, expect_regs[r],
                 u_dut.u_regfile.regs_reg[r]);
        failed++;
      end else begin
        passed++;
      end
    end
    if (rsp_seen != rsp_count) begin
      $display("CASE rsp_count: FAIL expected %0d scalar results got %0d", rsp_count, rsp_seen);
      failed++;
    end
    failed += rsp_failed + vlsu_errors;
    passed += rsp_seen - rsp_failed;
    $display("vsmoke: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "vsmoke failed");
    $finish;
  end

  // WATCHDOG
  initial begin
    cycles = 0;
    while (cycles < MAX_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    $display("FAIL vsmoke watchdog after %0d cycles, %0d of %0d instructions sent", cycles, sent,
             stim_count + GROUPS);
    $display("vsmoke: 0 passed, 1 failed");
    $fatal(1, "vsmoke watchdog");
  end

endmodule
