// Model of the vector load-store unit for the tri_vec testbench: unit-stride loads and stores,
// up to four taken and run one after the other.
module tb_vec_vlsu (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         s_req_valid,
    output logic         s_req_ready,
    input  logic [ 31:0] s_req_instr,
    input  logic [ 31:0] s_req_rs1,
    input  logic [ 31:0] s_req_rs2,
    input  logic [ 31:0] s_req_vtype,
    input  logic [  7:0] s_req_vl,
    input  logic [  7:0] s_req_vstart,
    output logic         m_rd_valid,
    input  logic         s_rd_grant,
    output logic [  4:0] m_rd_reg,
    output logic         m_rd_last,
    input  logic [127:0] s_rd_data,
    output logic         m_wr_valid,
    input  logic         s_wr_grant,
    output logic [  4:0] m_wr_reg,
    output logic [127:0] m_wr_data,
    output logic [ 15:0] m_wr_be,
    output logic         m_wr_last,
    output logic         m_done,
    output logic [  1:0] m_slot
);

  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam int WATCHDOG = 100000;
  localparam int IN_FLIGHT = 4;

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

  // Drive a register request and wait for its grant, returning the data.
  task automatic read_reg(input logic [4:0] register, input logic last,
                          output logic [127:0] data);
    int waited = 0;
    m_rd_valid = 1'b1;
    m_rd_reg   = register;
    m_rd_last  = last;
    @(posedge clk);
    while (!s_rd_grant) begin
      @(posedge clk);
      waited++;
      if (waited > WATCHDOG) $fatal(1, "tb_vec_vlsu: read of v%0d never granted", register);
    end
    data = s_rd_data;
    #1;
    m_rd_valid = 1'b0;
    m_rd_last  = 1'b0;
  endtask

  task automatic write_reg(input logic [4:0] register, input logic [127:0] data,
                           input logic [15:0] be, input logic last);
    int waited = 0;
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

  // One unit-stride access with EEW from the width field and EMUL = EEW / SEW * LMUL
  task automatic run(logic [31:0] instr, logic [31:0] base, logic [31:0] vtype, int vl,
                     int vstart);
    bit          load = instr[6:0] == OPC_LOAD_FP;
    bit          masked = !instr[25];
    int          vd = instr[11:7];
    int          eew_bytes = instr[14:12] == 3'b000 ? 1 : instr[14:12] == 3'b101 ? 2 : 4;
    int          sew_bytes = 1 << vtype[5:3];
    int          lmul_log = vtype[2] ? int'(vtype[2:0]) - 8 : int'(vtype[2:0]);
    int          regs;
    int          per_reg = 16 / eew_bytes;
    logic [127:0] mask = '1;
    logic [127:0] data;
    logic [15:0] be;
    // EMUL as a power of two
    int          emul_log = lmul_log + $clog2(eew_bytes) - $clog2(sew_bytes);
    regs = emul_log > 0 ? (1 << emul_log) : 1;
    pause();
    if (masked) read_reg(5'd0, 1'b1, mask);
    for (int r = 0; r < regs; r++) begin
      int first = r * per_reg;
      pause();
      if (load) begin
        data = '0;
        be   = '0;
        for (int e = 0; e < per_reg; e++) begin
          int index = first + e;
          if (index >= vstart && index < vl && mask[index]) begin
            for (int b = 0; b < eew_bytes; b++) begin
              data[(e*eew_bytes+b)*8+:8] = read_byte(base + index * eew_bytes + b);
              be[e*eew_bytes+b] = 1'b1;
            end
          end
        end
        write_reg(5'(vd + r), data, be, 1'b1);
      end else begin
        read_reg(5'(vd + r), 1'b1, data);
        for (int e = 0; e < per_reg; e++) begin
          int index = first + e;
          if (index >= vstart && index < vl && mask[index]) begin
            for (int b = 0; b < eew_bytes; b++) begin
              stored[base+index*eew_bytes+b] = data[(e*eew_bytes+b)*8+:8];
            end
          end
        end
      end
    end
    pause();
    m_done = 1'b1;
    @(posedge clk);
    #1;
    m_done = 1'b0;
  endtask

  typedef struct {
    logic [31:0] instr;
    logic [31:0] base;
    logic [31:0] vtype;
    int          vl;
    int          vstart;
  } request_t;

  request_t waiting[$];
  int       in_flight = 0;
  bit       trace = 0;

  // INSTRUCTIONS TAKEN
  // Taken while fewer than four are in flight. Register accesses and done name the slot of
  // the oldest, which is the one running.
  always @(posedge clk) begin
    request_t request;
    if (!rst_n) begin
      in_flight = 0;
    end else begin
      if (s_req_valid && s_req_ready) begin
        request.instr  = s_req_instr;
        request.base   = s_req_rs1;
        request.vtype  = s_req_vtype;
        request.vl     = s_req_vl;
        request.vstart = s_req_vstart;
        waiting.push_back(request);
        in_flight++;
        if (trace) $display("tb_vec_vlsu: %0t instr %08x base %08x vtype %08x vl %0d vstart %0d",
                            $time, request.instr, request.base, request.vtype, request.vl,
                            request.vstart);
      end
      if (m_done) in_flight--;
    end
    #1;
    s_req_ready = rst_n && in_flight < IN_FLIGHT;
  end

  task automatic idle_outputs();
    m_rd_valid = 1'b0;
    m_rd_reg   = '0;
    m_rd_last  = 1'b0;
    m_wr_valid = 1'b0;
    m_wr_reg   = '0;
    m_wr_data  = '0;
    m_wr_be    = '0;
    m_wr_last  = 1'b0;
    m_done     = 1'b0;
  endtask

  // A reset abandons the instructions in flight wherever they are
  initial begin
    trace = $test$plusargs("vlsu_trace");
    s_req_ready = 1'b0;
    m_slot = 2'd0;
    idle_outputs();
    forever begin
      fork
        begin : worker
          forever begin
            request_t request;
            while (waiting.size() == 0) @(posedge clk);
            request = waiting[0];
            run(request.instr, request.base, request.vtype, request.vl, request.vstart);
            void'(waiting.pop_front());
            m_slot = m_slot + 2'd1;
          end
        end
        begin
          @(negedge rst_n);
        end
      join_any
      disable fork;
      idle_outputs();
      waiting.delete();
      m_slot = 2'd0;
      @(posedge rst_n);
    end
  end

endmodule
