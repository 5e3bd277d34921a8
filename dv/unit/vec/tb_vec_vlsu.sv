// Model of the vector load-store unit for the tri_vec testbench: unit-stride loads and stores,
// up to four handed over, checked at once and run one after the other once issued.
module tb_vec_vlsu (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         s_req_valid,
    input  logic [ 31:0] s_req_instr,
    input  logic [ 31:0] s_req_rs1,
    input  logic [ 31:0] s_req_rs2,
    input  logic [ 31:0] s_req_vtype,
    input  logic [  7:0] s_req_vl,
    input  logic [  7:0] s_req_vstart,
    input  logic         s_issue,
    output logic [  1:0] m_rd_slot,
    output logic         m_rd_valid,
    input  logic         s_rd_grant,
    output logic [  4:0] m_rd_reg,
    output logic         m_rd_last,
    input  logic [127:0] s_rd_data,
    output logic [  1:0] m_wr_slot,
    output logic         m_wr_valid,
    input  logic         s_wr_grant,
    output logic [  4:0] m_wr_reg,
    output logic [127:0] m_wr_data,
    output logic [ 15:0] m_wr_be,
    output logic         m_wr_last,
    output logic [  1:0] m_done_slot,
    output logic         m_done
);

  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam int WATCHDOG = 100000;
  localparam int SLOTS = 4;

  // Memory bytes not yet stored follow a fixed pattern, the same one the case generator
  // stores on the reference before the cases run.
  logic [7:0] stored[logic [31:0]];

  function automatic logic [7:0] pattern(logic [31:0] address);
    logic [31:0] product = address * 32'h9e3779b1;
    return product[18:11];
  endfunction

  function automatic logic [7:0] read_byte(logic [31:0] address);
    if (stored.exists(address)) return stored[address];
    return pattern(address);
  endfunction

  typedef struct {
    logic [31:0] instr;
    logic [31:0] base;
    logic [31:0] vtype;
    int          vl;
    int          vstart;
    int          number;
  } request_t;

  // Every read of v0, for the testbench to compare with v0 in program order. number is the
  // instruction's place in hand-over order since reset.
  typedef struct {
    int           number;
    logic [1:0]   slot;
    logic [127:0] value;
    bit           ahead;
  } mask_read_t;

  // SLOTS
  // The n-th instruction handed over since reset takes slot n mod 4, as tri_vec numbers them
  request_t   entry[SLOTS];
  bit         entry_valid[SLOTS];
  bit         entry_issued[SLOTS];
  bit         entry_checked[SLOTS];
  logic [1:0] hand_slot;
  logic [1:0] issue_slot;
  int         handed;
  int         in_flight;

  mask_read_t mask_reads[$];
  int         reads_ahead;
  int         reads_held;
  int         errors;
  string      first_error;
  bit         trace;

  function automatic void error(string text);
    if (errors == 0) first_error = text;
    errors++;
    $display("tb_vec_vlsu: %0t ERROR %s", $time, text);
  endfunction

  // READ PORT
  // Requester 0 is the instruction running, requester 1 the element check. The running
  // instruction goes first, and a check read that is not granted gives up the port in every
  // cycle, so a read ahead of issue never blocks the reads of an older instruction.
  localparam int RUN = 0;
  localparam int CHECK = 1;

  bit           rd_want[2];
  logic [  1:0] rd_want_slot[2];
  logic [  4:0] rd_want_reg[2];
  bit           rd_want_last[2];
  bit           rd_got[2];
  logic [127:0] rd_got_data[2];
  bit           rd_got_ahead[2];
  int           rd_owner = -1;

  function automatic void drive_read();
    rd_owner   = rd_want[RUN] ? RUN : rd_want[CHECK] ? CHECK : -1;
    m_rd_valid = rd_owner >= 0;
    m_rd_slot  = rd_owner >= 0 ? rd_want_slot[rd_owner] : '0;
    m_rd_reg   = rd_owner >= 0 ? rd_want_reg[rd_owner] : '0;
    m_rd_last  = rd_owner >= 0 ? rd_want_last[rd_owner] : 1'b0;
  endfunction

  // PORT EVENTS
  // The read grant is taken first, because tri_vec decided it on the issue state before this
  // edge. tri_vec never hands over a fifth instruction, and issues them in hand-over order.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) entry_valid[s] = 1'b0;
      hand_slot = '0;
      issue_slot = '0;
      handed = 0;
      in_flight = 0;
      mask_reads.delete();
      rd_want[RUN]   = 1'b0;
      rd_want[CHECK] = 1'b0;
    end else begin
      if (rd_owner >= 0 && m_rd_valid) begin
        if (s_rd_grant) begin
          rd_got[rd_owner]       = 1'b1;
          rd_got_data[rd_owner]  = s_rd_data;
          rd_got_ahead[rd_owner] = !entry_issued[m_rd_slot];
          rd_want[rd_owner]      = 1'b0;
        end else if (!entry_issued[m_rd_slot]) begin
          reads_held++;
        end
      end
      if (s_issue) begin
        if (!entry_valid[issue_slot] || entry_issued[issue_slot]) begin
          error($sformatf("issue of slot %0d, which holds no instruction waiting for it",
                          issue_slot));
        end else begin
          entry_issued[issue_slot] = 1'b1;
        end
        issue_slot = issue_slot + 2'd1;
      end
      if (s_req_valid) begin
        if (in_flight == SLOTS) begin
          error($sformatf("instruction %08x handed over with four not done", s_req_instr));
        end else begin
          entry[hand_slot].instr  = s_req_instr;
          entry[hand_slot].base   = s_req_rs1;
          entry[hand_slot].vtype  = s_req_vtype;
          entry[hand_slot].vl     = s_req_vl;
          entry[hand_slot].vstart = s_req_vstart;
          entry[hand_slot].number = handed;
          entry_valid[hand_slot]   = 1'b1;
          entry_issued[hand_slot]  = 1'b0;
          entry_checked[hand_slot] = 1'b0;
          if (trace) begin
            $display("tb_vec_vlsu: %0t slot %0d instr %08x base %08x vtype %08x vl %0d vstart %0d",
                     $time, hand_slot, s_req_instr, s_req_rs1, s_req_vtype, s_req_vl,
                     s_req_vstart);
          end
          hand_slot = hand_slot + 2'd1;
          in_flight++;
        end
        handed++;
      end
      if (m_done) in_flight--;
    end
    #1;
    drive_read();
  end

  // Present a register read and wait for its grant, returning the data.
  task automatic read_reg(input int who, input logic [1:0] slot, input logic [4:0] register,
                          input logic last, output logic [127:0] data, output bit ahead);
    int waited = 0;
    rd_want_slot[who] = slot;
    rd_want_reg[who]  = register;
    rd_want_last[who] = last;
    rd_got[who]       = 1'b0;
    rd_want[who]      = 1'b1;
    drive_read();
    do begin
      @(posedge clk);
      #1;
      waited++;
      if (waited > WATCHDOG) $fatal(1, "tb_vec_vlsu: read of v%0d never granted", register);
    end while (!rd_got[who]);
    data  = rd_got_data[who];
    ahead = rd_got_ahead[who];
  endtask

  task automatic write_reg(input logic [1:0] slot, input logic [4:0] register,
                           input logic [127:0] data, input logic [15:0] be, input logic last);
    int waited = 0;
    m_wr_slot  = slot;
    m_wr_valid = 1'b1;
    m_wr_reg   = register;
    m_wr_data  = data;
    m_wr_be    = be;
    m_wr_last  = last;
    @(posedge clk);
    while (!s_wr_grant) begin
      @(posedge clk);
      waited++;
      if (waited > WATCHDOG) $fatal(1, "tb_vec_vlsu: write of v%0d never granted", register);
    end
    #1;
    m_wr_valid = 1'b0;
    m_wr_last  = 1'b0;
  endtask

  task automatic pause();
    repeat ($urandom_range(0, 3)) @(posedge clk);
    #1;
  endtask

  function automatic void record_mask(int number, logic [1:0] slot, logic [127:0] value,
                                      bit ahead);
    mask_read_t read;
    read.number = number;
    read.slot   = slot;
    read.value  = value;
    read.ahead  = ahead;
    mask_reads.push_back(read);
    if (ahead) reads_ahead++;
  endfunction

  // ELEMENT CHECK
  // A masked access reads v0 in the cycle after its hand-over, not marked last, whether or not
  // it has issued by then, as the element check of tri_vlsu does.
  task automatic check(logic [1:0] slot);
    logic [127:0] mask;
    bit ahead;
    if (!entry[slot].instr[25]) begin
      read_reg(CHECK, slot, 5'd0, 1'b0, mask, ahead);
      record_mask(entry[slot].number, slot, mask, ahead);
    end
    entry_checked[slot] = 1'b1;
  endtask

  // RUN
  // One unit-stride access with EEW from the width field and EMUL = EEW / SEW * LMUL
  task automatic run(logic [1:0] slot);
    request_t    request = entry[slot];
    bit          load = request.instr[6:0] == OPC_LOAD_FP;
    bit          masked = !request.instr[25];
    int          vd = request.instr[11:7];
    int          eew_bytes = request.instr[14:12] == 3'b000 ? 1 :
                             request.instr[14:12] == 3'b101 ? 2 : 4;
    int          sew_bytes = 1 << request.vtype[5:3];
    int          lmul_log = request.vtype[2] ? int'(request.vtype[2:0]) - 8 :
                            int'(request.vtype[2:0]);
    int          regs;
    int          per_reg = 16 / eew_bytes;
    logic [127:0] mask = '1;
    logic [127:0] data;
    logic [15:0] be;
    bit          ahead;
    // EMUL as a power of two
    int          emul_log = lmul_log + $clog2(eew_bytes) - $clog2(sew_bytes);
    regs = emul_log > 0 ? (1 << emul_log) : 1;
    pause();
    if (masked) begin
      read_reg(RUN, slot, 5'd0, 1'b1, mask, ahead);
      record_mask(request.number, slot, mask, ahead);
    end
    for (int r = 0; r < regs; r++) begin
      int first = r * per_reg;
      pause();
      if (load) begin
        data = '0;
        be   = '0;
        for (int e = 0; e < per_reg; e++) begin
          int index = first + e;
          if (index >= request.vstart && index < request.vl && mask[index]) begin
            for (int b = 0; b < eew_bytes; b++) begin
              data[(e*eew_bytes+b)*8+:8] = read_byte(request.base + index * eew_bytes + b);
              be[e*eew_bytes+b] = 1'b1;
            end
          end
        end
        write_reg(slot, 5'(vd + r), data, be, 1'b1);
      end else begin
        read_reg(RUN, slot, 5'(vd + r), 1'b1, data, ahead);
        for (int e = 0; e < per_reg; e++) begin
          int index = first + e;
          if (index >= request.vstart && index < request.vl && mask[index]) begin
            for (int b = 0; b < eew_bytes; b++) begin
              stored[request.base+index*eew_bytes+b] = data[(e*eew_bytes+b)*8+:8];
            end
          end
        end
      end
    end
    pause();
    m_done_slot = slot;
    m_done = 1'b1;
    @(posedge clk);
    #1;
    m_done = 1'b0;
    entry_valid[slot] = 1'b0;
  endtask

  task automatic idle_outputs();
    rd_want[RUN]   = 1'b0;
    rd_want[CHECK] = 1'b0;
    drive_read();
    m_wr_slot   = '0;
    m_wr_valid  = 1'b0;
    m_wr_reg    = '0;
    m_wr_data   = '0;
    m_wr_be     = '0;
    m_wr_last   = 1'b0;
    m_done_slot = '0;
    m_done      = 1'b0;
  endtask

  // A reset abandons the instructions in flight wherever they are
  initial begin
    trace = $test$plusargs("vlsu_trace");
    errors = 0;
    reads_ahead = 0;
    reads_held = 0;
    idle_outputs();
    forever begin
      fork
        begin : element_check
          logic [1:0] slot;
          slot = '0;
          forever begin
            while (!entry_valid[slot] || entry_checked[slot]) begin
              @(posedge clk);
              #1;
            end
            check(slot);
            slot = slot + 2'd1;
          end
        end
        begin : runner
          logic [1:0] slot;
          slot = '0;
          forever begin
            while (!entry_valid[slot] || !entry_issued[slot] || !entry_checked[slot]) begin
              @(posedge clk);
              #1;
            end
            run(slot);
            slot = slot + 2'd1;
          end
        end
        begin
          @(negedge rst_n);
        end
      join_any
      disable fork;
      idle_outputs();
      @(posedge rst_n);
    end
  end

endmodule
