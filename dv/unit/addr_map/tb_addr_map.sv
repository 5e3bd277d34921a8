// Mapper unit test: decode, default interleave, 2D region bijection, column walks, quads and first match.
`include "tri_defs.vh"

module tb_addr_map;

  localparam int Ways = 32;
  localparam int Words = 1 << 17;
  localparam int RegionW = `TRI_REGION_W;

  logic [17:0] word_offset[Ways];
  logic [`TRI_NUM_REGIONS*RegionW-1:0] region_cfg;
  logic is_spm[Ways];
  logic is_reg[Ways];
  logic is_reserved[Ways];
  logic [4:0] bank[Ways];
  logic [11:0] row[Ways];
  logic [16:0] index[Ways];
  logic region_match[Ways];
  logic [1:0] region_index[Ways];

  genvar g;
  generate
    for (g = 0; g < Ways; g++) begin : g_map
      tri_addr_map u_map (
          .word_offset (word_offset[g]),
          .region_cfg  (region_cfg),
          .is_spm      (is_spm[g]),
          .is_reg      (is_reg[g]),
          .is_reserved (is_reserved[g]),
          .bank        (bank[g]),
          .row         (row[g]),
          .index       (index[g]),
          .region_match(region_match[g]),
          .region_index(region_index[g])
      );
    end
  endgenerate

  int passed = 0;
  int failed = 0;

  // CASE SELECTION
  // +case=<name> runs only that group of checks
  string only = "";
  int ran_cases = 0;

  function automatic bit wanted(string name);
    if (only != "" && only != name) return 0;
    ran_cases++;
    return 1;
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL: %s", what);
    end
  endfunction

  // REFERENCE
  typedef struct {
    bit en;
    int k;
    int base;
    int limit;
  } region_t;

  region_t regions[4];

  task automatic set_regions(region_t r0, region_t r1, region_t r2, region_t r3);
    regions[0] = r0;
    regions[1] = r1;
    regions[2] = r2;
    regions[3] = r3;
    for (int i = 0; i < 4; i++) begin
      logic [RegionW-1:0] c;
      c = '0;
      c[`TRI_REGION_EN_LSB] = regions[i].en;
      c[`TRI_REGION_K_LSB+:4] = 4'(regions[i].k);
      c[`TRI_REGION_BASE_LSB+:12] = 12'(regions[i].base);
      c[`TRI_REGION_LIMIT_LSB+:12] = 12'(regions[i].limit);
      region_cfg[i*RegionW+:RegionW] = c;
    end
  endtask

  function automatic region_t region_off();
    region_t r;
    r.en = 0;
    r.k = 4;
    r.base = 0;
    r.limit = 0;
    return r;
  endfunction

  function automatic region_t region_on(int k, int base, int limit);
    region_t r;
    r.en = 1;
    r.k = k;
    r.base = base;
    r.limit = limit;
    return r;
  endfunction

  // first matching region, or -1
  function automatic int ref_region(int w);
    int block;
    block = w / 32;
    for (int i = 0; i < 4; i++)
    if (regions[i].en && regions[i].k >= 4 && regions[i].k <= 14 &&
          block >= regions[i].base && block < regions[i].limit)
      return i;
    return -1;
  endfunction

  function automatic int ref_bank(int w);
    int r;
    int shift;
    r = ref_region(w);
    if (r < 0) return w % 32;
    shift = regions[r].k - 2;
    return (w % 32) ^ ((w / (1 << shift)) % 32);
  endfunction

  // map 32 words at once
  task automatic map(int w[Ways]);
    for (int i = 0; i < Ways; i++) word_offset[i] = 18'(w[i]);
    #1;
  endtask

  // WHOLE SCRATCHPAD
  // Every word is compared with the reference and every (bank, row) pair must
  // be hit exactly once.
  bit hit[Words];

  task automatic sweep(string name);
    int w[Ways];
    int bad;
    int dup;
    int quad_bad;
    bad = 0;
    dup = 0;
    quad_bad = 0;
    for (int i = 0; i < Words; i++) hit[i] = 0;
    for (int base = 0; base < Words; base += Ways) begin
      for (int i = 0; i < Ways; i++) w[i] = base + i;
      map(w);
      for (int i = 0; i < Ways; i++) begin
        int slot;
        if (!is_spm[i] || bank[i] != 5'(ref_bank(
                w[i]
            )) || row[i] != 12'(w[i] / 32) || index[i] != {row[i], bank[i]} ||
                region_match[i] != (ref_region(
                w[i]
            ) >= 0) || (region_match[i] && region_index[i] != 2'(ref_region(
                w[i]
            ))))
          bad++;
        slot = row[i] * 32 + bank[i];
        if (hit[slot]) dup++;
        hit[slot] = 1;
      end
      // aligned quads keep bank[4:2], aligned groups of eight keep bank[4:3]
      for (int q = 0; q < Ways; q += 4)
      for (int i = 1; i < 4; i++) if (bank[q+i][4:2] != bank[q][4:2]) quad_bad++;
      for (int q = 0; q < Ways; q += 8)
      for (int i = 1; i < 8; i++) if (bank[q+i][4:3] != bank[q][4:3]) quad_bad++;
    end
    check(bad == 0, $sformatf("%s: %0d words differ from the reference", name, bad));
    check(dup == 0, $sformatf("%s: %0d (bank, row) pairs hit twice", name, dup));
    check(quad_bad == 0, $sformatf("%s: %0d quads or tile groups split", name, quad_bad));
  endtask

  // COLUMN WALKS
  // From every start word whose 32-row column stays inside the region, the
  // 32 words land on 32 distinct banks.
  task automatic walks(int region, int k, int base, int limit);
    int pitch;
    int w[Ways];
    int bad;
    int count;
    pitch = (1 << k) / 4;
    bad   = 0;
    count = 0;
    for (int s = base * 32; s + 31 * pitch < limit * 32; s++) begin
      bit [31:0] seen;
      bit within_region;
      within_region = 1;
      for (int i = 0; i < Ways; i++) begin
        w[i] = s + i * pitch;
        if (ref_region(w[i]) != region) within_region = 0;
      end
      if (!within_region) continue;
      map(w);
      seen = '0;
      for (int i = 0; i < Ways; i++) seen[bank[i]] = 1'b1;
      if (seen != 32'hffff_ffff) bad++;
      count++;
    end
    check(bad == 0, $sformatf("pitch 2^%0d: %0d of %0d column walks repeat a bank", k, bad, count));
  endtask

  // DECODE
  task automatic decode();
    int w[Ways];
    int bad;
    bad = 0;
    for (int base = 0; base < (1 << 18); base += 997 * Ways) begin
      for (int i = 0; i < Ways; i++) w[i] = (base + i * 131) % (1 << 18);
      map(w);
      for (int i = 0; i < Ways; i++) begin
        bit spm;
        bit regs;
        spm  = w[i] < (1 << 17);
        regs = (w[i] * 4 >= 'h8_0000) && (w[i] * 4 < 'h9_0000);
        if (is_spm[i] != spm || is_reg[i] != regs || is_reserved[i] != (!spm && !regs)) bad++;
        if (regs && index[i] != 17'(w[i] % (1 << 14))) bad++;
      end
    end
    check(bad == 0, $sformatf("decode: %0d offsets decoded wrongly", bad));
  endtask

  initial begin
    region_cfg = '0;
    void'($value$plusargs("case=%s", only));

    if (wanted("decode")) decode();

    if (wanted("default_interleave")) begin
      set_regions(region_off(), region_off(), region_off(), region_off());
      sweep("default interleave");
    end

    // one region over the whole scratchpad but the last block, for every pitch
    if (wanted("pitch")) begin
      for (int k = 4; k <= 14; k++) begin
        set_regions(region_on(k, 0, 4095), region_off(), region_off(), region_off());
        sweep($sformatf("pitch 2^%0d", k));
        walks(0, k, 0, 4095);
      end
    end

    // illegal pitches never match
    if (wanted("illegal_pitch")) begin
      for (int k = 0; k < 16; k++) begin
        if (k >= 4 && k <= 14) continue;
        set_regions(region_on(k, 0, 4095), region_off(), region_off(), region_off());
        sweep($sformatf("illegal pitch %0d", k));
      end
    end

    // overlapping regions: the lower index wins
    if (wanted("overlap")) begin
      set_regions(region_on(6, 64, 128), region_on(9, 96, 200), region_off(),
                  region_on(3, 0, 4095));
      sweep("overlap 6/9");
      set_regions(region_on(12, 1024, 2048), region_on(5, 0, 4095), region_on(8, 1500, 1600),
                  region_on(14, 0, 4095));
      sweep("overlap 12/5/8/14");
      set_regions(region_off(), region_on(7, 200, 100), region_on(10, 0, 300), region_off());
      sweep("empty region");
    end

    // random configurations
    if (wanted("random")) begin
      for (int n = 0; n < 12; n++) begin
        region_t r[4];
        for (int i = 0; i < 4; i++) begin
          int a;
          int b;
          a = $urandom_range(4095);
          b = $urandom_range(4095);
          r[i].en = $urandom_range(3) != 0;
          r[i].k = $urandom_range(15);
          r[i].base = (a < b) ? a : b;
          r[i].limit = (a < b) ? b : a;
        end
        set_regions(r[0], r[1], r[2], r[3]);
        sweep($sformatf("random configuration %0d", n));
        for (int i = 0; i < 4; i++)
        if (r[i].en && r[i].k >= 4 && r[i].k <= 14) walks(i, r[i].k, r[i].base, r[i].limit);
      end
    end

    if (ran_cases == 0) begin
      $display("addr_map: no test matches %s", only);
      failed++;
    end
    $display("addr_map: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "addr_map: failures");
    $finish;
  end

endmodule
