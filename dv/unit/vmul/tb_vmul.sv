// Multiplier unit test: every operation at every SEW and vxrm against a model of the V rules.
module tb_vmul;

  localparam int Groups = 6000;
  localparam int Latency = 3;
  localparam int Watchdog = 200000;

  localparam logic [2:0] OPIVV = 3'b000;
  localparam logic [2:0] OPIVX = 3'b100;
  localparam logic [2:0] OPMVV = 3'b010;
  localparam logic [2:0] OPMVX = 3'b110;

  typedef struct {
    string name;
    logic [5:0] funct6;
    bit opi;
    bit widening;
  } op_t;

  localparam int NumOps = 16;
  op_t ops[NumOps] = '{
      '{"vmul", 6'b100101, 0, 0},
      '{"vmulh", 6'b100111, 0, 0},
      '{"vmulhu", 6'b100100, 0, 0},
      '{"vmulhsu", 6'b100110, 0, 0},
      '{"vmacc", 6'b101101, 0, 0},
      '{"vnmsac", 6'b101111, 0, 0},
      '{"vmadd", 6'b101001, 0, 0},
      '{"vnmsub", 6'b101011, 0, 0},
      '{"vwmulu", 6'b111000, 0, 1},
      '{"vwmulsu", 6'b111010, 0, 1},
      '{"vwmul", 6'b111011, 0, 1},
      '{"vwmaccu", 6'b111100, 0, 1},
      '{"vwmacc", 6'b111101, 0, 1},
      '{"vwmaccus", 6'b111110, 0, 1},
      '{"vwmaccsu", 6'b111111, 0, 1},
      '{"vsmul", 6'b100111, 1, 0}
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
  logic [127:0] s_vd;
  logic [3:0] s_active;
  logic [7:0] s_tag;
  logic m_valid;
  logic [127:0] m_result;
  logic [3:0] m_sat;
  logic [7:0] m_tag;

  tri_vec_mul u_mul (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (s_valid),
      .s_funct6(s_funct6),
      .s_funct3(s_funct3),
      .s_sew   (s_sew),
      .s_vxrm  (s_vxrm),
      .s_vs2   (s_vs2),
      .s_vs1   (s_vs1),
      .s_vd    (s_vd),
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
  function automatic logic signed [127:0] extend(logic [31:0] value, int width, bit is_signed);
    logic signed [127:0] wide;
    wide = 0;
    for (int b = 0; b < width; b++) wide[b] = value[b];
    if (is_signed && value[width-1]) for (int b = width; b < 128; b++) wide[b] = 1'b1;
    return wide;
  endfunction

  function automatic bit round_increment(logic signed [127:0] v, int d, logic [1:0] vxrm);
    bit lsb, half, sticky;
    if (d == 0) return 0;
    lsb = v[d];
    half = v[d-1];
    sticky = 0;
    for (int b = 0; b < d - 1; b++) sticky |= v[b];
    case (vxrm)
      2'd0: return half;
      2'd1: return half & (sticky | lsb);
      2'd2: return 0;
      default: return !lsb & (half | sticky);
    endcase
  endfunction

  function automatic logic [31:0] reference(int op, int sew_bits, logic [1:0] vxrm,
                                            logic [31:0] vs2, logic [31:0] vs1, logic [31:0] vd,
                                            output bit sat);
    logic signed [127:0] s2, u2, s1, u1, sd, ud, r, minimum, maximum, increment;
    int w;
    sat = 0;
    w   = ops[op].widening ? 2 * sew_bits : sew_bits;
    s2  = extend(vs2, sew_bits, 1);
    u2  = extend(vs2, sew_bits, 0);
    s1  = extend(vs1, sew_bits, 1);
    u1  = extend(vs1, sew_bits, 0);
    sd  = extend(vd, w, 1);
    ud  = extend(vd, w, 0);
    case (ops[op].name)
      "vmul": r = s2 * s1;
      "vmulh": r = (s2 * s1) >>> sew_bits;
      "vmulhu": r = (u2 * u1) >>> sew_bits;
      "vmulhsu": r = (s2 * u1) >>> sew_bits;
      "vmacc": r = s1 * s2 + sd;
      "vnmsac": r = -(s1 * s2) + sd;
      "vmadd": r = s1 * sd + s2;
      "vnmsub": r = -(s1 * sd) + s2;
      "vwmulu": r = u2 * u1;
      "vwmulsu": r = s2 * u1;
      "vwmul": r = s2 * s1;
      "vwmaccu": r = u1 * u2 + ud;
      "vwmacc": r = s1 * s2 + sd;
      "vwmaccus": r = u1 * s2 + sd;
      "vwmaccsu": r = s1 * u2 + sd;
      default: begin
        r = s2 * s1;
        increment = round_increment(r, sew_bits - 1, vxrm);
        r = r >>> (sew_bits - 1);
        r = r + increment;
        maximum = (128'sd1 <<< (sew_bits - 1)) - 1;
        minimum = -(128'sd1 <<< (sew_bits - 1));
        if (r > maximum) begin
          r   = maximum;
          sat = 1;
        end else if (r < minimum) begin
          r   = minimum;
          sat = 1;
        end
      end
    endcase
    return r[31:0] & ((w == 32) ? 32'hffff_ffff : ((32'd1 << w) - 1));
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
      6: value = (top << 1) - 2;
      // Products of these with small values fall on rounding ties of vsmul
      7: value = top >> 1;
      8: value = $urandom_range(0, 7);
      9: value = -$urandom_range(1, 7);
      default: ;
    endcase
    // Bits above the element are noise the unit must ignore
    if (sew_bits < 32) value = (value & ((32'd1 << sew_bits) - 1)) | ($urandom() << sew_bits);
    return value;
  endfunction

  typedef struct {
    int op;
    int sew_bits;
    logic [1:0] vxrm;
    logic [3:0] active;
    logic [127:0] vs2;
    logic [127:0] vs1;
    logic [127:0] vd;
    logic [7:0] tag;
    int number;
  } group_t;

  group_t sent[$];
  int passed = 0;
  int failed = 0;
  int cycle = 0;
  int issue_cycle[256];
  int coverage[NumOps][3][4];

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(group_t g);
    logic [31:0] expected;
    logic [31:0] got;
    logic [31:0] mask;
    bit sat;
    bit ok;
    int w;
    ok = 1;
    w = ops[g.op].widening ? 2 * g.sew_bits : g.sew_bits;
    mask = (w == 32) ? 32'hffff_ffff : ((32'd1 << w) - 1);
    if (m_tag !== g.tag || cycle - issue_cycle[g.tag] != Latency) begin
      ok = 0;
      $display("CASE %s_e%0d_%0d: FAIL tag %0h after %0d cycles, expected tag %0h after %0d",
               ops[g.op].name, g.sew_bits, g.number, m_tag, cycle - issue_cycle[g.tag], g.tag,
               Latency);
    end
    for (int j = 0; j < 4; j++) begin
      expected = reference(g.op, g.sew_bits, g.vxrm, g.vs2[32*j+:32], g.vs1[32*j+:32],
                           g.vd[32*j+:32], sat);
      got = m_result[32*j+:32] & mask;
      if (g.active[j] && (got !== expected || m_sat[j] !== sat)) begin
        ok = 0;
        if (failed < 20)
          $display(
              "CASE %s_e%0d_%0d: FAIL slot %0d rm %0d vs2 %h vs1 %h vd %h got %h/%b want %h/%b",
              ops[g.op].name,
              g.sew_bits,
              g.number,
              j,
              g.vxrm,
              g.vs2[32*j+:32],
              g.vs1[32*j+:32],
              g.vd[32*j+:32],
              got,
              m_sat[j],
              expected,
              sat
          );
      end
      if (!g.active[j] && m_sat[j] !== 1'b0) begin
        ok = 0;
        $display("CASE %s_e%0d_%0d: FAIL saturation flagged on inactive slot %0d", ops[g.op].name,
                 g.sew_bits, g.number, j);
      end
    end
    if (ok) passed++;
    else failed++;
  endtask

  always @(posedge clk) begin
    if (rst_n && m_valid) begin
      if (sent.size() == 0) begin
        failed++;
        $display("CASE unexpected_%0d: FAIL result without a request", cycle);
      end else begin
        check(sent.pop_front());
      end
    end
  end

  initial begin
    group_t g;
    int number;
    int seed;
    seed = 7;
    void'($urandom(seed));
    s_valid = 0;
    s_funct6 = 0;
    s_funct3 = 0;
    s_sew = 0;
    s_vxrm = 0;
    s_vs2 = 0;
    s_vs1 = 0;
    s_vd = 0;
    s_active = 0;
    s_tag = 0;
    // Garbage in flight at reset must not come out
    repeat (2) @(posedge clk);
    s_valid <= 1;
    repeat (3) @(posedge clk);
    s_valid <= 0;
    rst_n   <= 1;
    @(posedge clk);

    number = 0;
    while (number < Groups) begin
      @(negedge clk);
      if ($urandom_range(0, 7) == 0) begin
        s_valid = 0;
        continue;
      end
      g.op = number % NumOps;
      g.sew_bits = 8 << $urandom_range(0, ops[g.op].widening ? 1 : 2);
      g.vxrm = $urandom_range(0, 3);
      g.active = ($urandom_range(0, 3) == 0) ? 4'($urandom()) : 4'hf;
      g.vs2 = '0;
      g.vs1 = '0;
      g.vd = '0;
      for (int j = 0; j < 4; j++) begin
        g.vs2[32*j+:32] = operand(g.sew_bits);
        g.vs1[32*j+:32] = operand(g.sew_bits);
        g.vd[32*j+:32]  = operand(ops[g.op].widening ? 2 * g.sew_bits : g.sew_bits);
      end
      // Scalar forms splat one value over vs1
      if ($urandom_range(0, 3) == 0 || ops[g.op].name == "vwmaccus")
        for (int j = 1; j < 4; j++) g.vs1[32*j+:32] = g.vs1[31:0];
      g.tag = 8'(number);
      g.number = number;
      s_valid = 1;
      s_funct6 = ops[g.op].funct6;
      if (ops[g.op].opi) s_funct3 = (g.vs1[63:32] == g.vs1[31:0]) ? OPIVX : OPIVV;
      else s_funct3 = (g.vs1[63:32] == g.vs1[31:0]) ? OPMVX : OPMVV;
      s_sew = 2'($clog2(g.sew_bits) - 3);
      s_vxrm = g.vxrm;
      s_vs2 = g.vs2;
      s_vs1 = g.vs1;
      s_vd = g.vd;
      s_active = g.active;
      s_tag = g.tag;
      issue_cycle[g.tag] = cycle;
      sent.push_back(g);
      coverage[g.op][$clog2(g.sew_bits)-3][g.vxrm]++;
      number++;
    end
    @(negedge clk);
    s_valid = 0;
    repeat (Latency + 2) @(posedge clk);
    if (sent.size() != 0) begin
      failed++;
      $display("CASE drain: FAIL %0d groups never returned", sent.size());
    end

    // Every operation, legal SEW and vxrm was drawn
    for (int o = 0; o < NumOps; o++)
    for (int e = 0; e < (ops[o].widening ? 2 : 3); e++)
    for (int x = 0; x < 4; x++)
    if (coverage[o][e][x] == 0) begin
      failed++;
      $display("CASE coverage_%s_e%0d_rm%0d: FAIL never drawn", ops[o].name, 8 << e, x);
    end

    $display("vmul: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "vmul: %0d checks failed", failed);
    $finish;
  end

  initial begin
    #(Watchdog * 10);
    $display("CASE watchdog: FAIL simulation ran past %0d cycles", Watchdog);
    $display("vmul: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "vmul: watchdog");
  end

endmodule
