  // CASE GENERATION
  // Included by tb_vlsu. Every generated instruction is legal for Zve32x with VLEN 128.

  localparam int EEWS[3] = '{1, 2, 4};
  localparam bit [2:0] LMULS[7] = '{`TRI_VLMUL_F8, `TRI_VLMUL_F4, `TRI_VLMUL_F2, `TRI_VLMUL_1,
                                    `TRI_VLMUL_2, `TRI_VLMUL_4, `TRI_VLMUL_8};

  int random_count = 300;
  int index_span = 256;
  int seed = 1;

  // LMUL legal at this SEW (SEW <= LMUL x 32)
  function automatic bit lmul_legal(int sew, bit [2:0] lmul);
    return 8 * sew * 8 <= lmul8(lmul) * 32;
  endfunction

  function automatic int vlmax(desc_t d);
    return lmul8(d.lmul) * VLENB / (8 * d.sew);
  endfunction

  // EMUL of data and index legal, and the fields fit in eight registers
  function automatic bit shape_legal(desc_t d);
    int emul8;
    emul8 = d.eew * lmul8(d.lmul) / d.sew;
    if (d.eew * lmul8(d.lmul) < d.sew) return 1'b0;
    if (emul8 > 64) return 1'b0;
    if (field_regs(d) * d.nf > 8) return 1'b0;
    if (d.form == F_INDEXED) begin
      if (d.idx_eew * lmul8(d.lmul) < d.sew) return 1'b0;
      if (d.idx_eew * lmul8(d.lmul) / d.sew > 64) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Place the data and index groups, aligned and apart, away from v0 when masked
  function automatic bit place_regs(ref desc_t d);
    int span;
    int align;
    int iregs;
    align = (d.form == F_WHOLE) ? d.whole_n : field_regs(d);
    span = (d.form == F_WHOLE) ? d.whole_n : (d.form == F_MASK ? 1 : field_regs(d) * d.nf);
    iregs = index_regs(d);
    for (int tries = 0; tries < 200; tries++) begin
      int vd;
      int vs2;
      vd = rnd_range(0, NREGS - span);
      vd = vd - vd % align;
      if (!d.vm && vd == 0) continue;
      if (vd + span > NREGS) continue;
      d.vd = vd;
      if (d.form != F_INDEXED) return 1'b1;
      vs2 = rnd_range(0, NREGS - iregs);
      vs2 = vs2 - vs2 % iregs;
      if (!d.vm && vs2 == 0) continue;
      if (vs2 < vd + span && vd < vs2 + iregs) continue;
      d.vs2 = vs2;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void set_rf_byte(int r, int b, bit [7:0] v);
    rf[r][b/4][8*(b%4)+:8] = v;
  endfunction

  function automatic void set_index(desc_t d, int e, bit [31:0] v);
    for (int b = 0; b < d.idx_eew; b++) begin
      int pos;
      pos = e * d.idx_eew + b;
      set_rf_byte(d.vs2 + pos / VLENB, pos % VLENB, v[8*b+:8]);
    end
  endfunction

  function automatic bit [31:0] idx_max(desc_t d);
    if (d.idx_eew == 1) return 32'hff;
    if (d.idx_eew == 2) return 32'hffff;
    return SPM_BYTES - 1;
  endfunction

  // Byte offsets of the lowest and the highest element field from rs1
  function automatic void footprint(desc_t d, output longint lo, output longint hi);
    longint n;
    n = evl_of(d) > 0 ? evl_of(d) : 1;
    case (d.form)
      F_STRIDED: begin
        longint s;
        s = longint'(signed'(d.rs2));
        lo = s < 0 ? s * (n - 1) : 0;
        hi = (s < 0 ? 0 : s * (n - 1)) + d.nf * d.eew - 1;
      end
      F_UNIT, F_FOF: begin
        lo = 0;
        hi = n * d.nf * d.eew - 1;
      end
      default: begin
        lo = 0;
        hi = n * d.eew - 1;
      end
    endcase
  endfunction

  // Pick rs1 so that every element lies inside [lo_off, hi_off) of the scratchpad
  function automatic void place_base(ref desc_t d, input int lo_off, input int hi_off);
    longint lo;
    longint hi;
    longint first;
    longint last;
    longint off;
    footprint(d, lo, hi);
    if (d.form == F_INDEXED) begin
      hi = index_span + d.nf * d.eew;
      lo = 0;
    end
    first = lo_off - lo;
    last = hi_off - 1 - hi;
    if (last < first) last = first;
    off = first + longint'(rnd()) % (last - first + 1);
    off = off - off % d.eew;
    if (off < first) off += d.eew;
    d.rs1 = WINDOW_BASE + 32'(off);
  endfunction

  // Random vl, vstart, mask and index values for a shaped descriptor
  function automatic void fill_random(ref desc_t d, input int idx_span);
    int vmax;
    vmax = vlmax(d);
    case (rnd_range(0, 5))
      0: d.vl = vmax;
      1: d.vl = rnd_range(0, vmax);
      2: d.vl = vmax > 1 ? vmax - 1 : vmax;
      default: d.vl = rnd_range(1, vmax);
    endcase
    d.vstart = 0;
    if (chance(25)) d.vstart = rnd_range(0, evl_of(d) > 0 ? evl_of(d) - 1 : 0);
    if (chance(3)) d.vstart = rnd_range(0, 127);
    for (int j = 0; j < 4; j++) begin
      case (rnd_range(0, 3))
        0: rf[0][j] = 32'hffff_ffff;
        1: rf[0][j] = rnd() & rnd();
        default: rf[0][j] = rnd();
      endcase
    end
    if (d.form == F_INDEXED) begin
      int elements;
      elements = index_regs(d) * VLENB / d.idx_eew;
      for (int e = 0; e < elements; e++) begin
        bit [31:0] v;
        v = rnd() % idx_span;
        v = v - v % d.eew;
        set_index(d, e, v);
      end
    end
  endfunction

  // A random legal descriptor of the given form
  function automatic bit make_desc(ref desc_t d, input int form, input bit store);
    for (int tries = 0; tries < 100; tries++) begin
      d.form = form;
      d.store = store;
      d.ordered = chance(50);
      d.sew = EEWS[rnd_range(0, 2)];
      d.lmul = LMULS[rnd_range(0, 6)];
      if (!lmul_legal(d.sew, d.lmul)) continue;
      d.eew = EEWS[rnd_range(0, 2)];
      d.idx_eew = EEWS[rnd_range(0, 2)];
      d.nf = chance(30) ? rnd_range(2, 8) : 1;
      d.vm = chance(40);
      d.whole_n = 1 << rnd_range(0, 3);
      d.rs2 = 32'd0;
      if (form == F_INDEXED) d.eew = d.sew;
      if (form == F_MASK) begin
        d.eew = 1;
        d.nf = 1;
        d.vm = 1'b1;
      end
      if (form == F_WHOLE) begin
        d.nf = 1;
        d.vm = 1'b1;
        if (store) d.eew = 1;
      end
      if (form == F_FOF && store) continue;
      if (form != F_MASK && form != F_WHOLE && !shape_legal(d)) continue;
      if (!place_regs(d)) continue;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Stride for a strided descriptor: positive, zero or negative, sometimes large
  function automatic void pick_stride(ref desc_t d);
    int unit;
    unit = d.eew;
    case (rnd_range(0, 5))
      0: d.rs2 = 32'd0;
      1: d.rs2 = 32'(unit * rnd_range(1, 8));
      2: d.rs2 = -32'(unit * rnd_range(1, 8));
      3: d.rs2 = 32'(d.nf * d.eew);
      4: d.rs2 = 32'(128 * rnd_range(1, 32));
      default: d.rs2 = -32'(4 * unit * rnd_range(1, 512));
    endcase
  endfunction

  // Complete a descriptor with operands that stay inside the scratchpad
  function automatic void complete_desc(ref desc_t d, input int lo_off, input int hi_off);
    int span;
    if (d.form == F_STRIDED) pick_stride(d);
    span = int'(idx_max(d)) + 1;
    if (d.idx_eew == 4) span = chance(50) ? 4096 : (hi_off - lo_off) / 2;
    if (chance(10)) span = 64;
    index_span = span;
    fill_random(d, span);
    place_base(d, lo_off, hi_off);
  endfunction

  // Fresh contents for the data registers outside the groups an instruction reads
  task automatic scramble_regs();
    for (int r = 1; r < NREGS; r++) for (int j = 0; j < 4; j++) rf[r][j] = rnd();
  endtask

  // CONFIGURATION DRIVERS
  task automatic pmp_clear(bit machine);
    pmp_cfg = '0;
    pmp_addr = '0;
    pmp_machine = machine;
  endtask

  function automatic bit [31:0] napot(bit [31:0] base, int size);
    return (base >> 2) | ((size / 8) - 1);
  endfunction

  // U mode, one entry granting the whole scratchpad
  task automatic pmp_user_window();
    pmp_clear(1'b0);
    pmp_cfg[8*7+:8] = 8'b0001_1011;
    pmp_addr[32*7+:32] = napot(WINDOW_BASE, SPM_BYTES);
  endtask

  task automatic set_region(int r, bit en, int k, int base_block, int limit_block);
    bit [`TRI_REGION_W-1:0] cfg;
    cfg = '0;
    cfg[`TRI_REGION_EN_LSB] = en;
    cfg[`TRI_REGION_K_LSB+:4] = 4'(k);
    cfg[`TRI_REGION_BASE_LSB+:12] = 12'(base_block);
    cfg[`TRI_REGION_LIMIT_LSB+:12] = 12'(limit_block);
    region_cfg[r*`TRI_REGION_W+:`TRI_REGION_W] = cfg;
  endtask

  // Regions change only between instructions, and the scratchpad image is rebuilt for them
  task automatic regions_off();
    region_cfg = '0;
    load_phys();
  endtask

  task automatic bus_knobs(int ready, int lat_local, int lat_remote, int rd_delay, int wr_delay);
    ready_percent = ready;
    lat_local_max = lat_local;
    lat_remote_max = lat_remote;
    rd_delay_max = rd_delay;
    wr_delay_max = wr_delay;
  endtask

  task automatic random_knobs();
    case (rnd_range(0, 3))
      0: bus_knobs(100, 0, 0, 0, 0);
      1: bus_knobs(rnd_range(20, 90), rnd_range(0, 20), rnd_range(0, 30), rnd_range(0, 4),
                   rnd_range(0, 4));
      2: bus_knobs(rnd_range(60, 100), rnd_range(10, 60), rnd_range(10, 60), 0, rnd_range(0, 8));
      default: bus_knobs(70, 6, 10, 3, 3);
    endcase
  endtask

  // Name of a directed case from its shape
  function automatic string shape_name(string prefix, desc_t d);
    return $sformatf("%s_%s_sew%0d_lmul%0d_e%0d", prefix, d.store ? "st" : "ld", 8 * d.sew,
                     lmul8(d.lmul), 8 * d.eew);
  endfunction

  // DIRECTED CASES
  task automatic run_forms_sweep();
    desc_t d;
    // Unit-stride, strided and fault-only-first over every SEW, LMUL and EEW
    foreach (EEWS[si]) foreach (LMULS[li]) foreach (EEWS[ei]) begin
      for (int form = 0; form <= F_FOF; form++) begin
        if (form == F_INDEXED || form == F_MASK || form == F_WHOLE) continue;
        for (int st = 0; st < 2; st++) begin
          if (form == F_FOF && st == 1) continue;
          d.form = form;
          d.store = st[0];
          d.sew = EEWS[si];
          d.lmul = LMULS[li];
          d.eew = EEWS[ei];
          d.nf = 1;
          d.vm = chance(50);
          d.ordered = 1'b0;
          d.idx_eew = 1;
          d.whole_n = 1;
          d.rs2 = 32'd0;
          if (!lmul_legal(d.sew, d.lmul) || !shape_legal(d)) continue;
          if (!place_regs(d)) continue;
          scramble_regs();
          complete_desc(d, 0, SPM_BYTES);
          run_instr(d, shape_name(form == F_UNIT ? "unit" : form == F_STRIDED ? "strided" : "fof", d));
        end
      end
    end

    // Indexed, ordered and unordered, with every index width
    foreach (EEWS[si]) foreach (LMULS[li]) foreach (EEWS[ii]) begin
      for (int st = 0; st < 2; st++) begin
        for (int ord = 0; ord < 2; ord++) begin
          d.form = F_INDEXED;
          d.store = st[0];
          d.ordered = ord[0];
          d.sew = EEWS[si];
          d.eew = EEWS[si];
          d.lmul = LMULS[li];
          d.idx_eew = EEWS[ii];
          d.nf = 1;
          d.vm = chance(50);
          d.whole_n = 1;
          d.rs2 = 32'd0;
          if (!lmul_legal(d.sew, d.lmul) || !shape_legal(d)) continue;
          if (!place_regs(d)) continue;
          scramble_regs();
          complete_desc(d, 0, SPM_BYTES);
          run_instr(d, $sformatf("%s_ei%0d", shape_name(ord ? "ordered" : "unordered", d),
                                 8 * d.idx_eew));
        end
      end
    end
  endtask

  task automatic run_segments();
    desc_t d;
    // Two to eight fields in unit-stride, strided and indexed forms
    for (int nf = 2; nf <= 8; nf++) begin
      foreach (EEWS[ei]) begin
        for (int form = 0; form < 3; form++) begin
          for (int st = 0; st < 2; st++) begin
            bit ok;
            ok = 1'b0;
            for (int tries = 0; tries < 50 && !ok; tries++) begin
              d.form = form;
              d.store = st[0];
              d.ordered = chance(50);
              d.sew = EEWS[rnd_range(0, 2)];
              d.eew = form == F_INDEXED ? d.sew : EEWS[ei];
              d.idx_eew = form == F_INDEXED ? EEWS[ei] : 1;
              d.lmul = LMULS[rnd_range(0, 6)];
              d.nf = nf;
              d.vm = chance(50);
              d.whole_n = 1;
              d.rs2 = 32'd0;
              ok = lmul_legal(d.sew, d.lmul) && shape_legal(d) && place_regs(d);
            end
            if (!ok) continue;
            scramble_regs();
            complete_desc(d, 0, SPM_BYTES);
            run_instr(d, $sformatf("seg%0d_%s_%s_e%0d", nf,
                                   form == F_UNIT ? "unit" : form == F_STRIDED ? "strided" : "indexed",
                                   st ? "st" : "ld", 8 * EEWS[ei]));
          end
        end
      end
    end
  endtask

  task automatic run_mask_and_whole();
    desc_t d;
    for (int st = 0; st < 2; st++) begin
      foreach (EEWS[si]) foreach (LMULS[li]) begin
        if (!lmul_legal(EEWS[si], LMULS[li])) continue;
        d.form = F_MASK;
        d.store = st[0];
        d.sew = EEWS[si];
        d.lmul = LMULS[li];
        d.eew = 1;
        d.nf = 1;
        d.vm = 1'b1;
        d.whole_n = 1;
        d.idx_eew = 1;
        d.rs2 = 32'd0;
        void'(place_regs(d));
        scramble_regs();
        complete_desc(d, 0, SPM_BYTES);
        run_instr(d, $sformatf("mask_%s_sew%0d_lmul%0d", st ? "st" : "ld", 8 * d.sew, lmul8(d.lmul)));
      end
      for (int n = 1; n <= 8; n = n * 2) begin
        foreach (EEWS[ei]) begin
          if (st == 1 && ei != 0) continue;
          d.form = F_WHOLE;
          d.store = st[0];
          d.sew = EEWS[rnd_range(0, 2)];
          d.lmul = `TRI_VLMUL_1;
          d.eew = EEWS[ei];
          d.nf = 1;
          d.vm = 1'b1;
          d.whole_n = n;
          d.idx_eew = 1;
          d.rs2 = 32'd0;
          void'(place_regs(d));
          scramble_regs();
          complete_desc(d, 0, SPM_BYTES);
          run_instr(d, $sformatf("whole%0d_%s_e%0d", n, st ? "st" : "ld", 8 * d.eew));
        end
      end
    end
  endtask

  // Plain unit-stride shape used by several directed cases
  function automatic desc_t plain(bit store, int sew, bit [2:0] lmul, int vl, bit [31:0] rs1);
    desc_t d;
    d.form = F_UNIT;
    d.store = store;
    d.ordered = 1'b0;
    d.sew = sew;
    d.eew = sew;
    d.lmul = lmul;
    d.idx_eew = 1;
    d.nf = 1;
    d.vm = 1'b1;
    d.whole_n = 1;
    d.vl = vl;
    d.vstart = 0;
    d.rs1 = rs1;
    d.rs2 = 32'd0;
    d.vd = 8;
    d.vs2 = 0;
    return d;
  endfunction

  task automatic run_tags_in_flight();
    desc_t d;
    // 32 word requests with slow responses fill all 16 tags
    for (int st = 0; st < 2; st++) begin
      bus_knobs(100, 60, 60, 0, 0);
      want_inflight = TAGS;
      d = plain(st[0], 4, `TRI_VLMUL_8, 32, WINDOW_BASE + 32'h0400);
      scramble_regs();
      run_instr(d, $sformatf("tags_in_flight_%s", st ? "st" : "ld"));
      $display("tags_in_flight_%s: %0d requests in flight at most", st ? "st" : "ld", max_inflight);
      want_inflight = 0;
    end
    // Out-of-order responses: short latency on far banks, long on near ones
    bus_knobs(100, 40, 4, 0, 0);
    d = plain(1'b0, 1, `TRI_VLMUL_8, 128, WINDOW_BASE + 32'h1002);
    scramble_regs();
    run_instr(d, "reorder_ld_sew8_packed");
    random_knobs();
  endtask

  task automatic run_vstart_and_tail();
    desc_t d;
    bus_knobs(70, 6, 10, 3, 3);
    d = plain(1'b0, 2, `TRI_VLMUL_2, 11, WINDOW_BASE + 32'h2000);
    d.vstart = 5;
    scramble_regs();
    run_instr(d, "vstart_ld_sew16");
    d = plain(1'b1, 2, `TRI_VLMUL_2, 11, WINDOW_BASE + 32'h2100);
    d.vstart = 10;
    scramble_regs();
    run_instr(d, "vstart_st_last_element");
    d = plain(1'b0, 4, `TRI_VLMUL_4, 7, WINDOW_BASE + 32'h2200);
    d.vstart = 7;
    scramble_regs();
    run_instr(d, "vstart_equal_vl_ld");
    d = plain(1'b1, 1, `TRI_VLMUL_1, 0, WINDOW_BASE + 32'h2300);
    scramble_regs();
    run_instr(d, "vl_zero_st");
    d = plain(1'b0, 1, `TRI_VLMUL_F4, 3, WINDOW_BASE + 32'h2403);
    scramble_regs();
    run_instr(d, "tail_ld_sew8_mf4");
    d = plain(1'b0, 1, `TRI_VLMUL_1, 16, WINDOW_BASE + 32'h2501);
    d.vm = 1'b0;
    rf[0][0] = 32'h0000_5a5a;
    scramble_regs();
    rf[0][0] = 32'h0000_a5a5;
    run_instr(d, "mask_alternate_ld_sew8");
    d.store = 1'b1;
    run_instr(d, "mask_alternate_st_sew8");
    d = plain(1'b1, 4, `TRI_VLMUL_1, 4, WINDOW_BASE + 32'h2600);
    d.vm = 1'b0;
    rf[0] = '{32'd0, 32'd0, 32'd0, 32'd0};
    run_instr(d, "mask_all_off_st");
  endtask

  task automatic run_faults();
    desc_t d;
    bus_knobs(70, 6, 10, 2, 2);

    // Misaligned base, stride and index
    d = plain(1'b0, 4, `TRI_VLMUL_1, 4, WINDOW_BASE + 32'h3002);
    scramble_regs();
    run_instr(d, "misaligned_base_ld");
    d = plain(1'b1, 2, `TRI_VLMUL_1, 8, WINDOW_BASE + 32'h3101);
    d.vstart = 3;
    run_instr(d, "misaligned_base_st_vstart");
    d = plain(1'b1, 4, `TRI_VLMUL_2, 8, WINDOW_BASE + 32'h3200);
    d.form = F_STRIDED;
    d.rs2 = 32'd6;
    run_instr(d, "misaligned_stride_st");
    d = plain(1'b0, 2, `TRI_VLMUL_1, 8, WINDOW_BASE + 32'h3300);
    d.form = F_INDEXED;
    d.idx_eew = 1;
    d.vs2 = 2;
    for (int e = 0; e < 16; e++) set_index(d, e, 32'(2 * e));
    set_index(d, 5, 32'd11);
    run_instr(d, "misaligned_index_ld");

    // Outside the scratchpad: into the register block, below and above the window
    d = plain(1'b1, 4, `TRI_VLMUL_2, 8, WINDOW_BASE + SPM_BYTES - 12);
    run_instr(d, "spm_end_st");
    d = plain(1'b0, 1, `TRI_VLMUL_1, 16, WINDOW_BASE + SPM_BYTES - 5);
    run_instr(d, "spm_end_ld_sew8");
    d = plain(1'b0, 4, `TRI_VLMUL_1, 4, WINDOW_BASE + 32'h40);
    d.form = F_STRIDED;
    d.rs2 = -32'h20;
    run_instr(d, "below_window_negative_stride_ld");
    d = plain(1'b1, 4, `TRI_VLMUL_1, 4, WINDOW_BASE - 16);
    run_instr(d, "below_window_st");
    d = plain(1'b0, 2, `TRI_VLMUL_1, 8, WINDOW_BASE + 32'h7_ff00);
    d.form = F_INDEXED;
    d.idx_eew = 4;
    d.vs2 = 2;
    for (int e = 0; e < 8; e++) set_index(d, e, 32'(2 * e));
    set_index(d, 6, 32'h0010_0000);
    run_instr(d, "outside_window_index_ld");

    // A wrapping stride comes back into the scratchpad at its last element
    d = plain(1'b0, 4, `TRI_VLMUL_2, 5, WINDOW_BASE + 32'h500);
    d.form = F_STRIDED;
    d.rs2 = 32'h4000_0000;
    run_instr(d, "wrapping_stride_ld");
    d.store = 1'b1;
    d.rs2 = 32'hc000_0000;
    run_instr(d, "wrapping_negative_stride_st");
    d = plain(1'b1, 4, `TRI_VLMUL_1, 3, WINDOW_BASE + 32'h600);
    d.form = F_STRIDED;
    d.rs2 = 32'h8000_0000;
    run_instr(d, "wrapping_half_stride_st");

    // PMP hole inside a range whose ends pass
    pmp_user_window();
    pmp_cfg[8*0+:8] = 8'b0001_0000;
    pmp_addr[32*0+:32] = (WINDOW_BASE + 32'h4020) >> 2;
    d = plain(1'b0, 4, `TRI_VLMUL_4, 16, WINDOW_BASE + 32'h4000);
    scramble_regs();
    run_instr(d, "pmp_hole_ld");
    d.store = 1'b1;
    run_instr(d, "pmp_hole_st");
    d = plain(1'b1, 2, `TRI_VLMUL_2, 16, WINDOW_BASE + 32'h4000);
    d.form = F_STRIDED;
    d.rs2 = 32'h4;
    d.nf = 2;
    run_instr(d, "pmp_hole_segment_st");
    d.form = F_UNIT;
    d.nf = 3;
    d.rs1 = WINDOW_BASE + 32'h4018;
    d.store = 1'b0;
    run_instr(d, "pmp_hole_segment_field_ld");

    // Read-only entry above the grant: loads pass, stores fault
    pmp_cfg[8*0+:8] = 8'b0001_1001;
    pmp_addr[32*0+:32] = napot(WINDOW_BASE + 32'h4000, 64);
    d = plain(1'b0, 4, `TRI_VLMUL_8, 32, WINDOW_BASE + 32'h3fc0);
    run_instr(d, "pmp_read_only_ld");
    d.store = 1'b1;
    run_instr(d, "pmp_read_only_st");

    // vstart resume after the handler opens the hole
    pmp_cfg[8*0+:8] = 8'b0001_0000;
    pmp_addr[32*0+:32] = (WINDOW_BASE + 32'h4020) >> 2;
    d = plain(1'b1, 1, `TRI_VLMUL_2, 32, WINDOW_BASE + 32'h4010);
    scramble_regs();
    run_instr(d, "resume_fault_st");
    pmp_cfg[8*0+:8] = 8'b0001_0011;
    d.vstart = exp_vstart;
    run_instr(d, "resume_from_vstart_st");

    // U mode without any matching entry, and TOR entries
    pmp_clear(1'b0);
    pmp_cfg[8*1+:8] = 8'b0000_1011;
    pmp_addr[32*0+:32] = (WINDOW_BASE + 32'h5000) >> 2;
    pmp_addr[32*1+:32] = (WINDOW_BASE + 32'h5040) >> 2;
    d = plain(1'b0, 4, `TRI_VLMUL_4, 16, WINDOW_BASE + 32'h5000);
    run_instr(d, "pmp_tor_inside_ld");
    d.rs1 = WINDOW_BASE + 32'h5010;
    run_instr(d, "pmp_tor_past_end_ld");
    d.rs1 = WINDOW_BASE + 32'h4ff8;
    d.store = 1'b1;
    run_instr(d, "pmp_unmatched_user_st");

    // M mode: a locked entry denies, an unlocked one does not
    pmp_clear(1'b1);
    pmp_cfg[8*2+:8] = 8'b1001_1001;
    pmp_addr[32*2+:32] = napot(WINDOW_BASE + 32'h6000, 32);
    pmp_cfg[8*3+:8] = 8'b0001_1000;
    pmp_addr[32*3+:32] = napot(WINDOW_BASE + 32'h6080, 32);
    d = plain(1'b1, 4, `TRI_VLMUL_8, 32, WINDOW_BASE + 32'h5ff0);
    run_instr(d, "pmp_machine_locked_st");
    d.store = 1'b0;
    run_instr(d, "pmp_machine_locked_read_ld");
    d = plain(1'b1, 4, `TRI_VLMUL_8, 32, WINDOW_BASE + 32'h6070);
    run_instr(d, "pmp_machine_unlocked_st");
    pmp_clear(1'b1);

    // Fault-only-first: trap at element 0, trim past it, trim at vstart
    d = plain(1'b0, 4, `TRI_VLMUL_2, 8, WINDOW_BASE + SPM_BYTES - 16);
    d.form = F_FOF;
    run_instr(d, "fof_trim");
    d.rs1 = WINDOW_BASE + SPM_BYTES;
    run_instr(d, "fof_trap_element0");
    d.rs1 = WINDOW_BASE + SPM_BYTES - 16;
    d.vstart = 4;
    run_instr(d, "fof_trim_at_vstart");
    d.vstart = 0;
    d.vm = 1'b0;
    d.rs1 = WINDOW_BASE + SPM_BYTES - 4;
    rf[0] = '{32'hfe, 32'd0, 32'd0, 32'd0};
    run_instr(d, "fof_masked_element0_trim");
    d = plain(1'b0, 2, `TRI_VLMUL_1, 8, WINDOW_BASE + SPM_BYTES - 12);
    d.form = F_FOF;
    d.nf = 2;
    d.vd = 10;
    run_instr(d, "fof_segment_trim");
  endtask

  task automatic run_buserr();
    desc_t d;
    bus_knobs(70, 8, 12, 2, 2);
    err_words.delete();
    err_words.push_back(32'h7000 >> 2);
    err_words.push_back((32'h7000 >> 2) + 5);
    err_words.push_back((32'h7000 >> 2) + 6);
    err_words.push_back((32'h7000 >> 2) + 40);
    load_phys();
    d = plain(1'b0, 4, `TRI_VLMUL_8, 32, WINDOW_BASE + 32'h7000);
    scramble_regs();
    run_instr(d, "buserr_ld");
    d = plain(1'b0, 1, `TRI_VLMUL_2, 32, WINDOW_BASE + 32'h7010);
    run_instr(d, "buserr_ld_packed");
    d = plain(1'b1, 4, `TRI_VLMUL_8, 32, WINDOW_BASE + 32'h7000);
    run_instr(d, "buserr_st");
    d = plain(1'b0, 4, `TRI_VLMUL_1, 4, WINDOW_BASE + 32'h7000);
    d.form = F_STRIDED;
    d.rs2 = 32'd20;
    run_instr(d, "buserr_strided_ld");
    err_words.delete();
    load_phys();
  endtask

  task automatic run_regions();
    desc_t d;
    bus_knobs(70, 6, 10, 2, 2);
    // Region 0 with a 64-byte pitch over blocks 0x80..0x90, region 1 with 1 KiB from 0x90
    set_region(0, 1'b1, 6, 12'h080, 12'h090);
    set_region(1, 1'b1, 10, 12'h090, 12'h0a0);
    set_region(2, 1'b1, 5, 12'h0c8, 12'hfff);
    set_region(3, 1'b1, 14, 12'h0c0, 12'h0c8);
    load_phys();
    d = plain(1'b0, 4, `TRI_VLMUL_8, 32, WINDOW_BASE + 32'h47c0);
    scramble_regs();
    run_instr(d, "region_boundary_ld");
    d.store = 1'b1;
    run_instr(d, "region_boundary_st");
    d = plain(1'b1, 2, `TRI_VLMUL_2, 16, WINDOW_BASE + 32'h4780);
    d.form = F_STRIDED;
    d.rs2 = 32'd64;
    run_instr(d, "region_column_st");
    d.store = 1'b0;
    run_instr(d, "region_column_ld");
    d = plain(1'b0, 4, `TRI_VLMUL_4, 16, WINDOW_BASE + 32'h6000);
    d.form = F_STRIDED;
    d.rs2 = 32'd16384;
    run_instr(d, "region_k14_ld");
    d = plain(1'b1, 4, `TRI_VLMUL_8, 32, WINDOW_BASE + SPM_BYTES - 128);
    run_instr(d, "last_block_outside_regions_st");
    regions_off();
  endtask

  task automatic run_probe();
    desc_t d;
    int answered;
    // Slow responses keep the access in progress while probes arrive
    bus_knobs(30, 30, 40, 1, 1);
    answered = probes_answered;
    for (int i = 0; i < 12; i++) begin
      d.form = F_INDEXED;
      d.store = i % 3 != 0;
      d.ordered = i[0];
      d.sew = EEWS[i % 3];
      d.eew = d.sew;
      d.idx_eew = EEWS[(i / 3) % 3];
      d.lmul = `TRI_VLMUL_2;
      d.nf = i % 4 == 3 ? 2 : 1;
      d.vm = i % 2 == 0;
      d.whole_n = 1;
      d.rs2 = 32'd0;
      if (!lmul_legal(d.sew, d.lmul) || !shape_legal(d)) d.lmul = `TRI_VLMUL_4;
      if (!place_regs(d)) continue;
      scramble_regs();
      complete_desc(d, 0, SPM_BYTES);
      // Indices in a small window so that probe words often hit masked and tail elements
      for (int e = 0; e < index_regs(d) * VLENB / d.idx_eew; e++) set_index(d, e, 32'((rnd() % 96) & ~(d.eew - 1)));
      d.rs1 = WINDOW_BASE + 32'h9000;
      run_instr(d, $sformatf("probe_%0d_%s", i, d.store ? "st" : "ld"));
    end
    $display("probe: %0d probes answered, %0d hits", probes_answered - answered, probes_hit);
    if (probes_answered - answered < 20) begin
      $display("CASE probe_count: FAIL only %0d probes were answered", probes_answered - answered);
      failed++;
    end else passed++;
  endtask

  task automatic run_one_bank();
    desc_t d;
    // Indexed store with every element in one bank, then loads of the same words
    bus_knobs(50, 10, 10, 1, 1);
    d = plain(1'b1, 4, `TRI_VLMUL_4, 16, WINDOW_BASE + 32'ha000);
    d.form = F_INDEXED;
    d.idx_eew = 2;
    d.vs2 = 2;
    d.vd = 4;
    for (int e = 0; e < 16; e++) set_index(d, e, 32'(128 * (e % 5)));
    scramble_regs();
    run_instr(d, "one_bank_indexed_st_repeats");
    d.store = 1'b0;
    d.vd = 12;
    run_instr(d, "one_bank_indexed_ld");
    d = plain(1'b1, 1, `TRI_VLMUL_1, 16, WINDOW_BASE + 32'ha003);
    d.form = F_STRIDED;
    d.rs2 = 32'd0;
    run_instr(d, "zero_stride_st_last_wins");
  endtask

  task automatic run_random(int count);
    desc_t d;
    for (int i = 0; i < count; i++) begin
      int form;
      int region_case;
      form = rnd_range(0, 9);
      if (form > F_FOF) form = chance(50) ? F_UNIT : F_INDEXED;
      if (!make_desc(d, form, form == F_FOF ? 1'b0 : chance(50))) continue;
      if (i % 25 == 0) random_knobs();
      scramble_regs();
      complete_desc(d, 0, SPM_BYTES);

      // Occasional faults and error words
      case (rnd_range(0, 11))
        0: if (d.eew > 1 && d.form != F_WHOLE) d.rs1 += 1;
        1: begin
          pmp_user_window();
          pmp_cfg[8*0+:8] = 8'b0001_0000;
          pmp_addr[32*0+:32] = (d.rs1 + 32'(rnd_range(0, 64))) >> 2;
        end
        2: begin
          err_words.delete();
          for (int j = 0; j < 4; j++) err_words.push_back(32'(((d.rs1 - WINDOW_BASE) >> 2) + rnd_range(0, 24)));
          load_phys();
        end
        3: if (d.form == F_STRIDED) d.rs2 = d.rs2 ^ 32'h8000_0000;
        default: ;
      endcase
      region_case = rnd_range(0, 30);
      if (region_case == 0) begin
        set_region(0, 1'b1, rnd_range(4, 14), rnd_range(0, 64), rnd_range(0, 200));
        set_region(1, chance(50), rnd_range(3, 15), rnd_range(0, 4095), rnd_range(0, 4095));
        load_phys();
      end
      drain_cycles = (err_words.size() == 0 && chance(30)) ? 0 : 12;
      run_instr(d, $sformatf("random_%0d", i));
      drain_cycles = 12;
      if (pmp_machine == 1'b0) pmp_clear(1'b1);
      if (err_words.size() != 0) begin
        err_words.delete();
        load_phys();
      end
    end
  endtask

  // MAIN SEQUENCE
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("random_count=%d", random_count)) random_count = 300;
    rng_state = 32'h9e37_79b9 ^ 32'(seed * 32'h85eb_ca6b);
    if (rng_state == 0) rng_state = 1;
    rst_n = 1'b0;
    s_req_valid = 1'b0;
    s_req_instr = '0;
    s_req_rs1 = '0;
    s_req_rs2 = '0;
    s_req_vtype = '0;
    s_req_vl = '0;
    s_req_vstart = '0;
    region_cfg = '0;
    pmp_clear(1'b1);
    for (int b = 0; b < `TRI_NUM_BANKS; b++) bank_last[b] = 0;
    for (int w = 0; w < SPM_WORDS; w++) ref_mem[w] = rnd();
    for (int r = 0; r < NREGS; r++) for (int j = 0; j < 4; j++) rf[r][j] = rnd();
    load_phys();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    run_vstart_and_tail();
    run_tags_in_flight();
    run_faults();
    run_buserr();
    run_regions();
    run_probe();
    run_one_bank();
    run_mask_and_whole();
    run_forms_sweep();
    run_segments();
    run_random(random_count);

    $display("vlsu: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end
