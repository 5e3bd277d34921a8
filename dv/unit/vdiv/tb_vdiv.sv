// Divider unit test: vdivu, vdiv, vremu and vrem at every SEW against the V rules.
module tb_vdiv;

  localparam int Groups = 3000;
  localparam int Watchdog = 400000;

  localparam logic [2:0] OPMVV = 3'b010;
  localparam logic [2:0] OPMVX = 3'b110;

  localparam int NumOps = 4;
  string names[NumOps] = '{"vdivu", "vdiv", "vremu", "vrem"};
  logic [5:0] codes[NumOps] = '{6'b100000, 6'b100001, 6'b100010, 6'b100011};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic s_valid;
  logic s_ready;
  logic [5:0] s_funct6;
  logic [2:0] s_funct3;
  logic [1:0] s_sew;
  logic [127:0] s_vs2;
  logic [127:0] s_vs1;
  logic [3:0] s_active;
  logic [7:0] s_tag;
  logic m_valid;
  logic [127:0] m_result;
  logic [7:0] m_tag;

  tri_vec_div u_div (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (s_valid),
      .s_ready (s_ready),
      .s_funct6(s_funct6),
      .s_funct3(s_funct3),
      .s_sew   (s_sew),
      .s_vs2   (s_vs2),
      .s_vs1   (s_vs1),
      .s_active(s_active),
      .s_tag   (s_tag),
      .m_valid (m_valid),
      .m_result(m_result),
      .m_tag   (m_tag)
  );

  always #5 clk = ~clk;

  // REFERENCE
  // Division of the V specification: quotient rounds toward zero, divide by zero gives all ones
  // and the dividend, the signed overflow gives the dividend and zero.
  function automatic logic [31:0] reference(int op, int sew_bits, logic [31:0] vs2,
                                            logic [31:0] vs1);
    longint a, b, minimum, r;
    bit is_signed;
    is_signed = (op == 1) || (op == 3);
    a = 0;
    b = 0;
    for (int i = 0; i < sew_bits; i++) begin
      a[i] = vs2[i];
      b[i] = vs1[i];
    end
    if (is_signed) begin
      if (vs2[sew_bits-1]) a = a - (64'sd1 <<< sew_bits);
      if (vs1[sew_bits-1]) b = b - (64'sd1 <<< sew_bits);
    end
    minimum = -(64'sd1 <<< (sew_bits - 1));
    if (b == 0) r = (op < 2) ? -1 : a;
    else if (is_signed && a == minimum && b == -1) r = (op == 1) ? a : 0;
    else r = (op < 2) ? a / b : a % b;
    return r[31:0];
  endfunction

  // STIMULUS
  function automatic logic [31:0] operand(int sew_bits);
    logic [31:0] value;
    logic [31:0] top;
    value = $urandom();
    top   = (sew_bits == 32) ? 32'h8000_0000 : (32'd1 << (sew_bits - 1));
    case ($urandom_range(
        0, 11
    ))
      0: value = 0;
      1: value = 1;
      2: value = '1;
      3: value = top;
      4: value = top - 1;
      5: value = top + 1;
      6: value = $urandom_range(0, 9);
      7: value = -$urandom_range(1, 9);
      8: value = value >> $urandom_range(0, sew_bits - 1);
      default: ;
    endcase
    if (sew_bits < 32) value = (value & ((32'd1 << sew_bits) - 1)) | ($urandom() << sew_bits);
    return value;
  endfunction

  typedef struct {
    int op;
    int sew_bits;
    logic [3:0] active;
    logic [127:0] vs2;
    logic [127:0] vs1;
    logic [7:0] tag;
    int number;
  } group_t;

  group_t sent[$];
  logic fired = 1'b0;
  int passed = 0;
  int failed = 0;
  int coverage[NumOps][3];

  task automatic check(group_t g);
    logic [31:0] expected;
    logic [31:0] got;
    logic [31:0] mask;
    bit ok;
    ok   = 1;
    mask = (g.sew_bits == 32) ? 32'hffff_ffff : ((32'd1 << g.sew_bits) - 1);
    if (m_tag !== g.tag) begin
      ok = 0;
      $display("CASE %s_e%0d_%0d: FAIL tag %0h, expected %0h", names[g.op], g.sew_bits, g.number,
               m_tag, g.tag);
    end
    for (int j = 0; j < 4; j++) begin
      expected = reference(g.op, g.sew_bits, g.vs2[32*j+:32], g.vs1[32*j+:32]) & mask;
      got = m_result[32*j+:32] & mask;
      if (g.active[j] && got !== expected) begin
        ok = 0;
        if (failed < 20)
          $display(
              "CASE %s_e%0d_%0d: FAIL slot %0d vs2 %h vs1 %h got %h expected %h",
              names[g.op],
              g.sew_bits,
              g.number,
              j,
              g.vs2[32*j+:32],
              g.vs1[32*j+:32],
              got,
              expected
          );
      end
    end
    if (ok) passed++;
    else failed++;
  endtask

  always @(posedge clk) fired <= s_valid && s_ready;

  always @(posedge clk) begin
    if (rst_n && m_valid) begin
      if (sent.size() == 0) begin
        failed++;
        $display("CASE unexpected: FAIL result without a request");
      end else begin
        check(sent.pop_front());
      end
    end
  end

  initial begin
    group_t g;
    int number;
    int seed;
    seed = 11;
    void'($urandom(seed));
    s_valid = 0;
    s_funct6 = 0;
    s_funct3 = 0;
    s_sew = 0;
    s_vs2 = 0;
    s_vs1 = 0;
    s_active = 0;
    s_tag = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);

    number = 0;
    while (number < Groups) begin
      @(negedge clk);
      if (fired) begin
        s_valid = 0;
        number++;
      end
      if (number >= Groups) break;
      if (!s_valid && $urandom_range(0, 3) != 0) begin
        g.op = number % NumOps;
        g.sew_bits = 8 << $urandom_range(0, 2);
        g.active = ($urandom_range(0, 3) == 0) ? 4'($urandom()) : 4'hf;
        for (int j = 0; j < 4; j++) begin
          g.vs2[32*j+:32] = operand(g.sew_bits);
          g.vs1[32*j+:32] = operand(g.sew_bits);
        end
        if ($urandom_range(0, 3) == 0) for (int j = 1; j < 4; j++) g.vs1[32*j+:32] = g.vs1[31:0];
        g.tag = 8'(number);
        g.number = number;
        s_valid = 1;
        s_funct6 = codes[g.op];
        s_funct3 = (g.vs1[63:32] == g.vs1[31:0]) ? OPMVX : OPMVV;
        s_sew = 2'($clog2(g.sew_bits) - 3);
        s_vs2 = g.vs2;
        s_vs1 = g.vs1;
        s_active = g.active;
        s_tag = g.tag;
        sent.push_back(g);
        coverage[g.op][$clog2(g.sew_bits)-3]++;
      end
    end
    repeat (40) @(posedge clk);
    if (sent.size() != 0) begin
      failed++;
      $display("CASE drain: FAIL %0d groups never returned", sent.size());
    end

    for (int o = 0; o < NumOps; o++)
    for (int e = 0; e < 3; e++)
    if (coverage[o][e] == 0) begin
      failed++;
      $display("CASE coverage_%s_e%0d: FAIL never drawn", names[o], 8 << e);
    end

    $display("vdiv: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "vdiv: %0d checks failed", failed);
    $finish;
  end

  initial begin
    #(Watchdog * 10);
    $display("CASE watchdog: FAIL simulation ran past %0d cycles", Watchdog);
    $display("vdiv: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "vdiv: watchdog");
  end

endmodule
