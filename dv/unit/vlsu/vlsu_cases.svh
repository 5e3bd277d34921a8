  // CASE GENERATION
  // Included by tb_vlsu. Every generated instruction is legal for Zve32x with VLEN 128.

  localparam int EEWS[3] = '{1, 2, 4};
  localparam bit [2:0] LMULS[7] = '{
      `TRI_VLMUL_F8,
      `TRI_VLMUL_F4,
      `TRI_VLMUL_F2,
      `TRI_VLMUL_1,
      `TRI_VLMUL_2,
      `TRI_VLMUL_4,
      (`TRI_VLMUL_8)
  };

  int random_count = 300;
  int index_span = 256;
  int seed = 1;

  // LMUL legal at this SEW (SEW <= LMUL x 32)
  function automatic bit lmul_legal(int sew, bit [2:0] lmul);
    return 8 * sew * 8 <= lmul_eighths(lmul) * 32;
  endfunction

  function automatic int vlmax(instruction_t d);
    return lmul_eighths(d.lmul) * VLENB / (8 * d.sew);
  endfunction

  // EMUL of data and index legal, and the fields fit in eight registers
  function automatic bit shape_legal(instruction_t d);
    int emul_eighths;
    emul_eighths = d.eew * lmul_eighths(d.lmul) / d.sew;
    if (d.eew * lmul_eighths(d.lmul) < d.sew) return 1'b0;
    if (emul_eighths > 64) return 1'b0;
    if (field_regs(d) * d.nf > 8) return 1'b0;
    if (d.form == F_INDEXED) begin
      if (d.index_eew * lmul_eighths(d.lmul) < d.sew) return 1'b0;
      if (d.index_eew * lmul_eighths(d.lmul) / d.sew > 64) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Place the data and index groups, aligned and apart, away from v0 when masked
  function automatic bit place_regs(ref instruction_t d);
    int span;
    int align;
    int index_group;
    align = (d.form == F_WHOLE) ? d.whole_n : field_regs(d);
    span = (d.form == F_WHOLE) ? d.whole_n : (d.form == F_MASK ? 1 : field_regs(d) * d.nf);
    index_group = index_regs(d);
    for (int tries = 0; tries < 200; tries++) begin
      int vd;
      int vs2;
      vd = random_range(0, NREGS - span);
      vd = vd - vd % align;
      if (!d.vm && vd == 0) continue;
      if (vd + span > NREGS) continue;
      d.vd = vd;
      if (d.form != F_INDEXED) return 1'b1;
      vs2 = random_range(0, NREGS - index_group);
      vs2 = vs2 - vs2 % index_group;
      if (!d.vm && vs2 == 0) continue;
      if (vs2 < vd + span && vd < vs2 + index_group) continue;
      d.vs2 = vs2;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void set_rf_byte(int r, int b, bit [7:0] v);
    rf[r][b/4][8*(b%4)+:8] = v;
  endfunction

  function automatic void set_index(instruction_t d, int e, bit [31:0] v);
    for (int b = 0; b < d.index_eew; b++) begin
      int pos;
      pos = e * d.index_eew + b;
      set_rf_byte(d.vs2 + pos / VLENB, pos % VLENB, v[8*b+:8]);
    end
  endfunction

  function automatic bit [31:0] index_max(instruction_t d);
    if (d.index_eew == 1) return 32'hff;
    if (d.index_eew == 2) return 32'hffff;
    return SPM_BYTES - 1;
  endfunction

  // Byte offsets of the lowest and the highest element field from rs1
  function automatic void footprint(instruction_t d, output longint lo, output longint hi);
    longint n;
    n = evl_of(d) > 0 ? evl_of(d) : 1;
    case (d.form)
      F_STRIDED: begin
        longint s;
        s  = longint'(signed'(d.rs2));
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
  function automatic void place_base(ref instruction_t d, input int lo_off, input int hi_off);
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
    last  = hi_off - 1 - hi;
    if (last < first) last = first;
    off = first + longint'(random_word()) % (last - first + 1);
    off = off - off % d.eew;
    if (off < first) off += d.eew;
    d.rs1 = WINDOW_BASE + 32'(off);
  endfunction

  // Random vl, vstart, mask and index values for a shaped descriptor
  function automatic void fill_random(ref instruction_t d, input int span);
    int vl_max;
    vl_max = vlmax(d);
    case (random_range(
        0, 5
    ))
      0: d.vl = vl_max;
      1: d.vl = random_range(0, vl_max);
      2: d.vl = vl_max > 1 ? vl_max - 1 : vl_max;
      default: d.vl = random_range(1, vl_max);
    endcase
    d.vstart = 0;
    if (chance(25)) d.vstart = random_range(0, evl_of(d) > 0 ? evl_of(d) - 1 : 0);
    if (chance(3)) d.vstart = random_range(0, 127);
    for (int j = 0; j < 4; j++) begin
      case (random_range(
          0, 3
      ))
        0: rf[0][j] = 32'hffff_ffff;
        1: rf[0][j] = random_word() & random_word();
        default: rf[0][j] = random_word();
      endcase
    end
    if (d.form == F_INDEXED) begin
      int elements;
      elements = index_regs(d) * VLENB / d.index_eew;
      for (int e = 0; e < elements; e++) begin
        bit [31:0] v;
        v = random_word() % span;
        v = v - v % d.eew;
        set_index(d, e, v);
      end
    end
  endfunction

  // A random legal descriptor of the given form
  function automatic bit make_desc(ref instruction_t d, input int form, input bit store);
    for (int tries = 0; tries < 100; tries++) begin
      d.form = form;
      d.store = store;
      d.ordered = chance(50);
      d.sew = EEWS[random_range(0, 2)];
      d.lmul = LMULS[random_range(0, 6)];
      if (!lmul_legal(d.sew, d.lmul)) continue;
      d.eew = EEWS[random_range(0, 2)];
      d.index_eew = EEWS[random_range(0, 2)];
      d.nf = chance(30) ? random_range(2, 8) : 1;
      d.vm = chance(40);
      d.whole_n = 1 << random_range(0, 3);
      d.rs2 = 32'd0;
      if (form == F_INDEXED) d.eew = d.sew;
      if (form == F_MASK) begin
        d.eew = 1;
        d.nf  = 1;
        d.vm  = 1'b1;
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
  function automatic void pick_stride(ref instruction_t d);
    int unit;
    unit = d.eew;
    case (random_range(
        0, 5
    ))
      0: d.rs2 = 32'd0;
      1: d.rs2 = 32'(unit * random_range(1, 8));
      2: d.rs2 = -32'(unit * random_range(1, 8));
      3: d.rs2 = 32'(d.nf * d.eew);
      4: d.rs2 = 32'(128 * random_range(1, 32));
      default: d.rs2 = -32'(4 * unit * random_range(1, 512));
    endcase
  endfunction

  // Complete a descriptor with operands that stay inside the scratchpad
  function automatic void complete_desc(ref instruction_t d, input int lo_off, input int hi_off);
    int span;
    if (d.form == F_STRIDED) pick_stride(d);
    span = int'(index_max(d)) + 1;
    if (d.index_eew == 4) span = chance(50) ? 4096 : (hi_off - lo_off) / 2;
    if (chance(10)) span = 64;
    index_span = span;
    fill_random(d, span);
    place_base(d, lo_off, hi_off);
  endfunction

  // Fresh contents for the data registers outside the groups an instruction reads
  task automatic scramble_regs();
    for (int r = 1; r < NREGS; r++) for (int j = 0; j < 4; j++) rf[r][j] = random_word();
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
    ready_percent  = ready;
    lat_local_max  = lat_local;
    lat_remote_max = lat_remote;
    rd_delay_max   = rd_delay;
    wr_delay_max   = wr_delay;
  endtask

  task automatic random_knobs();
    case (random_range(
        0, 5
    ))
      0: bus_knobs(100, 0, 0, 0, 0);
      1:
      bus_knobs(random_range(20, 90), random_range(0, 20), random_range(0, 30), random_range(0, 4),
                random_range(0, 4));
      2:
      bus_knobs(random_range(60, 100), random_range(10, 60), random_range(10, 60), 0, random_range(
                0, 8));
      3:
      bus_knobs(random_range(50, 100), random_range(0, 6), random_range(0, 10), random_range(0, 20),
                random_range(0, 20));
      4: bus_knobs(random_range(5, 20), random_range(0, 3), random_range(0, 3), 0, 0);
      default: bus_knobs(70, 6, 10, 3, 3);
    endcase
  endtask

  // Name of a directed case from its shape
  function automatic string shape_name(string prefix, instruction_t d);
    return $sformatf(
        "%s_%s_sew%0d_lmul%0d_e%0d",
        prefix,
        d.store ? "st" : "ld",
        8 * d.sew,
        lmul_eighths(
            d.lmul
        ),
        8 * d.eew
    );
  endfunction

  // DIRECTED CASES
  task automatic run_forms_sweep();
    instruction_t d;
    // Unit-stride, strided and fault-only-first over every SEW, LMUL and EEW
    foreach (EEWS[sew_index])
      foreach (LMULS[lmul_index])
        foreach (EEWS[eew_index]) begin
          for (int form = 0; form <= F_FOF; form++) begin
            if (form == F_INDEXED || form == F_MASK || form == F_WHOLE) continue;
            for (int is_store = 0; is_store < 2; is_store++) begin
              if (form == F_FOF && is_store == 1) continue;
              d.form = form;
              d.store = is_store[0];
              d.sew = EEWS[sew_index];
              d.lmul = LMULS[lmul_index];
              d.eew = EEWS[eew_index];
              d.nf = 1;
              d.vm = chance(50);
              d.ordered = 1'b0;
              d.index_eew = 1;
              d.whole_n = 1;
              d.rs2 = 32'd0;
              if (!lmul_legal(d.sew, d.lmul) || !shape_legal(d)) continue;
              if (!place_regs(d)) continue;
              scramble_regs();
              complete_desc(d, 0, SPM_BYTES);
              run_instr(d, shape_name(
                        form == F_UNIT ? "unit" : form == F_STRIDED ? "strided" : "fof", d));
            end
          end
        end

    // Indexed, ordered and unordered, with every index width
    foreach (EEWS[sew_index])
      foreach (LMULS[lmul_index])
        foreach (EEWS[index_eew_index]) begin
          for (int is_store = 0; is_store < 2; is_store++) begin
            for (int order = 0; order < 2; order++) begin
              d.form = F_INDEXED;
              d.store = is_store[0];
              d.ordered = order[0];
              d.sew = EEWS[sew_index];
              d.eew = EEWS[sew_index];
              d.lmul = LMULS[lmul_index];
              d.index_eew = EEWS[index_eew_index];
              d.nf = 1;
              d.vm = chance(50);
              d.whole_n = 1;
              d.rs2 = 32'd0;
              if (!lmul_legal(d.sew, d.lmul) || !shape_legal(d)) continue;
              if (!place_regs(d)) continue;
              scramble_regs();
              complete_desc(d, 0, SPM_BYTES);
              run_instr(d, $sformatf(
                        "%s_ei%0d", shape_name(order ? "ordered" : "unordered", d), 8 * d.index_eew
                        ));
            end
          end
        end
  endtask

  task automatic run_segments();
    instruction_t d;
    // Two to eight fields in unit-stride, strided and indexed forms
    for (int nf = 2; nf <= 8; nf++) begin
      foreach (EEWS[eew_index]) begin
        for (int form = 0; form < 3; form++) begin
          for (int is_store = 0; is_store < 2; is_store++) begin
            bit ok;
            ok = 1'b0;
            for (int tries = 0; tries < 50 && !ok; tries++) begin
              d.form = form;
              d.store = is_store[0];
              d.ordered = chance(50);
              d.sew = EEWS[random_range(0, 2)];
              d.eew = form == F_INDEXED ? d.sew : EEWS[eew_index];
              d.index_eew = form == F_INDEXED ? EEWS[eew_index] : 1;
              d.lmul = LMULS[random_range(0, 6)];
              d.nf = nf;
              d.vm = chance(50);
              d.whole_n = 1;
              d.rs2 = 32'd0;
              ok = lmul_legal(d.sew, d.lmul) && shape_legal(d) && place_regs(d);
            end
            if (!ok) continue;
            scramble_regs();
            complete_desc(d, 0, SPM_BYTES);
            run_instr(d, $sformatf(
                      "seg%0d_%s_%s_e%0d",
                      nf,
                      form == F_UNIT ? "unit" : form == F_STRIDED ? "strided" : "indexed",
                      is_store ? "st" : "ld",
                      8 * EEWS[eew_index]
                      ));
          end
        end
      end
    end
  endtask

  task automatic run_mask_and_whole();
    instruction_t d;
    for (int is_store = 0; is_store < 2; is_store++) begin
      foreach (EEWS[sew_index])
      foreach (LMULS[lmul_index]) begin
        if (!lmul_legal(EEWS[sew_index], LMULS[lmul_index])) continue;
        d.form = F_MASK;
        d.store = is_store[0];
        d.sew = EEWS[sew_index];
        d.lmul = LMULS[lmul_index];
        d.eew = 1;
        d.nf = 1;
        d.vm = 1'b1;
        d.whole_n = 1;
        d.index_eew = 1;
        d.rs2 = 32'd0;
        void'(place_regs(d));
        scramble_regs();
        complete_desc(d, 0, SPM_BYTES);
        run_instr(d, $sformatf(
                  "mask_%s_sew%0d_lmul%0d", is_store ? "st" : "ld", 8 * d.sew, lmul_eighths(d.lmul)
                  ));
      end
      for (int n = 1; n <= 8; n = n * 2) begin
        foreach (EEWS[eew_index]) begin
          if (is_store == 1 && eew_index != 0) continue;
          d.form = F_WHOLE;
          d.store = is_store[0];
          d.sew = EEWS[random_range(0, 2)];
          d.lmul = `TRI_VLMUL_1;
          d.eew = EEWS[eew_index];
          d.nf = 1;
          d.vm = 1'b1;
          d.whole_n = n;
          d.index_eew = 1;
          d.rs2 = 32'd0;
          void'(place_regs(d));
          scramble_regs();
          complete_desc(d, 0, SPM_BYTES);
          run_instr(d, $sformatf("whole%0d_%s_e%0d", n, is_store ? "st" : "ld", 8 * d.eew));
        end
      end
    end
  endtask

  // Plain unit-stride shape used by several directed cases
  function automatic instruction_t plain(bit store, int sew, bit [2:0] lmul, int vl,
                                         bit [31:0] rs1);
    instruction_t d;
    d.form = F_UNIT;
    d.store = store;
    d.ordered = 1'b0;
    d.sew = sew;
    d.eew = sew;
    d.lmul = lmul;
    d.index_eew = 1;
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
    instruction_t d;
    // 32 word requests with slow responses fill all 16 tags
    for (int is_store = 0; is_store < 2; is_store++) begin
      bus_knobs(100, 10, 10, 0, 0);
      lat_min = 40;
      want_inflight = TAGS;
      d = plain(is_store[0], 4, `TRI_VLMUL_8, 32, WINDOW_BASE + 32'h0400);
      scramble_regs();
      run_instr(d, $sformatf("tags_in_flight_%s", is_store ? "st" : "ld"));
      $display("tags_in_flight_%s: %0d requests in flight at most", is_store ? "st" : "ld",
               max_inflight);
      want_inflight = 0;
      lat_min = 0;
    end
    // Out-of-order responses: short latency on far banks, long on near ones
    bus_knobs(100, 40, 4, 0, 0);
    d = plain(1'b0, 1, `TRI_VLMUL_8, 128, WINDOW_BASE + 32'h1002);
    scramble_regs();
    run_instr(d, "reorder_ld_sew8_packed");
    random_knobs();
  endtask

  // One request per cycle with an always-ready crossbar, immediate grants and no mask
  task automatic run_rate();
    instruction_t d;
    bus_knobs(100, 0, 0, 0, 0);
    want_rate = 1'b1;
    for (int is_store = 0; is_store < 2; is_store++) begin
      d = plain(is_store[0], 4, `TRI_VLMUL_8, 32, WINDOW_BASE + 32'hb000);
      scramble_regs();
      run_instr(d, $sformatf("rate_unit_%s", is_store ? "st" : "ld"));
      d = plain(is_store[0], 1, `TRI_VLMUL_4, 64, WINDOW_BASE + 32'hb200);
      run_instr(d, $sformatf("rate_unit_sew8_%s", is_store ? "st" : "ld"));
      d = plain(is_store[0], 2, `TRI_VLMUL_4, 32, WINDOW_BASE + 32'hb400);
      d.form = F_STRIDED;
      d.rs2 = -32'd36;
      run_instr(d, $sformatf("rate_strided_%s", is_store ? "st" : "ld"));
      d = plain(is_store[0], 4, `TRI_VLMUL_2, 8, WINDOW_BASE + 32'hb800);
      d.form = F_STRIDED;
      d.rs2 = 32'd64;
      d.nf = 4;
      run_instr(d, $sformatf("rate_segment4_%s", is_store ? "st" : "ld"));
      d = plain(is_store[0], 4, `TRI_VLMUL_4, 16, WINDOW_BASE + 32'hc000);
      d.form = F_INDEXED;
      d.index_eew = 2;
      d.vs2 = 2;
      for (int e = 0; e < 16; e++) set_index(d, e, 32'(4 * ((e * 37) % 512)));
      run_instr(d, $sformatf("rate_indexed_%s", is_store ? "st" : "ld"));
    end
    want_rate = 1'b0;
    random_knobs();
  endtask

  // Range and clean of checked accesses on their stated cycles, and a checked access that the
  // PMP denies by now, as after a pmpcfg write that retired behind it
  task automatic run_checked();
    instruction_t d;
    bus_knobs(100, 0, 0, 0, 0);
    checked_mode = 2;
    d = plain(1'b0, 4, `TRI_VLMUL_4, 16, WINDOW_BASE + 32'h6f00);
    scramble_regs();
    run_instr(d, "checked_clean_ld");
    d = plain(1'b1, 4, `TRI_VLMUL_4, 16, WINDOW_BASE + 32'h7020);
    run_instr(d, "checked_clean_st");
    pmp_user_window();
    pmp_cfg[8*0+:8] = 8'b0001_1000;
    pmp_addr[32*0+:32] = napot(WINDOW_BASE + 32'h7000, 32);
    model_checked = 1'b1;
    d = plain(1'b1, 4, `TRI_VLMUL_4, 16, WINDOW_BASE + 32'h6ff0);
    run_instr(d, "checked_pmp_denied_now_st");
    d = plain(1'b0, 2, `TRI_VLMUL_2, 16, WINDOW_BASE + 32'h7000);
    run_instr(d, "checked_pmp_denied_now_ld");
    model_checked = 1'b0;
    // the same access unchecked stops at its first denied element
    checked_mode = 0;
    d = plain(1'b1, 4, `TRI_VLMUL_4, 16, WINDOW_BASE + 32'h6ff0);
    run_instr(d, "unchecked_pmp_denied_st");
    checked_mode = 1;
    pmp_clear(1'b1);
    random_knobs();
  endtask

  task automatic run_vstart_and_tail();
    instruction_t d;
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

  // Masked accesses without a body element behind one with a body, every read granted ten
  // cycles after it is presented. A v0 read, if the unit makes one, must end before done.
  task automatic run_late_mask_reads();
    instruction_t d;
    bus_knobs(100, 0, 0, 10, 0);
    rd_delay_min = 10;
    scramble_regs();
    d = plain(1'b0, 4, `TRI_VLMUL_1, 4, WINDOW_BASE + 32'h2800);
    d.vm = 1'b0;
    rf[0][0] = 32'h0000_000b;
    run_instr(d, "late_mask_read_body_ld");
    d.vstart = 8;
    checked_mode = 0;
    run_instr(d, "late_mask_read_vstart_past_vl_ld");
    checked_mode = 2;
    run_instr(d, "late_mask_read_vstart_past_vl_checked_ld");
    d.form = F_INDEXED;
    d.store = 1'b1;
    d.vs2 = 2;
    d.vstart = 4;
    checked_mode = 0;
    run_instr(d, "late_mask_read_vstart_at_vl_indexed_st");
    checked_mode = 1;
    rd_delay_min = 0;
    random_knobs();
  endtask

  task automatic run_faults();
    instruction_t d;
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
    d.index_eew = 1;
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
    d.index_eew = 4;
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
    d.rs2   = 32'hc000_0000;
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
    d.vstart = expected_vstart;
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
    d.rs1   = WINDOW_BASE + 32'h4ff8;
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
    instruction_t d;
    bus_knobs(70, 8, 12, 2, 2);
    error_words.delete();
    error_words.push_back(32'h7000 >> 2);
    error_words.push_back((32'h7000 >> 2) + 5);
    error_words.push_back((32'h7000 >> 2) + 6);
    error_words.push_back((32'h7000 >> 2) + 40);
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
    error_words.delete();
    load_phys();
  endtask

  task automatic run_regions();
    instruction_t d;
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
    instruction_t d;
    int answered;
    // Slow responses keep the access in progress while probes arrive
    bus_knobs(30, 30, 40, 1, 1);
    answered = probes_answered;
    for (int i = 0; i < 12; i++) begin
      d.form = F_INDEXED;
      d.store = i % 3 != 0;
      d.ordered = i[0];
      d.sew = EEWS[i%3];
      d.eew = d.sew;
      d.index_eew = EEWS[(i/3)%3];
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
      for (int e = 0; e < index_regs(d) * VLENB / d.index_eew; e++)
      set_index(d, e, 32'((random_word() % 96) & ~(d.eew - 1)));
      d.rs1 = WINDOW_BASE + 32'h9000;
      run_instr(d, $sformatf("probe_%0d_%s", i, d.store ? "st" : "ld"));
    end
    $display("probe: %0d probes answered, %0d hits", probes_answered - answered, probes_hit);
    if (probes_answered - answered < 20) begin
      $display("CASE %sprobe_count: FAIL only %0d probes were answered", pass_prefix,
               probes_answered - answered);
      failed++;
    end else passed++;
  endtask

  // Register groups that legally share registers
  task automatic run_overlap();
    instruction_t d;
    bus_knobs(70, 6, 10, 3, 3);
    // Indexed load over its own index group (index EEW equals SEW)
    d = plain(1'b0, 4, `TRI_VLMUL_2, 8, WINDOW_BASE + 32'hd000);
    d.form = F_INDEXED;
    d.index_eew = 4;
    d.vd = 6;
    d.vs2 = 6;
    scramble_regs();
    for (int e = 0; e < 8; e++) set_index(d, e, 32'(4 * ((e * 11) % 64)));
    run_instr(d, "indexed_ld_over_own_index");
    // Indexed store whose data group is its index group
    d.store = 1'b1;
    for (int e = 0; e < 8; e++) set_index(d, e, 32'(4 * ((e * 13) % 64)));
    run_instr(d, "indexed_st_data_is_index");
    // Masked store of v0 itself
    d = plain(1'b1, 1, `TRI_VLMUL_1, 16, WINDOW_BASE + 32'hd100);
    d.vm = 1'b0;
    d.vd = 0;
    rf[0][0] = 32'h1234_5f6f;
    run_instr(d, "masked_st_of_v0");
    // Loads into v0
    d = plain(1'b0, 1, `TRI_VLMUL_1, 16, WINDOW_BASE + 32'hd200);
    d.form = F_MASK;
    d.vd = 0;
    d.vl = 100;
    run_instr(d, "vlm_into_v0");
    d = plain(1'b0, 4, `TRI_VLMUL_1, 4, WINDOW_BASE + 32'hd300);
    d.vd = 0;
    run_instr(d, "unmasked_ld_into_v0");
    // Misaligned whole-register load
    d = plain(1'b0, 4, `TRI_VLMUL_1, 4, WINDOW_BASE + 32'hd402);
    d.form = F_WHOLE;
    d.whole_n = 2;
    d.vd = 2;
    run_instr(d, "whole2_ld_misaligned");
    d.vstart = 5;
    d.rs1 = WINDOW_BASE + 32'h7_fff0;
    run_instr(d, "whole2_ld_vstart_past_spm_end");
  endtask

  // Index and base sums that wrap around the address space back into the scratchpad
  task automatic run_wrapping_indices();
    instruction_t d;
    bus_knobs(40, 20, 30, 1, 1);
    for (int is_store = 0; is_store < 2; is_store++) begin
      d = plain(is_store[0], 4, `TRI_VLMUL_2, 8, WINDOW_BASE + 32'h8000);
      d.form = F_INDEXED;
      d.index_eew = 4;
      d.vs2 = 2;
      scramble_regs();
      for (int e = 0; e < 8; e++) set_index(d, e, -32'(16 * (e + 1)));
      run_instr(d, $sformatf("index_negative_%s", is_store ? "st" : "ld"));
      d.rs1 = 32'hffff_ff00;
      for (int e = 0; e < 8; e++) set_index(d, e, WINDOW_BASE + 32'h100 + 32'(4 * e));
      run_instr(d, $sformatf("index_base_outside_wraps_in_%s", is_store ? "st" : "ld"));
      d.nf  = 2;
      d.vd  = 8;
      d.eew = 4;
      for (int e = 0; e < 8; e++) set_index(d, e, WINDOW_BASE + 32'h108 + 32'(8 * e));
      set_index(d, 3, 32'd0);
      run_instr(d, $sformatf("index_segment_wrap_fault_%s", is_store ? "st" : "ld"));
    end
    random_knobs();
  endtask

  task automatic run_one_bank();
    instruction_t d;
    // Indexed store with every element in one bank, then loads of the same words
    bus_knobs(50, 10, 10, 1, 1);
    d = plain(1'b1, 4, `TRI_VLMUL_4, 16, WINDOW_BASE + 32'ha000);
    d.form = F_INDEXED;
    d.index_eew = 2;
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

  // CHECKS AHEAD OF THE REQUESTS
  // Responses are held from acceptance, so at most 16 requests go out. The check report, clean,
  // fault or trim, must still come within CHECK_CYCLES of acceptance plus one cycle per step
  // and per index register read that holds no body element, and a fault past the sixteenth
  // element must stop the access at that element once the responses return.
  task automatic held_case(instruction_t d, string name);
    int bound;
    int failed_before;
    longint report;
    bus_knobs(100, 0, 0, 0, 0);
    checked_mode = 0;
    build_reference(d);
    bound = CHECK_CYCLES + step_count(d) + extra_index_reads(d);
    hold_responses = 1'b1;
    hold_started = 1'b0;
    hold_limit = bound + 40;
    failed_before = failed;
    run_instr(d, name);
    hold_responses = 1'b0;
    checked_mode = 1;
    report = checks_seen.size() != 0 ? checks_seen[0].cycle - accept_cycle : -1;
    if (checks_seen.size() != 1 || report > bound ||
        checks_seen[0].cycle > hold_release_cycle) begin
      $display("CASE %s%s_held: FAIL check report in cycle %0d, bound %0d, %s %0d", pass_prefix,
               name, report, bound, "responses held until", hold_release_cycle - accept_cycle);
      failed++;
    end else passed++;
    if (verbose || failed != failed_before)
      $display("%s: check report in cycle %0d of at most %0d, %0d steps", name, report, bound,
               step_count(d));
  endtask

  task automatic run_held_responses();
    instruction_t d;
    scramble_regs();
    // 32 elements in rows 0 to 31 of one bank
    d = plain(1'b1, 4, `TRI_VLMUL_8, 32, WINDOW_BASE + 32'h1_0000);
    d.form = F_INDEXED;
    d.index_eew = 4;
    d.vd = 16;
    d.vs2 = 8;
    for (int e = 0; e < 32; e++) set_index(d, e, 32'(128 * e));
    held_case(d, "held_indexed_one_bank_st");
    d.store = 1'b0;
    held_case(d, "held_indexed_one_bank_ld");
    // masked, narrow indices, vstart above 0
    d = plain(1'b0, 1, `TRI_VLMUL_4, 64, WINDOW_BASE + 32'h1_1000);
    d.form = F_INDEXED;
    d.index_eew = 1;
    d.vm = 1'b0;
    d.vstart = 3;
    d.vd = 8;
    d.vs2 = 12;
    rf[0] = '{32'hf7ff_dfbf, 32'hffef_ff7e, 32'd0, 32'd0};
    for (int e = 0; e < 64; e++) set_index(d, e, 32'((e * 29) % 256));
    held_case(d, "held_indexed_masked_vstart_ld");
    // body indices only in the last two of four index registers, and none at all
    d = plain(1'b0, 2, `TRI_VLMUL_4, 32, WINDOW_BASE + 32'h1_1800);
    d.form = F_INDEXED;
    d.index_eew = 2;
    d.vm = 1'b0;
    d.vstart = 16;
    d.vd = 8;
    d.vs2 = 24;
    rf[0] = '{32'hffff_ffff, 32'hffff_ffff, 32'd0, 32'd0};
    for (int e = 0; e < 32; e++) set_index(d, e, 32'(2 * ((e * 13) % 256)));
    held_case(d, "held_indexed_vstart_in_third_index_register_ld");
    d.store = 1'b1;
    d.vm = 1'b1;
    d.vl = 19;
    d.vstart = 79;
    held_case(d, "held_indexed_vstart_past_vl_st");
    // unit-stride and strided segment accesses left to the element checks
    d = plain(1'b1, 4, `TRI_VLMUL_8, 32, WINDOW_BASE + 32'h1_2000);
    held_case(d, "held_unit_st");
    d = plain(1'b0, 2, `TRI_VLMUL_2, 16, WINDOW_BASE + 32'h1_3000);
    d.form = F_STRIDED;
    d.rs2 = 32'd24;
    d.nf = 3;
    held_case(d, "held_strided_segment3_ld");
    d.vstart = 2;
    d.store = 1'b1;
    held_case(d, "held_strided_segment3_vstart_st");
    // faults past the sixteenth element
    d = plain(1'b0, 4, `TRI_VLMUL_8, 32, WINDOW_BASE + 32'h1_4000);
    d.form = F_INDEXED;
    d.index_eew = 4;
    d.vd = 16;
    d.vs2 = 8;
    for (int e = 0; e < 32; e++) set_index(d, e, 32'(128 * e));
    set_index(d, 23, 32'(SPM_BYTES));
    held_case(d, "held_indexed_fault_element23_ld");
    set_index(d, 23, 32'(128 * 23 + 2));
    d.store = 1'b1;
    held_case(d, "held_indexed_misaligned_element23_st");
    pmp_user_window();
    pmp_cfg[8*0+:8] = 8'b0001_0000;
    pmp_addr[32*0+:32] = (WINDOW_BASE + 32'h1_5050) >> 2;
    d = plain(1'b1, 4, `TRI_VLMUL_8, 32, WINDOW_BASE + 32'h1_5000);
    held_case(d, "held_unit_pmp_element20_st");
    pmp_clear(1'b1);
    d = plain(1'b0, 4, `TRI_VLMUL_8, 32, WINDOW_BASE + SPM_BYTES - 80);
    d.form = F_FOF;
    held_case(d, "held_fof_trim_element20");
    random_knobs();
  endtask

  // CHECKS AHEAD OF AN OLDER ACCESS
  // An older checked load of 32 words is stalled, by a crossbar that is never ready or by
  // responses held back, and the unchecked access behind it must send its check report within
  // CHECK_CYCLES plus one cycle per step (and per read wait) of its acceptance, while the
  // older load still waits.
  task automatic stall_older(bit stall_crossbar);
    int waited;
    if (stall_crossbar) ready_percent = 0;
    else hold_all = 1'b1;
    multi_hand_over(0);
    multi_idle_inputs();
    // The wait counts from the older access's issue
    waited = 0;
    while ((checks_seen.size() == 0 || (stall_crossbar ? !m_mem_req_valid : inflight != TAGS)) &&
           waited < 200) begin
      @(negedge clk);
      if (entry_issued(0) || cycle - accept_cycle > INSTR_TIMEOUT) waited++;
    end
    if (waited >= 200) error("the older access never stalled");
  endtask

  task automatic release_older(bit stall_crossbar);
    if (stall_crossbar) ready_percent = 100;
    else release_responses();
  endtask

  task automatic ahead_case(string name, bit stall_crossbar, instruction_t younger);
    instruction_t list[$];
    instruction_t older;
    bit usable;
    int bound;
    int waited;
    int read_waits;
    longint younger_accept;
    longint report;
    int errors_before;

    bus_knobs(100, 0, 0, 0, 0);
    checked_mode = 2;
    older = plain(1'b0, 4, `TRI_VLMUL_8, 32, WINDOW_BASE + 32'h1_8000);
    older.vd = 8;
    list.push_back(older);
    list.push_back(younger);
    multi_begin(list, name, 1'b1, usable);
    if (!usable) begin
      $display("CASE %s%s: FAIL the list cannot be modelled", pass_prefix, name);
      failed++;
      checked_mode = 1;
      return;
    end
    bound = CHECK_CYCLES + step_count(younger) + extra_index_reads(younger);
    stall_older(stall_crossbar);

    multi_hand_over(1);
    multi_idle_inputs();
    younger_accept = accept_cycle;
    waited = 0;
    while (checks_seen.size() < 2 && waited < bound + 40) begin
      @(negedge clk);
      waited++;
    end
    report = checks_seen.size() >= 2 ? checks_seen[1].cycle - younger_accept : -1;
    read_waits = accepted.size() >= 2 ? accepted[1].read_waits : 0;
    errors_before = case_errors;
    if (done_valid_count != 0) error("the older load finished while it was stalled");
    if (report < 0 || report > bound + read_waits)
      error($sformatf("check report in cycle %0d of the younger access, bound %0d + %0d read waits",
                      report, bound, read_waits));
    if (verbose || case_errors != errors_before)
      $display("%s: check report in cycle %0d of at most %0d, %0d read waits", name, report,
               bound, read_waits);
    release_older(stall_crossbar);
    multi_finish(0, 0);
    checked_mode = 1;
  endtask

  // Younger accesses of the cases below, with their data at v16 and indices at v24
  function automatic instruction_t younger_indexed(bit store, int index_eew, bit [31:0] rs1);
    instruction_t d;
    d = plain(store, 4, `TRI_VLMUL_4, 16, rs1);
    d.form = F_INDEXED;
    d.index_eew = index_eew;
    d.vd = 16;
    d.vs2 = 24;
    for (int e = 0; e < 16; e++) set_index(d, e, 32'(4 * ((e * 7) % 64)));
    return d;
  endfunction

  function automatic instruction_t younger_fof(int vl, bit [31:0] rs1);
    instruction_t d;
    d = plain(1'b0, 4, `TRI_VLMUL_4, vl, rs1);
    d.form = F_FOF;
    d.vd = 16;
    return d;
  endfunction

  task automatic run_held_ahead();
    instruction_t d;
    scramble_regs();
    d = younger_indexed(1'b0, 2, WINDOW_BASE + 32'h1_a000);
    d.vm = 1'b0;
    d.vstart = 2;
    rf[0] = '{32'h0000_b7ed, 32'd0, 32'd0, 32'd0};
    ahead_case("held_ahead_xbar_indexed_masked_ld", 1'b1, d);
    d = younger_fof(16, WINDOW_BASE + 32'h1_a400);
    ahead_case("held_ahead_xbar_fof", 1'b1, d);
    d = younger_indexed(1'b1, 4, WINDOW_BASE + 32'h1_a800);
    ahead_case("held_ahead_rsp_indexed_st", 1'b0, d);
    d = younger_fof(16, WINDOW_BASE + 32'h1_ac00);
    ahead_case("held_ahead_rsp_fof", 1'b0, d);
    random_knobs();
  endtask

  task automatic run_fault_ahead();
    instruction_t d;
    scramble_regs();
    d = younger_indexed(1'b0, 4, WINDOW_BASE + 32'h1_b000);
    set_index(d, 5, 32'(SPM_BYTES));
    ahead_case("fault_ahead_xbar_indexed_ld", 1'b1, d);
    d = younger_indexed(1'b1, 4, WINDOW_BASE + 32'h1_b400);
    set_index(d, 7, 32'(4 * ((7 * 7) % 64) + 2));
    ahead_case("fault_ahead_rsp_indexed_misaligned_st", 1'b0, d);
    // an access that failed the core's fast check
    pmp_user_window();
    pmp_cfg[8*0+:8] = 8'b0001_0000;
    pmp_addr[32*0+:32] = (WINDOW_BASE + 32'h1_b824) >> 2;
    d = plain(1'b1, 4, `TRI_VLMUL_4, 16, WINDOW_BASE + 32'h1_b800);
    d.vd = 16;
    ahead_case("fault_ahead_xbar_unit_pmp_element9_st", 1'b1, d);
    pmp_clear(1'b1);
    d = younger_fof(16, WINDOW_BASE + SPM_BYTES);
    ahead_case("fault_ahead_rsp_fof_element0", 1'b0, d);
    random_knobs();
  endtask

  task automatic run_trim_ahead();
    instruction_t d;
    scramble_regs();
    d = younger_fof(16, WINDOW_BASE + SPM_BYTES - 40);
    ahead_case("trim_ahead_xbar_element10", 1'b1, d);
    d = younger_fof(16, WINDOW_BASE + SPM_BYTES - 24);
    d.vm = 1'b0;
    d.vstart = 3;
    rf[0] = '{32'hffff_fffd, 32'd0, 32'd0, 32'd0};
    ahead_case("trim_ahead_rsp_masked_vstart_element6", 1'b0, d);
    random_knobs();
  endtask

  // PROBES OF WAITING INDEXED ACCESSES
  // Cycles a probe may add for one waiting indexed instruction: its scan, and, when the check
  // copies hold another instruction, the reads of its mask and index registers, each of which
  // may wait a cycle for its turn
  function automatic int waiting_scan_cycles(instruction_t d, bit reload);
    int reads;
    reads = index_regs(d) + (d.vm ? 0 : 1);
    return 2 + index_regs(d) + (reload ? 2 * reads : 0);
  endfunction

  always @(posedge clk) begin
    if (rst_n && s_probe_valid && m_rd_valid && !s_rd_grant) probe_read_waits++;
  end

  // One probe, answered within bound cycles of being first seen plus its read waits
  task automatic probe_once(bit [31:0] addr, bit store, bit want_hit, string what, int bound);
    int waited;
    @(negedge clk);
    probe_answer = 1'b0;
    probe_read_waits = 0;
    s_probe_valid = 1'b1;
    s_probe_word = addr[31:2];
    s_probe_store = store;
    waited = 0;
    while (!probe_answer && waited <= bound + probe_read_waits) begin
      @(negedge clk);
      waited++;
    end
    s_probe_valid = 1'b0;
    if (!probe_answer) error($sformatf("probe of %h (%s) not answered in %0d cycles", addr, what,
                                       bound + probe_read_waits));
    else begin
      probes_answered++;
      if (issue_cycle(accepted.size() - 1) < 0) probes_before_issue++;
      if (probe_answer_hit) probes_hit++;
      if (probe_answer_hit !== want_hit)
        error($sformatf("%s probe of %h (%s) answered hit %0b", store ? "store" : "load", addr,
                        what, probe_answer_hit));
    end
    repeat (2) @(negedge clk);
  endtask

  // An indexed load is stalled in the sequencer and a masked indexed store waits behind it,
  // checked and with its range reported. Their elements interleave word by word. The check
  // copies still hold the store.
  task automatic probe_two_case(string name, bit stall_crossbar);
    instruction_t list[$];
    instruction_t older;
    instruction_t younger;
    bit [31:0] base;
    bit usable;
    int waited;
    int bound;

    bus_knobs(100, 0, 0, 0, 0);
    checked_mode = 0;
    base = WINDOW_BASE + 32'h1_c000;
    scramble_regs();
    older = plain(1'b0, 4, `TRI_VLMUL_8, 32, base);
    older.form = F_INDEXED;
    older.index_eew = 2;
    older.vd = 8;
    older.vs2 = 16;
    for (int e = 0; e < 32; e++) set_index(older, e, 32'(8 * e));
    younger = plain(1'b1, 4, `TRI_VLMUL_2, 8, base);
    younger.form = F_INDEXED;
    younger.index_eew = 4;
    younger.vm = 1'b0;
    younger.vd = 24;
    younger.vs2 = 26;
    for (int e = 0; e < 8; e++) set_index(younger, e, 32'(8 * e + 4));
    rf[0] = '{32'h0000_00f7, 32'd0, 32'd0, 32'd0};
    list.push_back(older);
    list.push_back(younger);
    multi_begin(list, name, 1'b0, usable);
    if (!usable) begin
      $display("CASE %s%s: FAIL the list cannot be modelled", pass_prefix, name);
      failed++;
      checked_mode = 1;
      return;
    end
    stall_older(stall_crossbar);
    multi_hand_over(1);
    multi_idle_inputs();
    waited = 0;
    while ((checks_seen.size() < 2 || ranges_seen.size() < 2) && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 100)
      error($sformatf("the waiting store sent %0d check and %0d range reports",
                      checks_seen.size() - 1, ranges_seen.size() - 1));
    else begin
      bound = PROBE_CYCLES + waiting_scan_cycles(younger, 1'b0);
      probe_once(base + 8 * 20, 1'b1, 1'b1, "load element 20", bound);
      probe_once(base + 8 * 20, 1'b0, 1'b0, "load element 20", bound);
      probe_once(base, 1'b1, 1'b1, "load element 0, requested", bound);
      probe_once(base + 8 * 5 + 4, 1'b0, 1'b1, "store element 5", bound);
      probe_once(base + 8 * 0 + 4, 1'b1, 1'b1, "store element 0", bound);
      probe_once(base + 8 * 3 + 4, 1'b1, 1'b0, "store element 3, masked off", bound);
      probe_once(base + 8 * 8 + 4, 1'b1, 1'b0, "past the store's elements", bound);
      probe_once(base + 32'h400, 1'b1, 1'b0, "no element", bound);
      if (done_valid_count != 0) error("the older load finished while it was stalled");
    end
    release_older(stall_crossbar);
    multi_finish(0, 0);
    checked_mode = 1;
  endtask

  task automatic run_probe_two();
    probe_two_case("probe_two_xbar", 1'b1);
    probe_two_case("probe_two_rsp", 1'b0);
    random_knobs();
  endtask

  // A checked load is stalled in the sequencer, and two indexed stores wait behind it with their
  // check reports and ranges sent, the second handed over after the first's check report. The
  // check copies hold the second store, so a probe loads them again to scan the first.
  task automatic probe_waiting_case(string name, bit stall_crossbar);
    instruction_t list[$];
    instruction_t older;
    instruction_t first;
    instruction_t second;
    bit [31:0] base;
    bit usable;
    int waited;
    int bound;

    bus_knobs(100, 0, 0, 0, 0);
    checked_mode = 2;
    base = WINDOW_BASE + 32'h1_d000;
    scramble_regs();
    older = plain(1'b0, 4, `TRI_VLMUL_8, 32, WINDOW_BASE + 32'h1_8000);
    older.vd = 8;
    first = plain(1'b1, 4, `TRI_VLMUL_1, 4, base);
    first.form = F_INDEXED;
    first.index_eew = 4;
    first.vm = 1'b0;
    first.vd = 16;
    first.vs2 = 24;
    for (int e = 0; e < 4; e++) set_index(first, e, 32'(16 * e));
    rf[0] = '{32'h0000_000d, 32'd0, 32'd0, 32'd0};
    second = plain(1'b1, 4, `TRI_VLMUL_2, 8, base + 32'h100);
    second.form = F_INDEXED;
    second.index_eew = 1;
    second.vd = 18;
    second.vs2 = 25;
    for (int e = 0; e < 8; e++) set_index(second, e, 32'(8 * e));
    list.push_back(older);
    list.push_back(first);
    list.push_back(second);
    multi_begin(list, name, 1'b0, usable);
    if (!usable) begin
      $display("CASE %s%s: FAIL the list cannot be modelled", pass_prefix, name);
      failed++;
      checked_mode = 1;
      return;
    end
    stall_older(stall_crossbar);
    for (int i = 1; i < 3; i++) begin
      multi_hand_over(i);
      multi_idle_inputs();
      waited = 0;
      while ((checks_seen.size() <= i || ranges_seen.size() <= i) && waited < 100) begin
        @(negedge clk);
        waited++;
      end
      if (waited >= 100)
        error($sformatf("waiting store %0d sent no check report or range", i));
    end
    if (case_errors == 0) begin
      bound = PROBE_CYCLES + waiting_scan_cycles(first, 1'b1) + waiting_scan_cycles(second, 1'b1);
      probe_once(base, 1'b1, 1'b1, "first store, element 0", bound);
      probe_once(base + 32'h100 + 8 * 5, 1'b1, 1'b1, "second store, element 5", bound);
      probe_once(base + 32, 1'b0, 1'b1, "first store, element 2", bound);
      probe_once(base + 32'h100, 1'b0, 1'b1, "second store, element 0", bound);
      probe_once(base + 16, 1'b1, 1'b0, "first store, element 1 masked off", bound);
      probe_once(base + 32'h100 + 8 * 8, 1'b1, 1'b0, "past the second store's elements", bound);
      probe_once(base + 32'h80, 1'b0, 1'b0, "between the stores", bound);
      probe_once(base + 48, 1'b1, 1'b1, "first store, element 3", bound);
      probe_once(base + 32'h100 + 8 * 7, 1'b0, 1'b1, "second store, element 7", bound);
      if (done_valid_count != 0) error("the older load finished while it was stalled");
    end
    release_older(stall_crossbar);
    multi_finish(0, 0);
    checked_mode = 1;
  endtask

  task automatic run_probe_waiting();
    probe_waiting_case("probe_waiting_xbar", 1'b1);
    probe_waiting_case("probe_waiting_rsp", 1'b0);
    random_knobs();
  endtask

  // CHECKS AHEAD OF THE ISSUE
  // The access is issued LATE_ISSUE cycles after its earliest issue. Its check report and range
  // must still come within the bound of the held cases, counted from its acceptance, and before
  // the issue. The access then runs as usual up to its fault or trim, and its first request
  // follows the issue.
  localparam int LATE_ISSUE = 300;

  task automatic before_issue_case(instruction_t d, string name);
    int bound;
    longint accept;
    longint issue;
    bus_knobs(70, 6, 10, 3, 3);
    checked_mode = 0;
    build_reference(d);
    bound = CHECK_CYCLES + step_count(d) + extra_index_reads(d);
    issue_fixed.push_back(LATE_ISSUE);
    run_instr(d, name);
    checked_mode = 1;

    case_name = {name, "_order"};
    case_errors = 0;
    if (accepted.size() != 1 || checks_seen.size() != 1 || ranges_seen.size() != 1) begin
      error($sformatf("%0d acceptances, %0d check reports and %0d ranges", accepted.size(),
                      checks_seen.size(), ranges_seen.size()));
    end else begin
      accept = accepted[0].cycle;
      issue = issue_cycle(0);
      if (issue - accept != LATE_ISSUE + 1)
        error($sformatf("issued in cycle %0d, expected %0d", issue - accept, LATE_ISSUE + 1));
      if (checks_seen[0].cycle - accept > bound + accepted[0].read_waits)
        error($sformatf("check report in cycle %0d, bound %0d + %0d read waits",
                        checks_seen[0].cycle - accept, bound, accepted[0].read_waits));
      if (checks_seen[0].cycle >= issue)
        error($sformatf("check report in cycle %0d, not before the issue in cycle %0d",
                        checks_seen[0].cycle - accept, issue - accept));
      if (ranges_seen[0].cycle >= issue)
        error($sformatf("range in cycle %0d, not before the issue in cycle %0d",
                        ranges_seen[0].cycle - accept, issue - accept));
      if (mandatory != 0 && sent_requests.size() == 0) error("no request sent");
      if (sent_requests.size() != 0 && sent_requests[0].cycle <= issue)
        error($sformatf("first request in cycle %0d, issue in cycle %0d",
                        sent_requests[0].cycle - accept, issue - accept));
      if (verbose || case_errors != 0)
        $display("%s: check report in cycle %0d of at most %0d, range in %0d, issue in %0d", name,
                 checks_seen[0].cycle - accept, bound + accepted[0].read_waits,
                 ranges_seen[0].cycle - accept, issue - accept);
    end
    if (case_errors == 0) passed++;
    else failed++;
  endtask

  task automatic run_report_before_issue();
    instruction_t d;
    scramble_regs();
    d = younger_indexed(1'b1, 2, WINDOW_BASE + 32'h1_e000);
    before_issue_case(d, "report_before_issue_indexed_st");
    d.vm = 1'b0;
    d.vstart = 3;
    rf[0] = '{32'h0000_b6dd, 32'd0, 32'd0, 32'd0};
    before_issue_case(d, "report_before_issue_indexed_masked_vstart_st");
    d = plain(1'b0, 4, `TRI_VLMUL_8, 32, WINDOW_BASE + 32'h1_e400);
    d.vd = 16;
    before_issue_case(d, "report_before_issue_unit_ld");
    random_knobs();
  endtask

  task automatic run_fault_before_issue();
    instruction_t d;
    scramble_regs();
    d = younger_indexed(1'b0, 4, WINDOW_BASE + 32'h1_e800);
    set_index(d, 5, 32'(SPM_BYTES));
    before_issue_case(d, "fault_before_issue_indexed_ld");
    d = younger_indexed(1'b1, 4, WINDOW_BASE + 32'h1_ec00);
    set_index(d, 7, 32'(4 * ((7 * 7) % 64) + 2));
    before_issue_case(d, "fault_before_issue_indexed_misaligned_st");
    random_knobs();
  endtask

  task automatic run_trim_before_issue();
    instruction_t d;
    scramble_regs();
    d = younger_fof(16, WINDOW_BASE + SPM_BYTES - 40);
    before_issue_case(d, "trim_before_issue_element10");
    d = younger_fof(16, WINDOW_BASE + SPM_BYTES - 24);
    d.vm = 1'b0;
    d.vstart = 3;
    rf[0] = '{32'hffff_fffd, 32'd0, 32'd0, 32'd0};
    before_issue_case(d, "trim_before_issue_masked_vstart_element6");
    random_knobs();
  endtask

  // A masked indexed access of eight elements, one word apart by 16 bytes and element 4 masked
  // off, is handed over and issued LATE_ISSUE cycles later. Once its check report and range are
  // sent, probes must hit the words of its elements (load probes only against a store) and
  // miss the masked-off element, a word between elements and a word past them, all before the
  // issue. The check copies still hold the access.
  task automatic probe_before_issue_case(string name, bit store);
    instruction_t list[$];
    instruction_t d;
    bit [31:0] base;
    bit usable;
    int waited;
    int bound;

    bus_knobs(100, 0, 0, 0, 0);
    checked_mode = 0;
    base = WINDOW_BASE + (store ? 32'h1_f000 : 32'h1_f400);
    scramble_regs();
    d = plain(store, 4, `TRI_VLMUL_2, 8, base);
    d.form = F_INDEXED;
    d.index_eew = 4;
    d.vm = 1'b0;
    d.vd = 16;
    d.vs2 = 24;
    for (int e = 0; e < 8; e++) set_index(d, e, 32'(16 * e));
    rf[0] = '{32'h0000_00ef, 32'd0, 32'd0, 32'd0};
    list.push_back(d);
    multi_begin(list, name, 1'b0, usable);
    if (!usable) begin
      $display("CASE %s%s: FAIL the list cannot be modelled", pass_prefix, name);
      failed++;
      checked_mode = 1;
      return;
    end
    issue_fixed.push_back(LATE_ISSUE);
    multi_hand_over(0);
    multi_idle_inputs();
    waited = 0;
    while ((checks_seen.size() == 0 || ranges_seen.size() == 0) && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 100)
      error($sformatf("%0d check reports and %0d ranges", checks_seen.size(), ranges_seen.size()));
    else begin
      bound = PROBE_CYCLES + waiting_scan_cycles(d, 1'b0);
      probe_once(base, 1'b1, 1'b1, "element 0", bound);
      probe_once(base + 32, 1'b0, store, "element 2", bound);
      probe_once(base + 64, 1'b1, 1'b0, "element 4, masked off", bound);
      probe_once(base + 8, 1'b1, 1'b0, "between elements 0 and 1", bound);
      probe_once(base + 128, 1'b1, 1'b0, "past the elements", bound);
      probe_once(base + 112, 1'b1, 1'b1, "element 7", bound);
      probe_once(base + 112, 1'b0, store, "element 7", bound);
      if (issue_cycle(0) >= 0) error("the access was issued before the last probe was answered");
    end
    multi_finish(0, 0);
    checked_mode = 1;
  endtask

  task automatic run_probe_before_issue();
    probe_before_issue_case("probe_before_issue_st", 1'b1);
    probe_before_issue_case("probe_before_issue_ld", 1'b0);
    random_knobs();
  endtask

  task automatic run_random(int count);
    instruction_t d;
    for (int i = 0; i < count; i++) begin
      int form;
      int region_case;
      form = random_range(0, 9);
      if (form > F_FOF) form = chance(50) ? F_UNIT : F_INDEXED;
      if (!make_desc(d, form, form == F_FOF ? 1'b0 : chance(50))) continue;
      if (i % 25 == 0) random_knobs();
      scramble_regs();
      complete_desc(d, 0, SPM_BYTES);

      // Occasional faults and error words
      case (random_range(
          0, 11
      ))
        0: if (d.eew > 1) d.rs1 += 1;
        1: begin
          pmp_user_window();
          pmp_cfg[8*0+:8] = 8'b0001_0000;
          pmp_addr[32*0+:32] = (d.rs1 + 32'(random_range(0, 64))) >> 2;
        end
        2: begin
          error_words.delete();
          for (int j = 0; j < 4; j++)
          error_words.push_back(32'(((d.rs1 - WINDOW_BASE) >> 2) + random_range(0, 24)));
          load_phys();
        end
        3: if (d.form == F_STRIDED) d.rs2 = d.rs2 ^ 32'h8000_0000;
        default: ;
      endcase
      region_case = random_range(0, 30);
      if (region_case == 0) begin
        set_region(0, 1'b1, random_range(4, 14), random_range(0, 64), random_range(0, 200));
        set_region(1, chance(50), random_range(3, 15), random_range(0, 4095), random_range(0, 4095
                   ));
        load_phys();
      end
      drain_cycles = (error_words.size() == 0 && chance(30)) ? 0 : 12;
      run_instr(d, $sformatf("random_%0d", i));
      drain_cycles = 12;
      if (pmp_machine == 1'b0) pmp_clear(1'b1);
      if (error_words.size() != 0) begin
        error_words.delete();
        load_phys();
      end
    end
  endtask

  // SEVERAL INSTRUCTIONS IN FLIGHT
  function automatic instruction_t gather(bit store, int vd, int vs2, int vl, bit [31:0] rs1);
    instruction_t d;
    d = plain(store, 4, `TRI_VLMUL_1, vl, rs1);
    d.form = F_INDEXED;
    d.index_eew = 4;
    d.vd = vd;
    d.vs2 = vs2;
    return d;
  endfunction

  task automatic multi_directed(instruction_t list[$], string name, int want_flight,
                                int want_tags);
    bit usable;
    run_multi(list, name, want_flight, want_tags, usable);
    if (!usable) begin
      $display("CASE %s%s: FAIL the list would fault", pass_prefix, name);
      failed++;
    end
  endtask

  task automatic run_several();
    instruction_t list[$];
    instruction_t d;
    bit usable;
    int made;

    // four loads of four words each hold all 16 tags, answered late and then in reverse order
    for (int reverse = 0; reverse < 2; reverse++) begin
      for (int is_store = 0; is_store < 2; is_store++) begin
        bus_knobs(100, 0, 0, 0, 0);
        issue_knobs(3, 0, 1'b1);
        lat_min = 40;
        reverse_hold = reverse[0];
        scramble_regs();
        list.delete();
        for (int i = 0; i < 4; i++) begin
          d = plain(is_store[0], 4, `TRI_VLMUL_1, 4, WINDOW_BASE + 32'h2000 + 32'(16 * i));
          d.vd = 8 + 2 * i;
          list.push_back(d);
        end
        multi_directed(list, $sformatf("%s_four_in_flight_%s", reverse ? "reverse" : "late",
                                       is_store ? "st" : "ld"), 4, TAGS);
        lat_min = 0;
        reverse_hold = 1'b0;
        issue_knobs_default();
      end
    end
    $display("reverse rounds: %0d", reversed_rounds);

    // a load and a store of the same bytes, in both orders, and two loads into one register
    for (int k = 0; k < 3; k++) begin
      bus_knobs(100, 20, 20, 0, 0);
      scramble_regs();
      list.delete();
      d = plain(k == 1, 4, `TRI_VLMUL_1, 4, WINDOW_BASE + 32'h3040);
      d.vd = 8;
      list.push_back(d);
      d = plain(k == 0, 4, `TRI_VLMUL_1, 4, WINDOW_BASE + (k == 2 ? 32'h3400 : 32'h3040));
      d.vd = k == 2 ? 8 : 16;
      list.push_back(d);
      multi_directed(list, k == 0 ? "load_then_store_same_bytes" :
                     k == 1 ? "store_then_load_same_bytes" : "two_loads_one_register", 0, 0);
    end

    // a load whose destination is the index group of an older gather
    bus_knobs(100, 30, 30, 4, 0);
    scramble_regs();
    for (int e = 0; e < 4; e++) rf[8][e] = 32'(64 * (3 - e));
    list.delete();
    list.push_back(gather(1'b0, 16, 8, 4, WINDOW_BASE + 32'h4000));
    d = plain(1'b0, 4, `TRI_VLMUL_1, 4, WINDOW_BASE + 32'h4800);
    d.vd = 8;
    list.push_back(d);
    d = plain(1'b1, 4, `TRI_VLMUL_1, 4, WINDOW_BASE + 32'h4010);
    d.vd = 8;
    list.push_back(d);
    multi_directed(list, "load_over_older_gather_index", 0, 0);

    // strided accesses and a load from vstart 2 behind an indexed load without elements
    for (int k = 0; k < 3; k++) begin
      bus_knobs(100, 0, 0, 0, 0);
      checked_mode = 0;
      scramble_regs();
      list.delete();
      list.push_back(gather(1'b0, 16, 8, 0, WINDOW_BASE + 32'h4000));
      d = plain(k < 2, 4, `TRI_VLMUL_1, 4, WINDOW_BASE + 32'h6000);
      d.form = k < 2 ? F_STRIDED : F_UNIT;
      d.rs2 = k == 0 ? -32'd8 : 32'd8;
      d.vstart = k < 2 ? 0 : 2;
      d.vd = 20;
      list.push_back(d);
      multi_directed(list, k == 0 ? "behind_empty_gather_stride_down_st" :
                     k == 1 ? "behind_empty_gather_stride_up_st" :
                     "behind_empty_gather_vstart_ld", 0, 0);
      checked_mode = 1;
    end

    // checked loads of one register each back to back without a gap, and stores with one cycle
    // between instructions for the first data read
    for (int is_store = 0; is_store < 2; is_store++) begin
      bus_knobs(100, 0, 0, 0, 0);
      issue_knobs(0, 0, 1'b1);
      checked_mode = 2;
      want_rate = 1'b1;
      list.delete();
      for (int i = 0; i < 4; i++) begin
        d = plain(is_store[0], 2, `TRI_VLMUL_1, 8, WINDOW_BASE + 32'h5800 + 32'(16 * i));
        d.vd = 8 + i;
        list.push_back(d);
      end
      multi_directed(list, $sformatf("back_to_back_rate_%s", is_store ? "st" : "ld"), 0, 0);
      want_rate = 1'b0;
      issue_knobs_default();
      checked_mode = 1;
    end

    // unchecked accesses still overlap
    checked_mode = 0;
    bus_knobs(100, 10, 10, 0, 0);
    list.delete();
    for (int i = 0; i < 4; i++) begin
      d = plain(i[0], 2, `TRI_VLMUL_2, 16, WINDOW_BASE + 32'h5000 + 32'(32 * i));
      d.vd = 8 + 2 * i;
      list.push_back(d);
    end
    multi_directed(list, "unchecked_four", 0, 0);
    checked_mode = 1;

    // random lists of two to six instructions
    made = 0;
    for (int tries = 0; tries < 400 && made < 60; tries++) begin
      int count;
      if (made % 10 == 0) random_knobs();
      count = random_range(2, 6);
      list.delete();
      scramble_regs();
      for (int i = 0; i < count; i++) begin
        int form;
        form = random_range(0, F_WHOLE);
        if (!make_desc(d, form, chance(50))) continue;
        complete_desc(d, 0, SPM_BYTES);
        d.vm = 1'b1;
        list.push_back(d);
      end
      if (list.size() < 2) continue;
      run_multi(list, $sformatf("several_random_%0d", made), 0, 0, usable);
      if (usable) made++;
    end
    random_knobs();
  endtask

  // Reset with four instructions and 16 requests in flight, then an instruction handed over in
  // the first cycle after reset
  task automatic run_reset_in_flight();
    instruction_t d;
    int waited;
    bus_knobs(100, 0, 0, 0, 0);
    lat_min = 60;
    issue_knobs(3, 0, 1'b1);
    case_name = "reset_four_in_flight";
    case_errors = 0;
    reset_monitors();
    multi_mode = 1'b1;
    multi_list.delete();
    multi_reads.delete();
    multi_writes.delete();
    multi_selects.delete();
    multi_rd_last.delete();
    multi_wr_last.delete();
    multi_data_read.delete();
    multi_accepted = 0;
    multi_done = 0;
    slot_base = starts_total;
    for (int i = 0; i < 4; i++) begin
      d = plain(1'b0, 4, `TRI_VLMUL_1, 4, WINDOW_BASE + 32'h6000 + 32'(16 * i));
      d.vd = 8 + i;
      multi_list.push_back(d);
      multi_reads.push_back('0);
      multi_writes.push_back(writes_of(d));
      multi_selects.push_back('0);
      multi_rd_last.push_back('0);
      multi_wr_last.push_back('0);
      multi_data_read.push_back(1'b0);
      @(negedge clk);
      waited = 0;
      while (!s_req_ready && waited < 200) begin
        s_req_valid = 1'b0;
        @(negedge clk);
        waited++;
      end
      offered = d;
      s_req_valid = 1'b1;
      s_req_instr = encode(d);
      s_req_rs1 = d.rs1;
      s_req_rs2 = d.rs2;
      s_req_vtype = vtype_of(d);
      s_req_vl = 8'(d.vl);
      s_req_vstart = 8'(d.vstart);
      s_req_checked = 1'b1;
    end
    @(negedge clk);
    s_req_valid = 1'b0;
    // The wait counts from the last issue
    waited = 0;
    while ((instr_flight != SLOTS || inflight != TAGS) && waited < 200) begin
      @(negedge clk);
      if (issue_due.size() == 0 || cycle - accept_cycle > INSTR_TIMEOUT) waited++;
    end
    if (waited >= 200)
      error($sformatf("%0d instructions and %0d requests in flight before reset", instr_flight,
                      inflight));
    issue_knobs_default();
    rst_n = 1'b0;
    @(negedge clk);
    pending.delete();
    tag_busy = '0;
    tag_order.delete();
    inflight = 0;
    for (int b = 0; b < `TRI_NUM_BANKS; b++) bank_last[b] = 0;
    multi_mode = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (m_mem_req_valid || m_wr_valid || m_rd_valid || m_done_valid || m_check_valid ||
          m_range_valid || s_req_ready)
        error("an output is active or ready is high in reset");
    end
    // ref_mem keeps what the model holds; the loads wrote no memory
    lat_min = 0;
    rst_n = 1'b1;
    if (case_errors == 0) passed++;
    else failed++;
    d = plain(1'b1, 4, `TRI_VLMUL_2, 8, WINDOW_BASE + 32'h6100);
    scramble_regs();
    first_cycle_after_reset = 1'b1;
    run_instr(d, "store_first_cycle_after_reset");
    first_cycle_after_reset = 1'b0;
    d = plain(1'b0, 4, `TRI_VLMUL_2, 8, WINDOW_BASE + 32'h6100);
    run_instr(d, "load_after_reset");
  endtask

  // CASE SELECTION
  // +case=<name> runs only the group of that name, for example +case=rate for run_rate. Every
  // group runs a second time in the late_issue pass, in which most instructions are issued 50
  // to 400 cycles after their acceptance and case names begin with late_issue_. +case=late_issue
  // runs that pass of every group alone, and +issue=late makes the first pass late as well.
  string only = "";
  int ran_cases = 0;
  int first_pass;
  int last_pass;
  int pass_now = 0;
  int pass_passed[2];
  int pass_failed[2];
  int passed_mark = 0;
  int failed_mark = 0;

  // Cases counted so far go to the pass that ran them
  function automatic void count_pass();
    pass_passed[pass_now] += passed - passed_mark;
    pass_failed[pass_now] += failed - failed_mark;
    passed_mark = passed;
    failed_mark = failed;
  endfunction

  function automatic bit wanted(string name, int pass);
    count_pass();
    pass_now = pass;
    issue_late = pass == 1 || $test$plusargs("issue=late");
    pass_prefix = pass == 1 ? "late_issue_" : "";
    if (only != "" && only != name && !(pass == 1 && only == "late_issue")) return 0;
    ran_cases++;
    return 1;
  endfunction

  // The simulator build inlines a task at every call and unrolls a loop with constant bounds,
  // so each group is called once, from a loop over the passes whose bounds are variables.
  `define TB_VLSU_GROUP(NAME, CALL) \
    for (int pass = first_pass; pass <= last_pass; pass++) if (wanted(NAME, pass)) CALL;

  // MAIN SEQUENCE
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("case=%s", only));
    if (!$value$plusargs("random_count=%d", random_count)) random_count = 300;
    rng_state = 32'h9e37_79b9 ^ 32'(seed * 32'h85eb_ca6b);
    if (rng_state == 0) rng_state = 1;
    issue_rng_state ^= 32'(seed * 32'h27d4_eb2f);
    if (issue_rng_state == 0) issue_rng_state = 1;
    rst_n = 1'b0;
    s_req_valid = 1'b0;
    s_req_instr = '0;
    s_req_rs1 = '0;
    s_req_rs2 = '0;
    s_req_vtype = '0;
    s_req_vl = '0;
    s_req_vstart = '0;
    s_req_checked = 1'b0;
    region_cfg = '0;
    pmp_clear(1'b1);
    for (int b = 0; b < `TRI_NUM_BANKS; b++) bank_last[b] = 0;
    for (int w = 0; w < SPM_WORDS; w++) ref_mem[w] = random_word();
    for (int r = 0; r < NREGS; r++) for (int j = 0; j < 4; j++) rf[r][j] = random_word();
    load_phys();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    first_pass = only == "late_issue" ? 1 : 0;
    last_pass = (only == "" || only == "late_issue") ? 1 : 0;
    `TB_VLSU_GROUP("vstart_and_tail", run_vstart_and_tail())
    `TB_VLSU_GROUP("rate", run_rate())
    `TB_VLSU_GROUP("tags_in_flight", run_tags_in_flight())
    `TB_VLSU_GROUP("late_mask_reads", run_late_mask_reads())
    `TB_VLSU_GROUP("faults", run_faults())
    `TB_VLSU_GROUP("buserr", run_buserr())
    `TB_VLSU_GROUP("regions", run_regions())
    `TB_VLSU_GROUP("probe", run_probe())
    `TB_VLSU_GROUP("one_bank", run_one_bank())
    `TB_VLSU_GROUP("wrapping_indices", run_wrapping_indices())
    `TB_VLSU_GROUP("held_responses", run_held_responses())
    `TB_VLSU_GROUP("held_ahead", run_held_ahead())
    `TB_VLSU_GROUP("fault_ahead", run_fault_ahead())
    `TB_VLSU_GROUP("trim_ahead", run_trim_ahead())
    `TB_VLSU_GROUP("probe_two", run_probe_two())
    `TB_VLSU_GROUP("probe_waiting", run_probe_waiting())
    `TB_VLSU_GROUP("report_before_issue", run_report_before_issue())
    `TB_VLSU_GROUP("fault_before_issue", run_fault_before_issue())
    `TB_VLSU_GROUP("trim_before_issue", run_trim_before_issue())
    `TB_VLSU_GROUP("probe_before_issue", run_probe_before_issue())
    `TB_VLSU_GROUP("overlap", run_overlap())
    `TB_VLSU_GROUP("mask_and_whole", run_mask_and_whole())
    `TB_VLSU_GROUP("forms_sweep", run_forms_sweep())
    `TB_VLSU_GROUP("segments", run_segments())
    `TB_VLSU_GROUP("random", run_random(random_count))
    `TB_VLSU_GROUP("checked", run_checked())
    `TB_VLSU_GROUP("several", run_several())
    `TB_VLSU_GROUP("reset_in_flight", run_reset_in_flight())
    count_pass();
    if (ran_cases == 0) begin
      $display("vlsu: no test matches %s", only);
      failed++;
    end

    $display("responses: %0d cycles with several, %0d out of issue order", multi_rsp_cycles,
             out_of_order);
    $display("loads and stores: unit %0d %0d, strided %0d %0d, indexed %0d %0d",
             form_count[F_UNIT][0], form_count[F_UNIT][1], form_count[F_STRIDED][0],
             form_count[F_STRIDED][1], form_count[F_INDEXED][0], form_count[F_INDEXED][1]);
    $display("loads and stores: mask %0d %0d, whole %0d %0d, fault-only-first %0d",
             form_count[F_MASK][0], form_count[F_MASK][1], form_count[F_WHOLE][0],
             form_count[F_WHOLE][1], form_count[F_FOF][0]);
    $display("fields 2 to 8: %0d %0d %0d %0d %0d %0d %0d", segment_count[2], segment_count[3],
             segment_count[4], segment_count[5], segment_count[6], segment_count[7],
             segment_count[8]);
    $display("endings: %0d clean, %0d access faults, %0d misaligned, %0d trimmed",
             ending_count[0], ending_count[1], ending_count[2], ending_count[3]);
    $display("issues: %0d with a long delay, %0d cycles in all", long_issues, cycle);
    $display("probes: %0d answered, %0d of them ahead of the access's issue", probes_answered,
             probes_before_issue);
    $display("passes: %0d passed and %0d failed in the first, %0d and %0d in late_issue",
             pass_passed[0], pass_failed[0], pass_passed[1], pass_failed[1]);
    $display("vlsu: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end
