// Fixed-point unit test: every operation and form at every SEW and vxrm against the V rules.
module tb_vfxp;

  localparam int Registers = 8000;
  localparam int Watchdog = 100000;

  localparam logic [2:0] OPIVV = 3'b000;
  localparam logic [2:0] OPIVX = 3'b100;
  localparam logic [2:0] OPIVI = 3'b011;
  localparam logic [2:0] OPMVV = 3'b010;
  localparam logic [2:0] OPMVX = 3'b110;

  typedef struct {
    string name;
    logic [5:0] funct6;
    bit opm;
    bit has_immediate;
    bit narrowing;
  } op_t;

  localparam int NumOps = 12;
  op_t ops[NumOps] = '{
      '{"vsaddu", 6'b100000, 0, 1, 0},
      '{"vsadd", 6'b100001, 0, 1, 0},
      '{"vssubu", 6'b100010, 0, 0, 0},
      '{"vssub", 6'b100011, 0, 0, 0},
      '{"vaaddu", 6'b001000, 1, 0, 0},
      '{"vaadd", 6'b001001, 1, 0, 0},
      '{"vasubu", 6'b001010, 1, 0, 0},
      '{"vasub", 6'b001011, 1, 0, 0},
      '{"vssrl", 6'b101010, 0, 1, 0},
      '{"vssra", 6'b101011, 0, 1, 0},
      '{"vnclipu", 6'b101110, 0, 1, 1},
      '{"vnclip", 6'b101111, 0, 1, 1}
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic s_valid;
  logic [5:0] s_funct6;
  logic [2:0] s_funct3;
  logic [1:0] s_sew;
  logic [1:0] s_vxrm;
  logic [127:0] s_vs2;
  logic [127:0] s_vs1;
  logic [15:0] s_active;
  logic [7:0] s_tag;
  logic m_valid;
  logic [127:0] m_result;
  logic m_sat;
  logic [7:0] m_tag;

  tri_vec_fxp u_fxp (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (s_valid),
      .s_funct6(s_funct6),
      .s_funct3(s_funct3),
      .s_sew   (s_sew),
      .s_vxrm  (s_vxrm),
      .s_vs2   (s_vs2),
      .s_vs1   (s_vs1),
      .s_active(s_active),
      .s_tag   (s_tag),
      .m_valid (m_valid),
      .m_result(m_result),
      .m_sat   (m_sat),
      .m_tag   (m_tag)
  );

  always #5 clk = ~clk;

  // REFERENCE
  // Element arithmetic of the V specification on wide signed integers.
  function automatic logic signed [127:0] extend(logic [63:0] value, int width, bit is_signed);
    logic signed [127:0] wide;
    wide = 0;
    for (int b = 0; b < width; b++) wide[b] = value[b];
    if (is_signed && value[width-1]) for (int b = width; b < 128; b++) wide[b] = 1'b1;
    return wide;
  endfunction

  function automatic logic signed [127:0] roundoff(logic signed [127:0] v, int d, logic [1:0] vxrm);
    logic signed [127:0] shifted;
    logic signed [127:0] increment;
    bit lsb, half, sticky, r;
    r = 0;
    if (d > 0) begin
      lsb = v[d];
      half = v[d-1];
      sticky = 0;
      for (int b = 0; b < d - 1; b++) sticky |= v[b];
      case (vxrm)
        2'd0: r = half;
        2'd1: r = half & (sticky | lsb);
        2'd2: r = 0;
        default: r = !lsb & (half | sticky);
      endcase
    end
    shifted = v >>> d;
    increment = 0;
    increment[0] = r;
    return shifted + increment;
  endfunction

  function automatic logic [31:0] reference(int op, int sew_bits, logic [1:0] vxrm,
                                            logic [63:0] vs2, logic [31:0] vs1, output bit sat);
    logic signed [127:0] ua, sa, ub, sb, r, minimum, maximum;
    int source_bits;
    bit clip_signed;
    bit clip;
    sat = 0;
    clip = 1;
    clip_signed = 0;
    source_bits = ops[op].narrowing ? 2 * sew_bits : sew_bits;
    ua = extend(vs2, source_bits, 0);
    sa = extend(vs2, source_bits, 1);
    ub = extend(vs1, sew_bits, 0);
    sb = extend(vs1, sew_bits, 1);
    case (ops[op].name)
      "vsaddu":  r = ua + ub;
      "vsadd": begin
        r = sa + sb;
        clip_signed = 1;
      end
      "vssubu":  r = ua - ub;
      "vssub": begin
        r = sa - sb;
        clip_signed = 1;
      end
      "vaaddu": begin
        r = roundoff(ua + ub, 1, vxrm);
        clip = 0;
      end
      "vaadd": begin
        r = roundoff(sa + sb, 1, vxrm);
        clip = 0;
      end
      "vasubu": begin
        r = roundoff(ua - ub, 1, vxrm);
        clip = 0;
      end
      "vasub": begin
        r = roundoff(sa - sb, 1, vxrm);
        clip = 0;
      end
      "vssrl": begin
        r = roundoff(ua, int'(vs1) & (sew_bits - 1), vxrm);
        clip = 0;
      end
      "vssra": begin
        r = roundoff(sa, int'(vs1) & (sew_bits - 1), vxrm);
        clip = 0;
      end
      "vnclipu": r = roundoff(ua, int'(vs1) & (2 * sew_bits - 1), vxrm);
      default: begin
        r = roundoff(sa, int'(vs1) & (2 * sew_bits - 1), vxrm);
        clip_signed = 1;
      end
    endcase
    if (clip) begin
      if (clip_signed) begin
        maximum = (128'sd1 <<< (sew_bits - 1)) - 1;
        minimum = -(128'sd1 <<< (sew_bits - 1));
      end else begin
        maximum = (128'sd1 <<< sew_bits) - 1;
        minimum = 0;
      end
      if (r > maximum) begin
        r   = maximum;
        sat = 1;
      end else if (r < minimum) begin
        r   = minimum;
        sat = 1;
      end
    end
    return r[31:0] & ((sew_bits == 32) ? 32'hffff_ffff : ((32'd1 << sew_bits) - 1));
  endfunction

  // STIMULUS
  function automatic logic [31:0] value_of(int bits);
    logic [31:0] value;
    logic [31:0] top;
    value = $urandom();
    top   = (bits == 32) ? 32'h8000_0000 : (32'd1 << (bits - 1));
    case ($urandom_range(
        0, 11
    ))
      0: value = 0;
      1: value = 1;
      2: value = '1;
      3: value = top;
      4: value = top - 1;
      5: value = top + 1;
      6: value = (top << 1) - 2;
      7: value = $urandom_range(0, 5);
      8: value = top - $urandom_range(0, 3);
      default: ;
    endcase
    return (bits == 32) ? value : value & ((32'd1 << bits) - 1);
  endfunction

  function automatic logic [31:0] shift_of(int bits);
    case ($urandom_range(
        0, 5
    ))
      0: return 0;
      1: return 1;
      2: return bits - 1;
      // The unit reads only the low bits of the amount
      3: return $urandom();
      default: return $urandom_range(0, bits - 1);
    endcase
  endfunction

  typedef struct {
    int op;
    int sew_bits;
    logic [1:0] vxrm;
    logic [15:0] active;
    logic [127:0] vs2;
    logic [127:0] vs1;
    logic [7:0] tag;
    int number;
  } register_t;

  register_t sent[$];
  int passed = 0;
  int failed = 0;
  int coverage[NumOps][3][4];

  task automatic check(register_t g);
    logic [31:0] expected;
    logic [31:0] got;
    logic [63:0] source;
    bit sat;
    bit any_sat;
    bit ok;
    int n;
    int s;
    logic [31:0] element_mask;
    ok = 1;
    any_sat = 0;
    s = g.sew_bits;
    element_mask = (s == 32) ? 32'hffff_ffff : ((32'd1 << s) - 1);
    n = ops[g.op].narrowing ? 64 / s : 128 / s;
    if (m_tag !== g.tag) begin
      ok = 0;
      $display("CASE %s_e%0d_%0d: FAIL tag %0h, expected %0h", ops[g.op].name, s, g.number, m_tag,
               g.tag);
    end
    for (int i = 0; i < n; i++) begin
      if (ops[g.op].narrowing) source = 64'(g.vs2[2*s*i+:64] & ((64'd1 << (2 * s)) - 1));
      else source = 64'(g.vs2[s*i+:32] & element_mask);
      expected = reference(g.op, s, g.vxrm, source, g.vs1[s*i+:32], sat);
      got = m_result[s*i+:32] & element_mask;
      if (g.active[i]) begin
        any_sat |= sat;
        if (got !== expected) begin
          ok = 0;
          if (failed < 20)
            $display(
                "CASE %s_e%0d_%0d: FAIL element %0d vxrm %0d vs2 %h vs1 %h got %h expected %h",
                ops[g.op].name,
                s,
                g.number,
                i,
                g.vxrm,
                source,
                g.vs1[s*i+:32] & element_mask,
                got,
                expected
            );
        end
      end
    end
    if (m_sat !== any_sat) begin
      ok = 0;
      if (failed < 20)
        $display(
            "CASE %s_e%0d_%0d: FAIL saturation %b, expected %b",
            ops[g.op].name,
            s,
            g.number,
            m_sat,
            any_sat
        );
    end
    if (ok) passed++;
    else failed++;
  endtask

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
    register_t g;
    int number;
    int seed;
    int s;
    int n;
    int form;
    logic [31:0] scalar;
    seed = 5;
    void'($urandom(seed));
    s_valid = 0;
    s_funct6 = 0;
    s_funct3 = 0;
    s_sew = 0;
    s_vxrm = 0;
    s_vs2 = 0;
    s_vs1 = 0;
    s_active = 0;
    s_tag = 0;
    repeat (2) @(posedge clk);
    s_valid <= 1;
    @(posedge clk);
    s_valid <= 0;
    rst_n   <= 1;
    @(posedge clk);

    number = 0;
    while (number < Registers) begin
      @(negedge clk);
      if ($urandom_range(0, 7) == 0) begin
        s_valid = 0;
        continue;
      end
      g.op = number % NumOps;
      g.sew_bits = 8 << $urandom_range(0, ops[g.op].narrowing ? 1 : 2);
      s = g.sew_bits;
      g.vxrm = $urandom_range(0, 3);
      g.active = ($urandom_range(0, 3) == 0) ? 16'($urandom()) : 16'hffff;
      g.vs2 = {$urandom(), $urandom(), $urandom(), $urandom()};
      g.vs1 = {$urandom(), $urandom(), $urandom(), $urandom()};
      n = ops[g.op].narrowing ? 64 / s : 128 / s;
      for (int i = 0; i < n; i++) begin
        if (ops[g.op].narrowing) begin
          g.vs2[2*s*i+:32] = value_of(2 * s);
          g.vs1[s*i+:32]   = shift_of(2 * s);
        end else begin
          g.vs2[s*i+:32] = value_of(s);
          if (ops[g.op].name == "vssrl" || ops[g.op].name == "vssra") g.vs1[s*i+:32] = shift_of(s);
          else g.vs1[s*i+:32] = value_of(s);
        end
      end
      // Scalar and immediate forms splat one operand (the immediate already extended)
      form = $urandom_range(0, ops[g.op].has_immediate ? 2 : 1);
      if (form == 1) scalar = $urandom();
      if (form == 2) begin
        scalar = 32'($urandom_range(0, 31));
        if (!ops[g.op].narrowing && ops[g.op].name != "vssrl" && ops[g.op].name != "vssra" &&
            scalar[4])
          scalar = scalar | 32'hffff_ffe0;
      end
      if (form != 0)
        for (int i = 0; i < (ops[g.op].narrowing ? 64 / s : 128 / s); i++)
        g.vs1[s*i+:32] = (s == 32) ? scalar : ((scalar & ((32'd1 << s) - 1)) |
                                                 (g.vs1[s*i+:32] & ~((32'd1 << s) - 1)));
      g.tag = 8'(number);
      g.number = number;
      s_valid = 1;
      s_funct6 = ops[g.op].funct6;
      if (ops[g.op].opm) s_funct3 = (form == 0) ? OPMVV : OPMVX;
      else s_funct3 = (form == 0) ? OPIVV : (form == 1) ? OPIVX : OPIVI;
      s_sew = 2'($clog2(s) - 3);
      s_vxrm = g.vxrm;
      s_vs2 = g.vs2;
      s_vs1 = g.vs1;
      s_active = g.active;
      s_tag = g.tag;
      sent.push_back(g);
      coverage[g.op][$clog2(s)-3][g.vxrm]++;
      number++;
    end
    @(negedge clk);
    s_valid = 0;
    repeat (3) @(posedge clk);
    if (sent.size() != 0) begin
      failed++;
      $display("CASE drain: FAIL %0d registers never returned", sent.size());
    end

    for (int o = 0; o < NumOps; o++)
    for (int e = 0; e < (ops[o].narrowing ? 2 : 3); e++)
    for (int x = 0; x < 4; x++)
    if (coverage[o][e][x] == 0) begin
      failed++;
      $display("CASE coverage_%s_e%0d_rm%0d: FAIL never drawn", ops[o].name, 8 << e, x);
    end

    $display("vfxp: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "vfxp: %0d checks failed", failed);
    $finish;
  end

  initial begin
    #(Watchdog * 10);
    $display("CASE watchdog: FAIL simulation ran past %0d cycles", Watchdog);
    $display("vfxp: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "vfxp: watchdog");
  end

endmodule
