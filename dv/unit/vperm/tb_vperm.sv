// Unit testbench of tri_vec_perm against an element-by-element model of the V specification.
module tb_vperm;

  localparam int VLEN = 128;
  localparam int NREGS = 32;
  localparam int TRIALS = 7;
  localparam int INSTR_TIMEOUT = 3000;

  // Operation kinds of the model
  typedef enum int {
    K_GATHER_VV,
    K_GATHER_EI16,
    K_GATHER_VX,
    K_GATHER_VI,
    K_SLIDEUP_VX,
    K_SLIDEUP_VI,
    K_SLIDEDOWN_VX,
    K_SLIDEDOWN_VI,
    K_SLIDE1UP,
    K_SLIDE1DOWN,
    K_COMPRESS,
    K_RED,
    K_WRED,
    K_MASK_LOGIC,
    K_CPOP,
    K_FIRST,
    K_MSBF,
    K_MSIF,
    K_MSOF,
    K_IOTA,
    K_ID,
    K_MV_X_S,
    K_MV_S_X
  } kind_t;

  typedef struct {
    string name;
    kind_t kind;
    bit [5:0] funct6;
    bit [2:0] funct3;
    bit [4:0] fixed;  // vs1 or vs2 field of the unary encodings
  } op_t;

  op_t ops[$];

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic         rst_n;
  logic         s_valid;
  logic         s_ready;
  logic [ 31:0] s_instr;
  logic [  1:0] s_sew;
  logic [  2:0] s_lmul;
  logic [  7:0] s_vl;
  logic [  7:0] s_vstart;
  logic [ 31:0] s_scalar;
  logic         m_rd_valid;
  logic         s_rd_grant;
  logic [  4:0] m_rd_reg;
  logic [127:0] s_rd_data;
  logic         m_wr_valid;
  logic         s_wr_grant;
  logic [  4:0] m_wr_reg;
  logic [127:0] m_wr_data;
  logic [ 15:0] m_wr_be;
  logic         m_scalar_valid;
  logic [ 31:0] m_scalar_data;
  logic         m_done;

  tri_vec_perm dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (s_valid),
      .s_ready       (s_ready),
      .s_instr       (s_instr),
      .s_sew         (s_sew),
      .s_lmul        (s_lmul),
      .s_vl          (s_vl),
      .s_vstart      (s_vstart),
      .s_scalar      (s_scalar),
      .m_rd_valid    (m_rd_valid),
      .s_rd_grant    (s_rd_grant),
      .m_rd_reg      (m_rd_reg),
      .s_rd_data     (s_rd_data),
      .m_wr_valid    (m_wr_valid),
      .s_wr_grant    (s_wr_grant),
      .m_wr_reg      (m_wr_reg),
      .m_wr_data     (m_wr_data),
      .m_wr_be       (m_wr_be),
      .m_scalar_valid(m_scalar_valid),
      .m_scalar_data (m_scalar_data),
      .m_done        (m_done)
  );

  // REGISTER FILE MODEL WITH RANDOM GRANT DELAYS
  logic [127:0] rf[NREGS];
  int rd_wait = 0;
  int wr_wait = 0;
  int max_delay = 3;
  int writes_seen;
  int scalars_seen;
  logic [4:0] write_regs[$];
  logic [31:0] scalar_seen;

  assign s_rd_grant = m_rd_valid && rd_wait == 0;
  assign s_wr_grant = m_wr_valid && wr_wait == 0;
  assign s_rd_data  = s_rd_grant ? rf[m_rd_reg] : 'x;

  always @(posedge clk) begin
    if (m_rd_valid) begin
      if (rd_wait == 0) rd_wait <= $urandom_range(max_delay);
      else rd_wait <= rd_wait - 1;
    end
    if (m_wr_valid) begin
      if (wr_wait == 0) begin
        wr_wait <= $urandom_range(max_delay);
        for (int b = 0; b < 16; b++) begin
          if (m_wr_be[b]) rf[m_wr_reg][8*b+:8] <= m_wr_data[8*b+:8];
        end
        write_regs.push_back(m_wr_reg);
        writes_seen++;
      end else begin
        wr_wait <= wr_wait - 1;
      end
    end
    if (m_scalar_valid) begin
      scalar_seen = m_scalar_data;
      scalars_seen++;
    end
  end

  // REFERENCE MODEL
  logic [127:0] exp_rf[NREGS];
  logic [31:0] exp_scalar;
  bit has_scalar;
  int exp_writes;

  function automatic int ebytes(int sew);
    return 1 << sew;
  endfunction

  function automatic longint unsigned get_el(input logic [127:0] regs[NREGS], int base, int i,
                                             int bytes);
    int epr = 16 / bytes;
    int r = base + i / epr;
    int off = (i % epr) * bytes;
    longint unsigned v = 0;
    for (int b = 0; b < bytes; b++) v |= longint'(regs[r][8*(off+b)+:8]) << (8 * b);
    return v;
  endfunction

  task automatic set_el(int base, int i, int bytes, longint unsigned v);
    int epr = 16 / bytes;
    int r = base + i / epr;
    int off = (i % epr) * bytes;
    for (int b = 0; b < bytes; b++) exp_rf[r][8*(off+b)+:8] = v[8*b+:8];
  endtask

  function automatic longint sext(longint unsigned v, int bytes);
    int bits = 8 * bytes;
    if (bits >= 64) return longint'(v);
    v = v & ((64'd1 << bits) - 1);
    if (v[bits-1]) return longint'(v | ~((64'd1 << bits) - 1));
    return longint'(v);
  endfunction

  function automatic longint unsigned trunc(longint unsigned v, int bytes);
    return v & ((64'd1 << (8 * bytes)) - 1);
  endfunction

  function automatic bit mbit(input logic [127:0] regs[NREGS], int r, int i);
    return regs[r][i];
  endfunction

  // Computes exp_rf, exp_scalar and exp_writes for one instruction
  task automatic model(op_t op, int sew, int lmul_num, int lmul_den, int vl, int vstart, bit vm,
                       int vd, int vs1, int vs2, logic [31:0] x);
    int bytes = ebytes(sew);
    int vlmax = lmul_num * (16 / bytes) / lmul_den;
    int group = (lmul_den > 1) ? 1 : lmul_num;
    logic [127:0] src[NREGS];
    longint unsigned idx;
    longint unsigned offset;
    longint acc;
    int k;
    bit found;
    int cnt;
    src = rf;
    exp_rf = rf;
    exp_scalar = 0;
    has_scalar = op.kind inside {K_CPOP, K_FIRST, K_MV_X_S};
    exp_writes = group;
    case (op.kind)
      K_GATHER_VV, K_GATHER_EI16, K_GATHER_VX, K_GATHER_VI: begin
        for (int i = vstart; i < vl; i++) begin
          if (!vm && !mbit(src, 0, i)) continue;
          if (op.kind == K_GATHER_VV) idx = get_el(src, vs1, i, bytes);
          else if (op.kind == K_GATHER_EI16) idx = get_el(src, vs1, i, 2);
          else if (op.kind == K_GATHER_VI) idx = longint'(x[4:0]);
          else idx = longint'(x);
          set_el(vd, i, bytes, (idx >= vlmax) ? 0 : get_el(src, vs2, int'(idx), bytes));
        end
      end
      K_SLIDEUP_VX, K_SLIDEUP_VI: begin
        offset = (op.kind == K_SLIDEUP_VI) ? longint'(x[4:0]) : longint'(x);
        for (int i = vstart; i < vl; i++) begin
          if (i < offset) continue;
          if (!vm && !mbit(src, 0, i)) continue;
          set_el(vd, i, bytes, get_el(src, vs2, i - int'(offset), bytes));
        end
      end
      K_SLIDEDOWN_VX, K_SLIDEDOWN_VI: begin
        offset = (op.kind == K_SLIDEDOWN_VI) ? longint'(x[4:0]) : longint'(x);
        for (int i = vstart; i < vl; i++) begin
          if (!vm && !mbit(src, 0, i)) continue;
          idx = longint'(i) + offset;
          set_el(vd, i, bytes, (idx >= vlmax) ? 0 : get_el(src, vs2, int'(idx), bytes));
        end
      end
      K_SLIDE1UP, K_SLIDE1DOWN: begin
        for (int i = vstart; i < vl; i++) begin
          if (!vm && !mbit(src, 0, i)) continue;
          if (op.kind == K_SLIDE1UP) begin
            set_el(vd, i, bytes, (i == 0) ? longint'(x) : get_el(src, vs2, i - 1, bytes));
          end else begin
            set_el(vd, i, bytes, (i == vl - 1) ? longint'(x) : get_el(src, vs2, i + 1, bytes));
          end
        end
      end
      K_COMPRESS: begin
        k = 0;
        for (int i = 0; i < vl; i++) begin
          if (mbit(src, vs1, i)) begin
            set_el(vd, k, bytes, get_el(src, vs2, i, bytes));
            k++;
          end
        end
      end
      K_RED, K_WRED: begin
        int rbytes = (op.kind == K_WRED) ? 2 * bytes : bytes;
        bit sgn = (op.kind == K_WRED) ? op.funct6[0] : (op.funct6[2:0] == 5 || op.funct6[2:0] == 7);
        longint e;
        exp_writes = 1;
        acc = sgn ? sext(get_el(src, vs1, 0, rbytes), rbytes) :
            longint'(get_el(src, vs1, 0, rbytes));
        for (int i = 0; i < vl; i++) begin
          if (!vm && !mbit(src, 0, i)) continue;
          e = sgn ? sext(get_el(src, vs2, i, bytes), bytes) : longint'(get_el(src, vs2, i, bytes));
          case ((op.kind == K_WRED) ? 3'd0 : op.funct6[2:0])
            3'd0: acc = acc + e;
            3'd1: acc = acc & e;
            3'd2: acc = acc | e;
            3'd3: acc = acc ^ e;
            3'd4: acc = (longint'(trunc(acc, rbytes)) < e) ? acc : e;
            3'd5: acc = (acc < e) ? acc : e;
            3'd6: acc = (longint'(trunc(acc, rbytes)) > e) ? acc : e;
            default: acc = (acc > e) ? acc : e;
          endcase
        end
        if (vl > 0) set_el(vd, 0, rbytes, trunc(acc, rbytes));
      end
      K_MASK_LOGIC: begin
        bit a, b, r;
        exp_writes = 1;
        for (int i = vstart; i < vl; i++) begin
          a = mbit(src, vs2, i);
          b = mbit(src, vs1, i);
          case (op.funct6[2:0])
            3'd0: r = a & !b;
            3'd1: r = a & b;
            3'd2: r = a | b;
            3'd3: r = a ^ b;
            3'd4: r = a | !b;
            3'd5: r = !(a & b);
            3'd6: r = !(a | b);
            default: r = !(a ^ b);
          endcase
          exp_rf[vd][i] = r;
        end
      end
      K_CPOP, K_FIRST: begin
        exp_writes = 0;
        cnt = 0;
        exp_scalar = 32'hffff_ffff;
        for (int i = vl - 1; i >= 0; i--) begin
          if (!vm && !mbit(src, 0, i)) continue;
          if (mbit(src, vs2, i)) begin
            cnt++;
            exp_scalar = i;
          end
        end
        if (op.kind == K_CPOP) exp_scalar = cnt;
      end
      K_MSBF, K_MSIF, K_MSOF: begin
        exp_writes = 1;
        found = 0;
        for (int i = 0; i < vl; i++) begin
          if (!vm && !mbit(src, 0, i)) continue;
          if (!found && mbit(src, vs2, i)) begin
            exp_rf[vd][i] = (op.kind != K_MSBF);
            found = 1;
          end else begin
            exp_rf[vd][i] = !found && op.kind != K_MSOF;
          end
        end
      end
      K_IOTA: begin
        cnt = 0;
        for (int i = 0; i < vl; i++) begin
          if (!vm && !mbit(src, 0, i)) continue;
          set_el(vd, i, bytes, cnt);
          if (mbit(src, vs2, i)) cnt++;
        end
      end
      K_ID: begin
        for (int i = vstart; i < vl; i++) begin
          if (!vm && !mbit(src, 0, i)) continue;
          set_el(vd, i, bytes, i);
        end
      end
      K_MV_X_S: begin
        exp_writes = 0;
        exp_scalar = 32'(sext(get_el(src, vs2, 0, bytes), bytes));
      end
      default: begin  // K_MV_S_X
        exp_writes = 1;
        if (vstart < vl) set_el(vd, 0, bytes, longint'(x));
      end
    endcase
  endtask

  // STIMULUS HELPERS
  function automatic bit needs_vstart0(kind_t kind);
    return kind inside {K_COMPRESS, K_RED, K_WRED, K_CPOP, K_FIRST, K_MSBF, K_MSIF, K_MSOF, K_IOTA};
  endfunction

  function automatic bit unmasked_only(kind_t kind);
    return kind inside {K_COMPRESS, K_MASK_LOGIC, K_MV_X_S, K_MV_S_X};
  endfunction

  // Picks an aligned group of size n inside region 8*region .. 8*region+7
  function automatic int pick(int region, int n);
    int slots = 8 / n;
    return 8 * region + n * $urandom_range(slots - 1);
  endfunction

  function automatic logic [127:0] rand128();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  int passed = 0;
  int failed = 0;

  // CASE SELECTION
  // +case=<name> runs only the case of that name. The other cases still draw their operands,
  // so the chosen one gets the stimulus it has in the full run.
  string only = "";
  int ran_cases = 0;

  function automatic bit wanted(string name);
    if (only != "" && only != name) return 0;
    ran_cases++;
    return 1;
  endfunction

  task automatic add(string name, kind_t kind, bit [5:0] f6, bit [2:0] f3, bit [4:0] fixed = 0);
    op_t op;
    op.name   = name;
    op.kind   = kind;
    op.funct6 = f6;
    op.funct3 = f3;
    op.fixed  = fixed;
    ops.push_back(op);
  endtask

  task automatic run_case(op_t op, int sew, int lmul_code, int trial);
    int lmul_num, lmul_den, vlmax, group, bytes, vl, vstart, vd, vs1, vs2;
    int src_group, idx_group;
    bit vm;
    logic [31:0] x, instr;
    logic [4:0] f_vs1, f_vs2;
    string cname;
    bytes = ebytes(sew);
    lmul_num = lmul_code[2] ? 1 : (1 << lmul_code[1:0]);
    lmul_den = lmul_code[2] ? (1 << (4 - lmul_code[1:0])) : 1;
    vlmax = lmul_num * (16 / bytes) / lmul_den;
    group = (lmul_den > 1) ? 1 : lmul_num;

    // vl, vstart and masking by trial: vl 0, VLMAX, short, vstart above 0, masked, and in
    // trial 6 a destination on top of its source where the specification allows it
    case (trial)
      0: vl = 0;
      1: vl = vlmax;
      2: vl = $urandom_range(vlmax);
      default: vl = $urandom_range(1, vlmax);
    endcase
    vstart = 0;
    if (trial >= 3 && !needs_vstart0(op.kind) && vl > 0) vstart = $urandom_range(vl - 1);
    if (trial == 5 && !needs_vstart0(op.kind)) vstart = $urandom_range(vlmax);
    vm = unmasked_only(op.kind) ? 1'b1 : (trial % 2 == 0);

    // register groups in separate regions, v0 holds the mask
    for (int r = 0; r < NREGS; r++) rf[r] = rand128();
    // sparse masks now and then, so first-set searches reach far
    if (trial == 4) begin
      rf[0] = rand128() & rand128();
      for (int r = 8; r < NREGS; r++) rf[r] = rand128() & rand128() & rand128();
    end
    src_group = (op.kind inside {K_MASK_LOGIC, K_CPOP, K_FIRST, K_MSBF, K_MSIF, K_MSOF, K_IOTA,
                                 K_MV_X_S}) ? 1 : group;
    idx_group = group;
    if (op.kind == K_GATHER_EI16) begin
      idx_group = (2 * lmul_num) / (bytes * lmul_den);
      if (idx_group == 0) idx_group = 1;
    end
    if (op.kind inside {K_COMPRESS, K_RED, K_WRED, K_MASK_LOGIC}) idx_group = 1;
    vd = pick(
        1,
        (op.kind inside {K_RED, K_WRED, K_MASK_LOGIC, K_MSBF, K_MSIF, K_MSOF, K_MV_S_X}) ? 1 : group
    );
    vs2 = pick(2, src_group);
    vs1 = pick(3, idx_group);
    // gather indices mostly in range
    if (op.kind inside {K_GATHER_VV, K_GATHER_EI16} && trial != 5) begin
      for (int i = 0; i < idx_group * 16; i++) begin
        int ib = (op.kind == K_GATHER_EI16) ? 2 : bytes;
        int epr = 16 / ib;
        if (i < idx_group * epr) begin
          longint unsigned v = $urandom_range(vlmax + 1);
          for (int b = 0; b < ib; b++) rf[vs1+i/epr][8*((i%epr)*ib+b)+:8] = v[8*b+:8];
        end
      end
    end
    case ($urandom_range(
        3
    ))
      0: x = $urandom_range(vlmax + 2);
      1: x = $urandom_range(4);
      2: x = $urandom;
      default: x = vlmax - 1;
    endcase
    if (op.kind inside {K_SLIDEDOWN_VX, K_SLIDEUP_VX} && trial == 5) x = 32'hffff_fff0;
    if (op.kind inside {K_GATHER_VI, K_SLIDEUP_VI, K_SLIDEDOWN_VI}) x = $urandom_range(31);

    if (trial == 6 && op.kind inside {K_SLIDEDOWN_VX, K_SLIDEDOWN_VI, K_SLIDE1DOWN, K_RED, K_WRED,
                                      K_MASK_LOGIC}) begin
      vd = vs2;
    end
    f_vs1 = vs1[4:0];
    f_vs2 = vs2[4:0];
    if (op.kind inside {K_CPOP, K_FIRST, K_MV_X_S, K_MSBF, K_MSIF, K_MSOF, K_IOTA, K_ID})
      f_vs1 = op.fixed;
    if (op.kind inside {K_GATHER_VX, K_SLIDEUP_VX, K_SLIDEDOWN_VX, K_SLIDE1UP, K_SLIDE1DOWN, K_MV_S_X})
      f_vs1 = 5'($urandom_range(31));
    if (op.kind inside {K_GATHER_VI, K_SLIDEUP_VI, K_SLIDEDOWN_VI}) f_vs1 = x[4:0];
    if (op.kind == K_MV_S_X || op.kind == K_ID) f_vs2 = 0;
    instr = {op.funct6, vm, f_vs2, f_vs1, op.funct3, 5'(vd), 7'b1010111};

    model(op, sew, lmul_num, lmul_den, vl, vstart, vm, vd, vs1, vs2, x);

    if (lmul_den > 1) cname = $sformatf("%s_e%0d_mf%0d_t%0d", op.name, 8 * bytes, lmul_den, trial);
    else cname = $sformatf("%s_e%0d_m%0d_t%0d", op.name, 8 * bytes, lmul_num, trial);
    if (!wanted(cname)) return;
    // trial 1 first runs into a reset
    if (trial == 1) reset_mid_instruction(instr, sew, lmul_code, vl, vstart, x);
    execute(instr, sew, lmul_code, vl, vstart, x, trial % 4);
    check(cname, vd, vl, vstart, vm, x, 1'b1);
  endtask

  // DRIVE ONE INSTRUCTION AND WAIT FOR ITS END
  int cycles;

  // The decoder passes the .vi immediate zero-extended, which is what every .vi form of this
  // unit (slides and vrgather) takes.
  function automatic logic [31:0] scalar_operand(logic [31:0] instr, logic [31:0] x);
    return (instr[14:12] == 3'b011) ? {27'd0, instr[19:15]} : x;
  endfunction

  task automatic execute(logic [31:0] instr, int sew, int lmul_code, int vl, int vstart,
                         logic [31:0] x, int delay);
    writes_seen  = 0;
    scalars_seen = 0;
    write_regs.delete();
    max_delay = delay;
    while (!s_ready) @(negedge clk);
    s_valid = 1'b1;
    s_instr = instr;
    s_sew = 2'(sew);
    s_lmul = 3'(lmul_code);
    s_vl = 8'(vl);
    s_vstart = 8'(vstart);
    s_scalar = scalar_operand(instr, x);
    @(negedge clk);
    s_valid = 1'b0;
    s_instr = 'x;
    cycles  = 0;
    while (!m_done && cycles < INSTR_TIMEOUT) begin
      @(negedge clk);
      cycles++;
    end
    @(negedge clk);
  endtask

  // Start an instruction, reset for one cycle while it runs and put the registers back, so
  // that the next instruction starts in the first cycle after reset.
  task automatic reset_mid_instruction(logic [31:0] instr, int sew, int lmul_code, int vl,
                                       int vstart, logic [31:0] x);
    logic [127:0] saved[NREGS];
    saved = rf;
    while (!s_ready) @(negedge clk);
    s_valid = 1'b1;
    s_instr = instr;
    s_sew = 2'(sew);
    s_lmul = 3'(lmul_code);
    s_vl = 8'(vl);
    s_vstart = 8'(vstart);
    s_scalar = scalar_operand(instr, x);
    @(negedge clk);
    s_valid = 1'b0;
    s_instr = 'x;
    repeat (2) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rf = saved;
    rst_n = 1'b1;
  endtask

  // COMPARE WITH THE EXPECTED STATE
  task automatic check(string cname, int vd, int vl, int vstart, bit vm, logic [31:0] x,
                       bit check_writes);
    int errors;
    errors = 0;
    if (cycles >= INSTR_TIMEOUT) begin
      $display("CASE %s: FAIL no m_done within %0d cycles", cname, INSTR_TIMEOUT);
      errors++;
    end
    for (int r = 0; r < NREGS; r++) begin
      if (rf[r] !== exp_rf[r]) begin
        if (errors < 4) begin
          $display("CASE %s: FAIL v%0d got %h expected %h (vl %0d vstart %0d vm %0d x %h)", cname,
                   r, rf[r], exp_rf[r], vl, vstart, vm, x);
        end
        errors++;
      end
    end
    if (check_writes && writes_seen != exp_writes) begin
      $display("CASE %s: FAIL %0d register writes, expected %0d", cname, writes_seen, exp_writes);
      errors++;
    end
    foreach (write_regs[i]) begin
      if (write_regs[i] != 5'(vd + i)) begin
        $display("CASE %s: FAIL write %0d went to v%0d", cname, i, write_regs[i]);
        errors++;
      end
    end
    if (has_scalar) begin
      if (scalars_seen != 1 || scalar_seen !== exp_scalar) begin
        $display("CASE %s: FAIL scalar %h (%0d results), expected %h", cname, scalar_seen,
                 scalars_seen, exp_scalar);
        errors++;
      end
    end else if (scalars_seen != 0) begin
      $display("CASE %s: FAIL unexpected scalar result", cname);
      errors++;
    end
    if (errors == 0) passed++;
    else failed++;
  endtask

  // CASES COMPUTED BY SPIKE
  // dv/tests/cases/vperm_spike.txt holds the registers Spike wrote for each case. The
  // register contents come from a xorshift32 stream seeded per case, as in the generator.
  function automatic bit [31:0] xorshift(bit [31:0] state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  task automatic run_spike_cases();
    string path, name, line;
    int fd, n, count, sew, lmul, vl, sparse, ireg, icount, ibytes, imod, hs, nwrites, reg_n;
    bit [31:0] instr, x, seed, scalar, state, w;
    logic [127:0] value;
    longint unsigned v;
    if (!$value$plusargs("cases=%s", path)) begin
      $display("FAIL spike_cases: no +cases file given");
      failed++;
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL spike_cases: cannot open %s", path);
      failed++;
      return;
    end
    count = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      n = $sscanf(
          line,
          "case %s %h %d %d %d %h %h %d %d %d %d %d %d %h %d",
          name,
          instr,
          sew,
          lmul,
          vl,
          x,
          seed,
          sparse,
          ireg,
          icount,
          ibytes,
          imod,
          hs,
          scalar,
          nwrites
      );
      if (n != 15) begin
        $display("FAIL spike_cases: unparsed line %s", line);
        failed++;
        break;
      end

      // registers from the seed
      state = seed;
      for (int r = 0; r < NREGS; r++) begin
        for (int word = 0; word < 4; word++) begin
          state = xorshift(state);
          w = state;
          if (sparse != 0) begin
            repeat (3) begin
              state = xorshift(state);
              w &= state;
            end
          end
          rf[r][32*word+:32] = w;
        end
      end
      for (int r = ireg; r < ireg + icount; r++) begin
        for (int e = 0; e < 16 / ibytes; e++) begin
          v = 0;
          for (int b = 0; b < ibytes; b++) v[8*b+:8] = rf[r][8*(e*ibytes+b)+:8];
          if (v % 16 != 0) v = v % longint'(imod);
          for (int b = 0; b < ibytes; b++) rf[r][8*(e*ibytes+b)+:8] = v[8*b+:8];
        end
      end

      exp_rf = rf;
      for (int k = 0; k < nwrites; k++) begin
        if ($fgets(line, fd) == 0 || $sscanf(line, "v %d %h", reg_n, value) != 2) begin
          $display("FAIL spike_%s: unparsed register line %s", name, line);
          failed++;
          break;
        end
        exp_rf[reg_n] = value;
      end
      has_scalar = hs != 0;
      exp_scalar = scalar;

      if (wanted({"spike_", name})) begin
        execute(instr, sew, lmul, vl, 0, x, count % 4);
        check({"spike_", name}, int'(instr[11:7]), vl, 0, instr[25], x, 1'b0);
      end
      count++;
    end
    $fclose(fd);
    if (count == 0) begin
      $display("FAIL spike_cases: no case in %s", path);
      failed++;
    end
  endtask

  // LATENCY WITH IMMEDIATE GRANTS
  // Cycles from the accepting edge to m_done, printed for the documentation only.
  task automatic report_latency(string name, logic [31:0] instr, int sew, int lmul_code, int vl);
    for (int r = 0; r < NREGS; r++) rf[r] = rand128();
    execute(instr, sew, lmul_code, vl, 0, 32'd1, 0);
    $display("latency %s: %0d cycles", name, cycles + 1);
  endtask

  // LEGAL CONFIGURATIONS
  function automatic bit legal(op_t op, int sew, int lmul_code);
    int num = lmul_code[2] ? 1 : (1 << lmul_code[1:0]);
    int den = lmul_code[2] ? (1 << (4 - lmul_code[1:0])) : 1;
    if (lmul_code == 4) return 0;
    if (lmul_code == 5) return 0;  // LMUL 1/8 is reserved with ELEN 32
    if ((8 << sew) * den > 32 * num) return 0;
    if (op.kind == K_WRED && sew == 2) return 0;
    if (op.kind == K_GATHER_EI16 && (16 * num) / ((8 << sew) * den) > 8) return 0;
    if (op.kind == K_GATHER_EI16 && sew == 2 && den > 1) return 0;
    return 1;
  endfunction

  initial begin
    int lmul_codes[6] = '{5, 6, 7, 0, 1, 2};
    add("vrgather_vv", K_GATHER_VV, 6'b001100, 3'b000);
    add("vrgatherei16_vv", K_GATHER_EI16, 6'b001110, 3'b000);
    add("vrgather_vx", K_GATHER_VX, 6'b001100, 3'b100);
    add("vrgather_vi", K_GATHER_VI, 6'b001100, 3'b011);
    add("vslideup_vx", K_SLIDEUP_VX, 6'b001110, 3'b100);
    add("vslideup_vi", K_SLIDEUP_VI, 6'b001110, 3'b011);
    add("vslidedown_vx", K_SLIDEDOWN_VX, 6'b001111, 3'b100);
    add("vslidedown_vi", K_SLIDEDOWN_VI, 6'b001111, 3'b011);
    add("vslide1up_vx", K_SLIDE1UP, 6'b001110, 3'b110);
    add("vslide1down_vx", K_SLIDE1DOWN, 6'b001111, 3'b110);
    add("vcompress_vm", K_COMPRESS, 6'b010111, 3'b010);
    add("vredsum_vs", K_RED, 6'b000000, 3'b010);
    add("vredand_vs", K_RED, 6'b000001, 3'b010);
    add("vredor_vs", K_RED, 6'b000010, 3'b010);
    add("vredxor_vs", K_RED, 6'b000011, 3'b010);
    add("vredminu_vs", K_RED, 6'b000100, 3'b010);
    add("vredmin_vs", K_RED, 6'b000101, 3'b010);
    add("vredmaxu_vs", K_RED, 6'b000110, 3'b010);
    add("vredmax_vs", K_RED, 6'b000111, 3'b010);
    add("vwredsumu_vs", K_WRED, 6'b110000, 3'b000);
    add("vwredsum_vs", K_WRED, 6'b110001, 3'b000);
    add("vmandn_mm", K_MASK_LOGIC, 6'b011000, 3'b010);
    add("vmand_mm", K_MASK_LOGIC, 6'b011001, 3'b010);
    add("vmor_mm", K_MASK_LOGIC, 6'b011010, 3'b010);
    add("vmxor_mm", K_MASK_LOGIC, 6'b011011, 3'b010);
    add("vmorn_mm", K_MASK_LOGIC, 6'b011100, 3'b010);
    add("vmnand_mm", K_MASK_LOGIC, 6'b011101, 3'b010);
    add("vmnor_mm", K_MASK_LOGIC, 6'b011110, 3'b010);
    add("vmxnor_mm", K_MASK_LOGIC, 6'b011111, 3'b010);
    add("vcpop_m", K_CPOP, 6'b010000, 3'b010, 5'b10000);
    add("vfirst_m", K_FIRST, 6'b010000, 3'b010, 5'b10001);
    add("vmsbf_m", K_MSBF, 6'b010100, 3'b010, 5'b00001);
    add("vmsof_m", K_MSOF, 6'b010100, 3'b010, 5'b00010);
    add("vmsif_m", K_MSIF, 6'b010100, 3'b010, 5'b00011);
    add("viota_m", K_IOTA, 6'b010100, 3'b010, 5'b10000);
    add("vid_v", K_ID, 6'b010100, 3'b010, 5'b10001);
    add("vmv_x_s", K_MV_X_S, 6'b010000, 3'b010, 5'b00000);
    add("vmv_s_x", K_MV_S_X, 6'b010000, 3'b110, 5'b00000);

    void'($value$plusargs("case=%s", only));
    rst_n   = 1'b0;
    s_valid = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    foreach (ops[o]) begin
      for (int sew = 0; sew < 3; sew++) begin
        foreach (lmul_codes[l]) begin
          if (!legal(ops[o], sew, lmul_codes[l])) continue;
          for (int t = 0; t < TRIALS; t++) run_case(ops[o], sew, lmul_codes[l], t);
        end
      end
    end
    run_spike_cases();
    // latencies only in the full run
    if (only == "") begin
      report_latency("vrgather.vv e8 m8 vl 128", {
                     6'b001100, 1'b1, 5'd8, 5'd16, 3'b000, 5'd24, 7'b1010111}, 0, 3, 128);
      report_latency("vrgather.vv e32 m1 vl 4", {
                     6'b001100, 1'b1, 5'd8, 5'd16, 3'b000, 5'd24, 7'b1010111}, 2, 0, 4);
      report_latency("vslideup.vx e32 m8 vl 32", {
                     6'b001110, 1'b1, 5'd8, 5'd11, 3'b100, 5'd24, 7'b1010111}, 2, 3, 32);
      report_latency("vslidedown.vx e8 m1 vl 16", {
                     6'b001111, 1'b1, 5'd8, 5'd11, 3'b100, 5'd24, 7'b1010111}, 0, 0, 16);
      report_latency("vcompress.vm e8 m8 vl 128", {
                     6'b010111, 1'b1, 5'd8, 5'd16, 3'b010, 5'd24, 7'b1010111}, 0, 3, 128);
      report_latency("vredsum.vs e8 m8 vl 128", {
                     6'b000000, 1'b1, 5'd8, 5'd16, 3'b010, 5'd24, 7'b1010111}, 0, 3, 128);
      report_latency("vredsum.vs e32 m1 vl 4", {
                     6'b000000, 1'b1, 5'd8, 5'd16, 3'b010, 5'd24, 7'b1010111}, 2, 0, 4);
      report_latency("vmand.mm vl 128", {6'b011001, 1'b1, 5'd8, 5'd16, 3'b010, 5'd24, 7'b1010111}, 0,
                     3, 128);
      report_latency("vcpop.m vl 128", {6'b010000, 1'b1, 5'd8, 5'b10000, 3'b010, 5'd10, 7'b1010111},
                     0, 3, 128);
      report_latency("viota.m e8 m8 vl 128", {
                     6'b010100, 1'b1, 5'd8, 5'b10000, 3'b010, 5'd24, 7'b1010111}, 0, 3, 128);
      report_latency("vmv.x.s", {6'b010000, 1'b1, 5'd8, 5'b00000, 3'b010, 5'd10, 7'b1010111}, 2, 0,
                     4);
      report_latency("vmv.s.x", {6'b010000, 1'b1, 5'd0, 5'd11, 3'b110, 5'd24, 7'b1010111}, 2, 0, 4);
      report_latency("vslide1down.vx e32 m4 vl 16", {
                     6'b001111, 1'b1, 5'd8, 5'd11, 3'b110, 5'd24, 7'b1010111}, 2, 2, 16);
    end
    if (ran_cases == 0) begin
      $display("vperm: no test matches %s", only);
      failed++;
    end
    $display("vperm: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "vperm: %0d cases failed", failed);
    $finish;
  end

  // Whole-run watchdog
  initial begin
    #50_000_000;
    $display("FAIL watchdog: the run did not finish");
    $display("vperm: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
