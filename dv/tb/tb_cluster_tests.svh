// HOST REGISTER ACCESS
task automatic test_host_regs();
  logic [31:0] value, first, second;
  logic [31:0] config_value;
  logic [7:0] bytes[$];
  logic [1:0] resp[$];
  logic [1:0] r;

  // Reset values
  config_value = 32'(ENABLE_VECTOR) | (32'(ENABLE_SECDED) << 1) | (32'(ENABLE_PMP) << 2)
      | (32'd4 << 4) | (32'd4 << 8) | (32'd32 << 12);
  expect_reg(CTRL_ID, ID_VALUE, '1, "ID");
  expect_reg(CTRL_CONFIG, config_value, '1, "CONFIG");
  expect_reg(CTRL_FETCH_EN, 0, '1, "FETCH_EN");
  expect_reg(CTRL_ERR_STATUS, 0, '1, "ERR_STATUS");
  expect_reg(CTRL_ERR_IRQ_EN, 0, '1, "ERR_IRQ_EN");
  expect_reg(CTRL_ECC_CE_COUNT, 0, '1, "ECC_CE_COUNT");
  expect_reg(CTRL_ECC_UE_COUNT, 0, '1, "ECC_UE_COUNT");
  expect_reg(CTRL_ECC_LAST_ADDR, 0, '1, "ECC_LAST_ADDR");
  expect_reg(CTRL_BUSERR_ADDR, 0, '1, "BUSERR_ADDR");
  expect_reg(CTRL_BUSERR_HART, 0, '1, "BUSERR_HART");
  expect_reg(CTRL_ECC_INJ_CTRL, 0, '1, "ECC_INJ_CTRL");
  expect_reg(CTRL_ECC_INJ_MASK, 0, '1, "ECC_INJ_MASK");
  expect_reg(CTRL_ECC_INJ_CHECK, 0, '1, "ECC_INJ_CHECK");
  for (int h = 0; h < 16; h++) expect_reg(CTRL_BOOT_ADDR + 20'(4 * h), 0, '1, "BOOT_ADDR");
  for (int i = 0; i < 12; i++) expect_reg(CTRL_REGION + 20'(4 * i), 0, '1, "REGION");
  for (int i = 0; i < 256; i++) expect_reg(CTRL_PERF + 20'(4 * i), 0, '1, "PERF");
  expect_reg(SYNC_MTIME_HI, 0, '1, "MTIME_HI");
  for (int h = 0; h < 16; h++) begin
    expect_reg(SYNC_MSIP + 20'(4 * h), 0, '1, "MSIP");
    expect_reg(SYNC_MTIMECMP + 20'(8 * h), 32'hFFFF_FFFF, '1, "MTIMECMP_LO");
    expect_reg(SYNC_MTIMECMP + 20'(8 * h + 4), 32'hFFFF_FFFF, '1, "MTIMECMP_HI");
  end
  for (int b = 0; b < 8; b++) begin
    expect_reg(SYNC_BAR + 20'(16 * b), 0, '1, "BAR_MASK");
    expect_reg(SYNC_BAR + 20'(16 * b + 8), 0, '1, "BAR_STATUS");
  end
  if (irq_host_err !== 1'b0 || irq_host_dma !== 2'b00) tb_error("host interrupt high after reset");

  // mtime counts every cycle
  host.read32(SYNC_MTIME_LO, first);
  repeat (100) @(posedge clk);
  host.read32(SYNC_MTIME_LO, second);
  if (second - first < 100 || second - first > 400)
    tb_error($sformatf("mtime advanced %0d over about 100 cycles", second - first));
  if (first > 32'(cycle) + 10) tb_error($sformatf("mtime %0d after %0d cycles", first, cycle));

  // Reserved offsets read 0 and ignore writes
  begin
    logic [19:0] offsets[6];
    offsets = '{20'h034, 20'h03C, 20'h0C0, 20'h3FC, 20'h800, 20'hFFC};
    foreach (offsets[i]) begin
      host.write32(CTRL + offsets[i], 32'hFFFF_FFFF);
      expect_reg(CTRL + offsets[i], 0, '1, "reserved tri_ctrl offset");
    end
  end
  begin
    logic [19:0] offsets[8];
    offsets = '{20'h008, 20'h00C, 20'h014, 20'h0FC, 20'h140, 20'h280, 20'h40C, 20'hFFC};
    foreach (offsets[i]) begin
      host.write32(SYNC + offsets[i], 32'hFFFF_FFFF);
      expect_reg(SYNC + offsets[i], 0, '1, "reserved tri_sync offset");
    end
  end

  // Unmapped offsets answer DECERR
  begin
    logic [19:0] offsets[5];
    offsets = '{20'h8_4000, 20'h8_8000, 20'h8_FFFC, 20'h9_0000, 20'hF_FFFC};
    foreach (offsets[i]) begin
      host.write32(offsets[i], 32'h1234_5678, RESP_DECERR);
      host.read32(offsets[i], value, RESP_DECERR);
    end
  end

  // Read-only registers ignore writes
  host.write32(CTRL_ID, 32'h0);
  host.write32(CTRL_CONFIG, 32'h0);
  expect_reg(CTRL_ID, ID_VALUE, '1, "ID after write");
  expect_reg(CTRL_CONFIG, config_value, '1, "CONFIG after write");

  // Read-write registers
  for (int h = 0; h < 16; h++)
    host.write32(CTRL_BOOT_ADDR + 20'(4 * h), 32'h8000_0000 + 32'(h << 8));
  for (int h = 0; h < 16; h++)
    expect_reg(CTRL_BOOT_ADDR + 20'(4 * h), 32'h8000_0000 + 32'(h << 8), '1, "BOOT_ADDR");
  host.write(WINDOW_BASE | 32'(CTRL_BOOT_ADDR + 20'h00D), 3'd0, 8'd0, BURST_INCR, '{8'hAB}, 0, r);
  if (r != RESP_OKAY) tb_error("byte write to BOOT_ADDR[3]");
  expect_reg(CTRL_BOOT_ADDR + 20'h00C, 32'h8000_AB00, '1, "BOOT_ADDR[3] after byte write");
  for (int i = 0; i < 4; i++) begin
    host.write32(CTRL_REGION + 20'(16 * i), 32'hFFFF_FFFF);
    host.write32(CTRL_REGION + 20'(16 * i + 4), 32'hFFFF_FFFF);
    host.write32(CTRL_REGION + 20'(16 * i + 8), 32'h0000_00F0);
    expect_reg(CTRL_REGION + 20'(16 * i), 32'h0007_FF80, '1, "REGION_BASE");
    expect_reg(CTRL_REGION + 20'(16 * i + 4), 32'h0007_FF80, '1, "REGION_LIMIT");
    expect_reg(CTRL_REGION + 20'(16 * i + 8), 32'h0000_00F0, 32'h0000_00F1, "REGION_CTRL");
    host.write32(CTRL_REGION + 20'(16 * i), 0);
    host.write32(CTRL_REGION + 20'(16 * i + 4), 0);
    host.write32(CTRL_REGION + 20'(16 * i + 8), 0);
  end
  host.write32(CTRL_ERR_IRQ_EN, 32'h7);
  expect_reg(CTRL_ERR_IRQ_EN, 32'h7, 32'h7, "ERR_IRQ_EN");
  if (irq_host_err !== 1'b0) tb_error("irq_host_err high with ERR_STATUS clear");
  host.write32(CTRL_ERR_IRQ_EN, 0);
  host.write32(CTRL_ECC_CE_COUNT, 32'd5);
  host.write32(CTRL_ECC_UE_COUNT, 32'd7);
  expect_reg(CTRL_ECC_CE_COUNT, 32'd5, '1, "ECC_CE_COUNT write");
  expect_reg(CTRL_ECC_UE_COUNT, 32'd7, '1, "ECC_UE_COUNT write");
  host.write32(CTRL_ECC_CE_COUNT, 0);
  host.write32(CTRL_ECC_UE_COUNT, 0);
  host.write32(CTRL_ECC_INJ_MASK, 32'hA5A5_A5A5);
  host.write32(CTRL_ECC_INJ_CHECK, 32'hFFFF_FFFF);
  host.write32(CTRL_ECC_INJ_CTRL, 32'h0000_1F00);
  expect_reg(CTRL_ECC_INJ_MASK, 32'hA5A5_A5A5, '1, "ECC_INJ_MASK");
  expect_reg(CTRL_ECC_INJ_CHECK, 32'h7F, 32'h7F, "ECC_INJ_CHECK");
  expect_reg(CTRL_ECC_INJ_CTRL, 32'h1F00, 32'h1F01, "ECC_INJ_CTRL");
  host.write32(CTRL_ECC_INJ_CTRL, 0);
  host.write32(CTRL_ECC_INJ_MASK, 0);
  host.write32(CTRL_ECC_INJ_CHECK, 0);
  for (int i = 0; i < 256; i += 37) begin
    host.write32(CTRL_PERF + 20'(4 * i), 32'h1000 + 32'(i));
    expect_reg(CTRL_PERF + 20'(4 * i), 32'h1000 + 32'(i), '1, "PERF write");
    host.write32(CTRL_PERF + 20'(4 * i), 0);
  end
  for (int h = 0; h < 16; h += 5) begin
    host.write32(SYNC_MSIP + 20'(4 * h), 32'h1);
    expect_reg(SYNC_MSIP + 20'(4 * h), 32'h1, 32'h1, "MSIP");
    host.write32(SYNC_MSIP + 20'(4 * h), 32'h0);
    host.write32(SYNC_MTIMECMP + 20'(8 * h), 32'h1234_5678);
    host.write32(SYNC_MTIMECMP + 20'(8 * h + 4), 32'h9ABC_DEF0);
    expect_reg(SYNC_MTIMECMP + 20'(8 * h), 32'h1234_5678, '1, "MTIMECMP_LO");
    expect_reg(SYNC_MTIMECMP + 20'(8 * h + 4), 32'h9ABC_DEF0, '1, "MTIMECMP_HI");
    host.write32(SYNC_MTIMECMP + 20'(8 * h), 32'hFFFF_FFFF);
    host.write32(SYNC_MTIMECMP + 20'(8 * h + 4), 32'hFFFF_FFFF);
  end
  host.write32(SYNC_MTIME_HI, 32'h5);
  expect_reg(SYNC_MTIME_HI, 32'h5, '1, "MTIME_HI write");
  host.write32(SYNC_MTIME_LO, 32'h1000);
  host.read32(SYNC_MTIME_LO, value);
  if (value < 32'h1000 || value > 32'h1000 + 200)
    tb_error($sformatf("MTIME_LO %h after writing 1000", value));
  host.write32(SYNC_MTIME_HI, 32'h0);

  // Host arrivals are ignored
  host.write32(SYNC_BAR, 32'hFFFF_FFFF);
  expect_reg(SYNC_BAR, 32'hFFFF, 32'hFFFF, "BAR_MASK");
  host.write32(SYNC_BAR + 4, 32'h1);
  expect_reg(SYNC_BAR + 8, 0, '1, "BAR_STATUS after a host arrival");
  host.write32(SYNC_BAR, 0);
  host.write32(SYNC_EVENT_SEND, 32'h0);

  // 64-bit and burst access to registers
  host.read(WINDOW_BASE | 32'(CTRL_ID), 3'd3, 8'd0, BURST_INCR, bytes, 1, resp);
  value  = (bytes.size() == 8) ? {bytes[3], bytes[2], bytes[1], bytes[0]} : 'x;
  second = (bytes.size() == 8) ? {bytes[7], bytes[6], bytes[5], bytes[4]} : 'x;
  if (value !== ID_VALUE || second !== config_value || resp[0] != RESP_OKAY)
    tb_error($sformatf("64-bit read of ID and CONFIG: %h %h", value, second));
  host.read(WINDOW_BASE | 32'(CTRL_BOOT_ADDR), 3'd3, 8'd7, BURST_INCR, bytes, 1, resp);
  for (int h = 0; h < 16; h++) begin
    value = (bytes.size() == 64) ? {bytes[4*h+3], bytes[4*h+2], bytes[4*h+1], bytes[4*h]} : 'x;
    if (value !== ((h == 3) ? 32'h8000_AB00 : 32'h8000_0000 + 32'(h << 8)))
      tb_error($sformatf("burst read of BOOT_ADDR[%0d]: %h", h, value));
  end

  // Exclusive access answers OKAY
  host.read(WINDOW_BASE | 32'(CTRL_ID), 3'd2, 8'd0, BURST_INCR, bytes, 2, resp, 1);
  if (resp.size() != 1 || resp[0] != RESP_OKAY) tb_error("exclusive read not answered OKAY");
  for (int h = 0; h < 16; h++) host.write32(CTRL_BOOT_ADDR + 20'(4 * h), 0);
  expect_reg(CTRL_FETCH_EN, 0, '1, "FETCH_EN at the end");
endtask

// HOST SCRATCHPAD BURSTS
// Eight threads with their own IDs and 4 KiB areas issue random bursts of
// every size and burst type, a quarter of the writes with sparse strobes,
// and compare reads with what they wrote.
task automatic host_burst_thread(int id, logic [31:0] base, int ops);
  logic [7:0] shadow[logic [31:0]];
  tb_rng r;
  logic [7:0] init[$];
  r = new(seed * 101 + id);
  for (int k = 0; k < 4096; k++) init.push_back(8'(r.next()));
  host.write_block(base[19:0], init);
  for (int k = 0; k < 4096; k++) shadow[WINDOW_BASE|base+k] = init[k];
  for (int op = 0; op < ops; op++) begin
    logic [2:0] size;
    logic [1:0] burst;
    logic [7:0] len;
    logic [31:0] a;
    logic [7:0] bytes[$];
    logic [7:0] got[$];
    logic [1:0] resp;
    logic [1:0] resps[$];
    bit lock;
    int n;
    size = 3'(r.below(4));
    burst = 2'(r.below(3));
    n = 1 << size;
    case (burst)
      BURST_WRAP: len = 8'((2 << r.below(4)) - 1);
      default: len = 8'(r.below(16));
    endcase
    a = (WINDOW_BASE | base) + 32'(r.below(4096 - 16 * 8)) & ~(32'(n) - 1);
    lock = r.percent(5);
    if (r.percent(50)) begin
      bit enables[$];
      bit sparse;
      sparse = r.percent(25);
      for (int k = 0; k < n * (int'(len) + 1); k++) begin
        bytes.push_back(8'(r.next()));
        enables.push_back(sparse ? r.percent(50) : 1'b1);
      end
      host.write_strobed(a, size, len, burst, bytes, enables, id, resp, lock);
      if (resp != RESP_OKAY)
        tb_error($sformatf(
                 "host write %h size %0d len %0d burst %0d: resp %0d", a, size, len + 1, burst, resp
                 ));
      for (int beat = 0; beat <= int'(len); beat++) begin
        logic [31:0] ba;
        ba = beat_addr(a, size, len, burst, beat) & ~(32'(n) - 1);
        for (int k = 0; k < n; k++) if (enables[beat*n+k]) shadow[ba+k] = bytes[beat*n+k];
      end
    end else begin
      host.read(a, size, len, burst, got, id, resps, lock);
      foreach (resps[k])
      if (resps[k] != RESP_OKAY)
        tb_error($sformatf("host read %h size %0d burst %0d: resp %0d", a, size, burst, resps[k]));
      if (resps.size() != int'(len) + 1)
        tb_error($sformatf("host read %h: %0d beats for length %0d", a, resps.size(), len + 1));
      for (int beat = 0; beat <= int'(len) && got.size() == n * (int'(len) + 1); beat++) begin
        logic [31:0] ba;
        ba = beat_addr(a, size, len, burst, beat) & ~(32'(n) - 1);
        for (int k = 0; k < n; k++)
        if (got[beat*n+k] !== shadow[ba+k])
          tb_error($sformatf(
                   "host read %h size %0d burst %0d beat %0d byte %0d: %h, expected %h",
                   a,
                   size,
                   burst,
                   beat,
                   k,
                   got[beat*n+k],
                   shadow[ba+k]
                   ));
      end
    end
  end
endtask

task automatic test_host_bursts();
  int ops;
  ops = 200;
  void'($value$plusargs("ops=%d", ops));
  fork
    host_burst_thread(8, 32'h4_0000, ops);
    host_burst_thread(9, 32'h4_1000, ops);
    host_burst_thread(10, 32'h4_2000, ops);
    host_burst_thread(11, 32'h4_3000, ops);
    host_burst_thread(12, 32'h4_4000, ops);
    host_burst_thread(13, 32'h4_5000, ops);
    host_burst_thread(14, 32'h4_6000, ops);
    host_burst_thread(15, 32'h4_7000, ops);
  join
  tb_info($sformatf("host responses %0d", host.responses));
endtask

// MAPPING PROBES
// After the program, every probe arms an injection on the bank the model
// names for a word and checks that the word's next RAM write used it and that
// ECC_LAST_ADDR reports the model's row and bank.
task automatic test_addr_probe();
  logic [31:0] value, got, count_before, count_after, last;
  bit applied;
  if (hex_path != "") run_program();
  else begin
    write_regions();
    write_fills();
  end
  foreach (probe_addr[i]) begin
    value = ~probe_addr[i];
    host.read32(CTRL_ECC_CE_COUNT, count_before);
    inject_word(probe_addr[i], value, 32'h1 << (i % 32), 7'd0, applied);
    if (!applied) continue;
    host.read32(probe_addr[i][19:0], got);
    host.read32(CTRL_ECC_CE_COUNT, count_after);
    host.read32(CTRL_ECC_LAST_ADDR, last);
    if (got !== value)
      tb_error($sformatf("probe %h: read %h, expected %h", probe_addr[i], got, value));
    if (count_after != count_before + 1)
      tb_error($sformatf(
               "probe %h: ECC_CE_COUNT %0d -> %0d", probe_addr[i], count_before, count_after));
    if (last !== 32'((probe_row[i] << 5) | probe_bank[i]))
      tb_error($sformatf(
               "probe %h: ECC_LAST_ADDR %h, model row %0d bank %0d",
               probe_addr[i],
               last,
               probe_row[i],
               probe_bank[i]
               ));
    // Rewrite the word so the probe leaves no error behind.
    host.write32(probe_addr[i][19:0], value);
  end
  host.write32(CTRL_ERR_STATUS, 32'h7);
  tb_info($sformatf("%0d mapping probes", probe_addr.size()));
endtask

// SECDED AT THE PORTS
task automatic test_secded();
  logic [31:0] a, value, got, status, count;
  bit applied;
  logic [1:0] r;
  if (probe_addr.size() < 4) begin
    tb_error("secded needs four probe words from the model");
    return;
  end
  write_regions();
  host.write32(CTRL_ERR_IRQ_EN, 32'h3);

  // Single data bit: corrected, counted, reported
  a = probe_addr[0];
  inject_word(a, 32'hCAFE_0001, 32'h0000_0100, 7'd0, applied);
  host.read32(a[19:0], got);
  if (got !== 32'hCAFE_0001) tb_error($sformatf("single data bit at %h: read %h", a, got));
  expect_reg(CTRL_ECC_CE_COUNT, 1, '1, "after one correction");
  expect_reg(CTRL_ERR_STATUS, 32'h1, 32'h7, "after one correction");
  expect_reg(CTRL_ECC_LAST_ADDR, 32'((probe_row[0] << 5) | probe_bank[0]), '1,
             "after one correction");
  if (irq_host_err !== 1'b1) tb_error("irq_host_err low with ERR_STATUS[0] enabled");
  host.write32(CTRL_ERR_STATUS, 32'h1);
  expect_reg(CTRL_ERR_STATUS, 0, 32'h7, "after W1C");
  repeat (2) @(posedge clk);
  if (irq_host_err !== 1'b0) tb_error("irq_host_err high after W1C");

  // Single check bit
  a = probe_addr[1];
  inject_word(a, 32'h1234_5678, 32'h0, 7'h10, applied);
  host.read32(a[19:0], got);
  if (got !== 32'h1234_5678) tb_error($sformatf("single check bit at %h: read %h", a, got));
  expect_reg(CTRL_ECC_CE_COUNT, 2, '1, "after a check-bit correction");

  // A newer write is never overwritten by a correction
  a = probe_addr[2];
  inject_word(a, 32'h0BAD_BEEF, 32'h8000_0000, 7'd0, applied);
  host.read32(a[19:0], got);
  host.write32(a[19:0], 32'h600D_0002);
  host.read32(a[19:0], got);
  if (got !== 32'h600D_0002) tb_error($sformatf("newer write at %h: read %h", a, got));
  repeat (50) @(posedge clk);
  host.read32(a[19:0], got);
  if (got !== 32'h600D_0002) tb_error($sformatf("newer write at %h after drain: read %h", a, got));

  // Two data bits: SLVERR, counted, sticky under a sub-word write
  a = probe_addr[3];
  host.write32(CTRL_ERR_STATUS, 32'h7);
  inject_word(a, 32'h5555_AAAA, 32'h0000_0011, 7'd0, applied);
  host.read32(a[19:0], got, RESP_SLVERR);
  expect_reg(CTRL_ECC_UE_COUNT, 1, '1, "after one uncorrectable read");
  expect_reg(CTRL_ERR_STATUS, 32'h2, 32'h7, "after one uncorrectable read");
  expect_reg(CTRL_ECC_LAST_ADDR, 32'((probe_row[3] << 5) | probe_bank[3]), '1, "uncorrectable");
  if (irq_host_err !== 1'b1) tb_error("irq_host_err low with ERR_STATUS[1] enabled");
  host.write(WINDOW_BASE | a, 3'd0, 8'd0, BURST_INCR, '{8'h77}, 0, r);
  if (r != RESP_SLVERR) tb_error($sformatf("byte write over an uncorrectable word: resp %0d", r));
  host.read32(a[19:0], got, RESP_SLVERR);
  host.write32(a[19:0], 32'h0000_0003);
  host.read32(a[19:0], got);
  if (got !== 32'h3) tb_error($sformatf("full write over an uncorrectable word: read %h", got));
  host.write32(CTRL_ERR_STATUS, 32'h7);
  host.write32(CTRL_ERR_IRQ_EN, 0);
  expect_reg(CTRL_ERR_STATUS, 0, 32'h7, "at the end");
endtask

// RESET UNDER TRAFFIC
task automatic check_outputs_quiet(string when);
  if (s_axi.awready || s_axi.wready || s_axi.arready || s_axi.bvalid || s_axi.rvalid)
    tb_error($sformatf("s_axi READY or VALID high %s", when));
  if (m_axi.awvalid || m_axi.wvalid || m_axi.arvalid || m_axi.bready || m_axi.rready)
    tb_error($sformatf("m_axi READY or VALID high %s", when));
  if (irq_host_err || irq_host_dma != 0) tb_error($sformatf("host interrupt high %s", when));
endtask

task automatic reset_with_first_access(bit use_write, int delay);
  logic [31:0] value;
  int waited;
  // Wait until both ports have transfers in flight.
  repeat (delay) @(posedge clk);
  waited = 0;
  while ((host.outstanding() == 0 || mem.outstanding() == 0) && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (host.outstanding() == 0 || mem.outstanding() == 0)
    tb_error("no AXI transfer in flight on both ports before reset");
  tb_info($sformatf(
          "reset with %0d host and %0d memory transfers in flight",
          host.outstanding(),
          mem.outstanding()
          ));
  @(negedge clk);
  rst_n = 1'b0;
  repeat (3) @(negedge clk);
  for (int i = 0; i < 5; i++) begin
    @(posedge clk);
    #1 check_outputs_quiet("in reset");
  end
  host.gap = 0;
  fork
    if (use_write) host.write32(20'h7_E000, 32'hF1F5_7C1C);
    else host.read32(CTRL_ID, value);
  join_none
  @(negedge clk);
  rst_n = 1'b1;
  // The synchronizer holds the internal reset for the cycle in which rst_n
  // rises and the next one, and every output stays low in both.
  #1;
  for (int i = 0; i < 2; i++) begin
    if (s_axi.awready || s_axi.arready || s_axi.wready || s_axi.bvalid || s_axi.rvalid
        || m_axi.arvalid || m_axi.awvalid || m_axi.wvalid)
      tb_error($sformatf("READY or VALID high in synchronizer cycle %0d after reset release", i));
    @(negedge clk);
  end
  wait fork;
  host.gap = 10;
  if (use_write) begin
    if (host.aw_accept_cycle - host.rise_cycle != 2)
      tb_error($sformatf(
               "first AW accepted %0d cycles after reset release, expected 2",
               host.aw_accept_cycle - host.rise_cycle
               ));
    host.read32(20'h7_E000, value);
    if (value !== 32'hF1F5_7C1C) tb_error($sformatf("first write after reset read back %h", value));
  end else begin
    if (host.ar_accept_cycle - host.rise_cycle != 2)
      tb_error($sformatf(
               "first AR accepted %0d cycles after reset release, expected 2",
               host.ar_accept_cycle - host.rise_cycle
               ));
    if (value !== ID_VALUE) tb_error($sformatf("first read after reset returned %h", value));
  end
endtask

task automatic test_reset();
  logic [ 7:0] keep  [$];
  logic [31:0] value;
  // Words that reset must not change
  for (int k = 0; k < 64; k++) keep.push_back(8'(k * 37 + 11));
  host.write_block(20'h7_D000, keep);
  repeat (100) @(posedge clk);

  for (int round = 0; round < 2; round++) begin
    tb_info($sformatf("reset round %0d", round));
    start_program();
    fork
      host_traffic_loop();
    join_none
    reset_with_first_access(round == 1, 300 + 97 * round);
    program_done = 1;
    disable fork;
    expect_reg(CTRL_FETCH_EN, 0, '1, "FETCH_EN after reset");
    expect_reg(CTRL_ERR_STATUS, 0, '1, "ERR_STATUS after reset");
    expect_reg(SYNC_MTIMECMP, 32'hFFFF_FFFF, '1, "MTIMECMP after reset");
    for (int k = 0; k < 16; k++) begin
      host.read32(20'h7_D000 + 20'(4 * k), value);
      if (value !== {keep[4*k+3], keep[4*k+2], keep[4*k+1], keep[4*k]})
        tb_error($sformatf("word %0d changed by reset: %h", k, value));
    end
  end

  // The cluster runs a program again second the resets.
  mem.clear_log();
  run_program();
endtask

// RESET BETWEEN CLOCK EDGES
// The reset_words program keeps every bank busy with full-word stores, loads, halfword stores
// and AMOs on tagged words, and the host adds its bursts. rst_n falls at a different point of
// the cycle in each round. The hart words must keep their tags, the loaded rows and the words
// nobody writes must not change, and the AMO counts must not fall.
localparam logic [19:0] EDGE_WORDS = 20'h4_0000;
localparam int EDGE_WORD_COUNT = 2048;
localparam logic [19:0] EDGE_KEEP = 20'h5_0000;
localparam int EDGE_KEEP_COUNT = 1024;
logic [15:0] edge_amo_count[EDGE_WORD_COUNT];

function automatic logic [31:0] edge_keep_value(int k);
  return 32'h9E37_79B9 * 32'(k + 1) ^ 32'(seed);
endfunction

task automatic edge_words_init();
  logic [7:0] bytes[$];
  for (int k = 0; k < EDGE_WORD_COUNT; k++) begin
    logic [31:0] offset;
    offset = 32'(EDGE_WORDS) + 32'(4 * k);
    for (int b = 0; b < 4; b++) bytes.push_back(b < 2 ? 8'h00 : 8'(offset[17:2] >> (8 * (b - 2))));
    edge_amo_count[k] = 0;
  end
  host.write_block(EDGE_WORDS, bytes);
  bytes.delete();
  for (int k = 0; k < EDGE_KEEP_COUNT; k++) begin
    logic [31:0] value;
    value = edge_keep_value(k);
    for (int b = 0; b < 4; b++) bytes.push_back(value[8*b+:8]);
  end
  host.write_block(EDGE_KEEP, bytes);
endtask

// Reads count words from offset in 128-byte bursts.
task automatic edge_read(logic [19:0] offset, int count, output logic [31:0] words[$]);
  words.delete();
  for (int a = 0; a < 4 * count; a += 128) begin
    logic [7:0] bytes[$];
    logic [1:0] resp[$];
    host.read(WINDOW_BASE | 32'(offset) | 32'(a), 3'd3, 8'd15, BURST_INCR, bytes, 2, resp);
    foreach (resp[k])
    if (resp[k] != RESP_OKAY)
      tb_error($sformatf("read of %h after reset: resp %0d", 32'(offset) + 32'(a), resp[k]));
    for (int k = 0; k < 32; k++)
    words.push_back(
        bytes.size() >= 4 * k + 4 ? {bytes[4*k+3], bytes[4*k+2], bytes[4*k+1], bytes[4*k]} : 'x);
  end
endtask

// Checks the hart words and the untouched words; passes bounds the count of any word.
task automatic edge_words_check(int round, longint unsigned passes);
  logic [31:0] words[$];
  int bad;
  bad = 0;
  edge_read(EDGE_WORDS, EDGE_WORD_COUNT, words);
  for (int k = 0; k < EDGE_WORD_COUNT; k++) begin
    logic [31:0] offset;
    logic [15:0] tag;
    logic [15:0] count;
    int kind;
    offset = 32'(EDGE_WORDS) + 32'(4 * k);
    tag = offset[17:2];
    kind = (k / 32) % 4;
    count = words[k][15:0];
    if (words[k][31:16] !== tag || (kind == 1 && count !== 0) || longint'(count) > passes
        || (kind == 3 && count < edge_amo_count[k])) begin
      bad++;
      tb_error($sformatf(
               "round %0d: word %h (%s) reads %h after reset, tag %h, count bound %0d, last AMO count %0d",
               round,
               offset,
               kind == 0 ? "stored" : kind == 1 ? "loaded" : kind == 2 ? "halfword" : "AMO",
               words[k],
               tag,
               passes,
               edge_amo_count[k]
               ));
    end
    if (kind == 3) edge_amo_count[k] = count;
  end
  edge_read(EDGE_KEEP, EDGE_KEEP_COUNT, words);
  for (int k = 0; k < EDGE_KEEP_COUNT; k++)
    if (words[k] !== edge_keep_value(k)) begin
      bad++;
      tb_error($sformatf(
               "round %0d: unwritten word %h reads %h after reset, written as %h",
               round,
               32'(EDGE_KEEP) + 32'(4 * k),
               words[k],
               edge_keep_value(
                   k
               )
               ));
    end
  tb_info($sformatf(
          "round %0d: %0d words checked after reset, %0d wrong",
          round,
          EDGE_WORD_COUNT + EDGE_KEEP_COUNT,
          bad
          ));
endtask

// Drops rst_n offset time units after a rising edge and checks the outputs right after the
// fall, at each edge in reset and after it, then releases rst_n with a host access waiting.
task automatic reset_between_edges(int offset, bit use_write, output int busy_banks);
  logic [31:0] value;
  @(posedge clk);
  #(offset);
  busy_banks = wfifo_busy_banks;
  rst_n = 1'b0;
  if (offset < 9) begin
    #1 check_outputs_quiet("one time unit after the fall of rst_n");
  end
  for (int i = 0; i < 5; i++) begin
    @(posedge clk);
    check_outputs_quiet("at a clock edge in reset");
    #1 check_outputs_quiet("in reset");
  end
  host.gap = 0;
  fork
    if (use_write) host.write32(20'h7_E000, 32'h5EED_0000 | 32'(offset));
    else host.read32(CTRL_ID, value);
  join_none
  @(negedge clk);
  rst_n = 1'b1;
  #1;
  for (int i = 0; i < 2; i++) begin
    if (s_axi.awready || s_axi.arready || s_axi.wready || s_axi.bvalid || s_axi.rvalid
        || m_axi.arvalid || m_axi.awvalid || m_axi.wvalid || irq_host_err || irq_host_dma != 0)
      tb_error($sformatf("output high in synchronizer cycle %0d after reset release", i));
    @(negedge clk);
  end
  wait fork;
  host.gap = 10;
  if (use_write) begin
    if (host.aw_accept_cycle - host.rise_cycle != 2)
      tb_error($sformatf(
               "first AW accepted %0d cycles after reset release, expected 2",
               host.aw_accept_cycle - host.rise_cycle
               ));
    host.read32(20'h7_E000, value);
    if (value !== (32'h5EED_0000 | 32'(offset)))
      tb_error($sformatf("first write after reset read back %h", value));
  end else begin
    if (host.ar_accept_cycle - host.rise_cycle != 2)
      tb_error($sformatf(
               "first AR accepted %0d cycles after reset release, expected 2",
               host.ar_accept_cycle - host.rise_cycle
               ));
    if (value !== ID_VALUE) tb_error($sformatf("first read after reset returned %h", value));
  end
endtask

task automatic test_reset_edge_ram();
  // Fall times after a rising edge, in tenths of the period (0.3 to 2.7 ns at 333 MHz)
  int offsets[5] = '{1, 3, 7, 9, 4};
  int busy_rounds;
  longint unsigned start;
  busy_rounds = 0;
  edge_words_init();
  start = cycle;
  foreach (offsets[round]) begin
    int busy_banks;
    start_program();
    fork
      host_traffic_loop();
    join_none
    repeat (1500 + 173 * round) @(posedge clk);
    reset_between_edges(offsets[round], round % 2 == 1, busy_banks);
    wait fork;
    program_done = 1;
    tb_info($sformatf(
            "round %0d: rst_n fell %0d tenths of a period after an edge, %0d banks with a queued write",
            round,
            offsets[round],
            busy_banks
            ));
    if (busy_banks > 0) busy_rounds++;
    expect_reg(CTRL_FETCH_EN, 0, '1, "FETCH_EN after reset");
    // A pass of a hart takes more than one cycle, so the count never exceeds the cycles run.
    edge_words_check(round, cycle - start);
  end
  if (busy_rounds == 0) tb_error("no bank held a queued write when rst_n fell");
endtask
