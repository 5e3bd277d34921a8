// DMA MONITORS
bind tri_dma tri_dma_abort_mon u_tb_dma_abort_mon (
    .clk(clk),
    .rst_n(rst_n),
    .s_reg_valid(s_reg_valid),
    .s_reg_write(s_reg_write),
    .s_reg_be(s_reg_be),
    .s_reg_addr(s_reg_addr),
    .s_reg_wdata(s_reg_wdata)
);

bind tri_bank_wfifo tri_wfifo_mon u_tb_wfifo_mon (
    .clk(clk),
    .rst_n(rst_n),
    .corr_taken(corr_taken),
    .valid_reg(valid_reg)
);

bind tri_dma tri_dma_quad_mon u_tb_dma_quad_mon (
    .clk(clk),
    .rst_n(rst_n),
    .m_quad_valid(m_quad_valid),
    .m_quad_ready(m_quad_ready),
    .m_quad_lane_valid(m_quad_lane_valid),
    .m_quad_req(m_quad_req),
    .s_sys_rsp_valid(s_sys_rsp_valid),
    .s_sys_rsp(s_sys_rsp)
);

// Bulk heads of every bank arbiter; head 3 is the system node lane
bind tri_xbar_bank_arb tri_bulk_wait_mon #(
    .NUM_BULK (NUM_BULK),
    .NODE_HEAD(3)
) u_tb_bulk_wait_mon (
    .clk(clk),
    .rst_n(rst_n),
    .bank_ready(bank_ready),
    .bulk_valid(bulk_valid),
    .bulk_grant(bulk_grant)
);

// Scalar grants at the banks of each tile, logged for the census of +grant_census
bind tri_tilexbar tri_grant_mon #(
    .TILE_ID(TILE_ID)
) u_tb_grant_mon (
    .clk(clk),
    .rst_n(rst_n),
    .m_bank_req_valid(m_bank_req_valid),
    .m_bank_req_ready(m_bank_req_ready),
    .m_bank_req(m_bank_req)
);

// DMA READ BANDWIDTH
// Beats with a DMA read ID over the cycles from the first DMA AR handshake to
// the last DMA R beat, as seen on the cluster's AXI master.
localparam logic [3:0] DMA_READ_ID0 = 4'd4;
localparam logic [3:0] DMA_READ_ID1 = 4'd6;
longint unsigned dma_first_ar;
longint unsigned dma_last_r;
longint unsigned dma_read_beats;
bit dma_ar_seen;
// First R beat with an error per channel, and whether a quad of that channel
// was waiting for its lanes then
longint unsigned dma_rerr_cycle[2];
bit dma_rerr_quad_waiting[2];

always @(posedge clk) begin
  if (rst_n) begin
    if (m_axi.arvalid && m_axi.arready && (m_axi.arid == DMA_READ_ID0 || m_axi.arid == DMA_READ_ID1)
        && !dma_ar_seen) begin
      dma_ar_seen  = 1;
      dma_first_ar = cycle;
    end
    if (m_axi.rvalid && m_axi.rready && (m_axi.rid == DMA_READ_ID0 || m_axi.rid == DMA_READ_ID1))
    begin
      dma_read_beats++;
      dma_last_r = cycle;
      if (m_axi.rresp[1]) begin
        int c;
        c = (m_axi.rid == DMA_READ_ID1) ? 1 : 0;
        if (dma_rerr_cycle[c] == 0) begin
          dma_rerr_cycle[c] = cycle;
          dma_rerr_quad_waiting[c] = dma_quad_waiting_channel == c;
        end
      end
    end
  end
end

// DMA REGISTERS
localparam int DMA_DESC_PTR = 0;
localparam int DMA_CTRL = 1;
localparam int DMA_STATUS = 2;
localparam int DMA_CUR_DESC = 3;
localparam int DMA_IRQ_EN = 4;
localparam int DMA_IRQ_STATUS = 5;
localparam int DMA_CODE_OK = 1;
localparam int DMA_CODE_ABORTED = 8;

function automatic logic [19:0] dma_reg(int c, int word);
  return DMA + 20'(64 * c + 4 * word);
endfunction

task automatic dma_start(int c, logic [31:0] ptr);
  host.write32(dma_reg(c, DMA_IRQ_EN), 32'h3);
  host.write32(dma_reg(c, DMA_IRQ_STATUS), 32'h3);
  host.write32(dma_reg(c, DMA_DESC_PTR), ptr);
  host.write32(dma_reg(c, DMA_CTRL), 32'h1);
endtask

task automatic dma_wait(int c, longint unsigned limit, output logic [31:0] status);
  longint unsigned begin_cycle;
  begin_cycle = cycle;
  do begin
    repeat (100) @(posedge clk);
    host.read32(dma_reg(c, DMA_STATUS), status);
  end while (status[0] && cycle - begin_cycle < limit);
  if (status[0]) tb_error($sformatf("DMA channel %0d still busy after %0d cycles", c, limit));
endtask

// Final registers of a channel against the model's end of chain
task automatic dma_check_done(int c, logic [31:0] status);
  logic [31:0] cur, irq_status;
  if (dma_done_code[c] < 0) begin
    tb_error($sformatf("no model result for DMA channel %0d", c));
    return;
  end
  host.read32(dma_reg(c, DMA_CUR_DESC), cur);
  host.read32(dma_reg(c, DMA_IRQ_STATUS), irq_status);
  if (int'(status[15:8]) != dma_done_code[c] || status[1:0] != 0)
    tb_error($sformatf("DMA channel %0d STATUS %h, expected code %0d", c, status, dma_done_code[c]));
  if (cur != dma_done_ptr[c])
    tb_error($sformatf("DMA channel %0d CUR_DESC %h, expected %h", c, cur, dma_done_ptr[c]));
  if (irq_status[1:0] != {dma_done_code[c] != DMA_CODE_OK, dma_done_irq[c]})
    tb_error($sformatf("DMA channel %0d IRQ_STATUS %h", c, irq_status));
  if (irq_host_dma[c] !== |irq_status[1:0])
    tb_error($sformatf("irq_host_dma[%0d] %b with IRQ_STATUS %h", c, irq_host_dma[c], irq_status));
endtask

// Starts every chain of the model's list at once and waits for all of them
task automatic dma_run_chains();
  logic [31:0] status;
  longint unsigned begin_cycle;
  begin_cycle = cycle;
  foreach (dma_start_channel[i]) dma_start(dma_start_channel[i], dma_start_ptr[i]);
  foreach (dma_start_channel[i]) begin
    dma_wait(dma_start_channel[i], 400000, status);
    if (!status[0]) begin
      tb_info($sformatf("DMA channel %0d seen idle", dma_start_channel[i]));
      dma_check_done(dma_start_channel[i], status);
    end
  end
  tb_info($sformatf("DMA chains done on %0d channels, started at cycle %0d",
                    dma_start_channel.size(), begin_cycle));
endtask

task automatic check_ext();
  int mismatches;
  mismatches = 0;
  foreach (exp_ext_addr[i]) begin
    logic [31:0] got;
    got = mem.read_word(exp_ext_addr[i]);
    if (got !== exp_ext_value[i]) begin
      mismatches++;
      tb_error($sformatf("external word %h: %h, expected %h", exp_ext_addr[i], got, exp_ext_value[i]));
    end
  end
  tb_info($sformatf("checked %0d external words against the model, %0d mismatches",
                    exp_ext_addr.size(), mismatches));
endtask

// Words of an interrupted descriptor: every byte old or new
task automatic check_either();
  int mismatches;
  mismatches = 0;
  foreach (either_addr[i]) begin
    logic [31:0] got;
    if (either_ext[i]) got = mem.read_word(either_addr[i]);
    else host.read32(either_addr[i][19:0], got);
    for (int k = 0; k < 4; k++) begin
      if (got[8*k+:8] !== either_old[i][8*k+:8] && got[8*k+:8] !== either_new[i][8*k+:8]) begin
        mismatches++;
        tb_error($sformatf("%s byte %h: %h, neither old %h nor new %h",
                           either_ext[i] ? "external" : "scratchpad", either_addr[i] + k,
                           got[8*k+:8], either_old[i][8*k+:8], either_new[i][8*k+:8]));
      end
    end
  end
  if (either_addr.size() > 0)
    tb_info($sformatf("checked %0d words of interrupted descriptors (old or new bytes), %0d mismatches",
                      either_addr.size(), mismatches));
endtask

// Read quads of both channels: words that came back out of lane order, and
// cycles with read responses from all four tiles
task automatic report_quads(bit required);
  for (int c = 0; c < 2; c++) begin
    if (dma_quad_reads[c] == 0) continue;
    $display("QUADS DMA channel %0d: %0d read quads, %0d with a word before a lower lane's, %0d in reverse lane order, %0d cycles with read responses from all four tiles",
             c, dma_quad_reads[c], dma_quad_disordered[c], dma_quad_reversed[c],
             dma_four_tile_cycles[c]);
  end
  if (dma_quad_waiting_cycles > 0)
    $display("QUADS DMA departures: a quad left in %0d of %0d cycles with a quad waiting, %0.1f%%",
             dma_quad_departures, dma_quad_waiting_cycles,
             100.0 * real'(dma_quad_departures) / real'(dma_quad_waiting_cycles));
  if (required) begin
    for (int c = 0; c < 2; c++) begin
      if (dma_quad_reads[c] == 0) continue;
      $display("QUADS DMA channel %0d: read quads granted from cycle %0d to %0d, %0.2f per cycle",
               c, dma_read_first_grant[c], dma_read_last_grant[c],
               real'(dma_quad_reads[c]) / real'(dma_read_last_grant[c] - dma_read_first_grant[c] + 1));
      for (int t = 0; t < 4; t++) begin
        string line;
        line = $sformatf("QUADS DMA channel %0d tile %0d: word latency min/mean/max", c, t);
        for (int l = 0; l < 4; l++) begin
          if (dma_word_latency_count[c][t][l] == 0) line = {line, $sformatf(", lane %0d none", l)};
          else
            line = {line, $sformatf(", lane %0d %0d/%0.1f/%0d", l, dma_word_latency_min[c][t][l],
                                    real'(dma_word_latency_sum[c][t][l])
                                    / real'(dma_word_latency_count[c][t][l]),
                                    dma_word_latency_max[c][t][l])};
        end
        $display("%s", line);
      end
    end
    if (dma_quad_reversed[0] + dma_quad_reversed[1] == 0)
      tb_error("no DMA read quad had its words return in reverse lane order");
    if (dma_four_tile_cycles[0] + dma_four_tile_cycles[1] == 0)
      tb_error("no cycle had DMA read responses from all four tiles");
  end
endtask

// Waits of the bulk heads in ready cycles, against the bounds of the lower
// tier (+bulk_wait_bound) and of the system node lane (+node_wait_bound)
task automatic report_bulk_wait();
  int bound;
  int node_bound;
  if (!$value$plusargs("bulk_wait_bound=%d", bound)) return;
  if (!$value$plusargs("node_wait_bound=%d", node_bound)) begin
    tb_error("no bound for the system node lane");
    return;
  end
  $display("LATENCY bulk heads below the system node lane: worst wait %0d ready cycles (bound %0d)",
           bulk_lower_wait_max, bound);
  $display("LATENCY system node lane: worst wait %0d ready cycles (bound %0d), %0d of its grants over a waiting lower head",
           bulk_node_wait_max, node_bound, bulk_node_over_lower);
  if (bulk_lower_wait_max > bound)
    tb_error($sformatf("a lower bulk head waited %0d ready cycles, bound %0d", bulk_lower_wait_max,
                       bound));
  if (bulk_node_wait_max > node_bound)
    tb_error($sformatf("the system node lane waited %0d ready cycles, bound %0d", bulk_node_wait_max,
                       node_bound));
  if (bulk_node_over_lower == 0) tb_error("the system node lane never met a waiting lower bulk head");
endtask

// SCALAR GRANT CENSUS
// Scalar grants at the banks of census_tile over the bandwidth window, per
// bank and hart and per word. With +census_syms (the program's nm -n table)
// the words are named by the data symbol below them, and +census_sync lists
// the symbols of the barrier and decision words, whose share is printed.
localparam int CENSUS_TOP_WORDS = 12;
localparam logic [31:0] CENSUS_SYMBOL_REACH = 32'h1000;  // farthest a word is named after a symbol
localparam logic [31:0] CENSUS_STACK_REACH = 32'h8000;  // stack words below __stack_top

logic [31:0] census_sym_addr[$];
string census_sym_name[$];

task automatic census_read_symbols(string path);
  int fd;
  string line;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    tb_error($sformatf("census: cannot open the symbol table %s", path));
    return;
  end
  while ($fgets(line, fd) > 0) begin
    logic [31:0] a;
    string kind, name;
    if (line.len() > 0 && line.getc(0) == " ") continue;  // undefined
    if ($sscanf(line, "%h %s %s", a, kind, name) != 3) begin
      tb_error($sformatf("census: unparsed symbol line '%s'", line));
      continue;
    end
    if (a[31:19] != WINDOW_BASE[31:19]) continue;
    census_sym_addr.push_back(a);
    census_sym_name.push_back(name);
  end
  $fclose(fd);
  if (census_sym_addr.size() == 0) tb_error($sformatf("census: no window symbol in %s", path));
endtask

// Nearest symbol at or below the word, or the stack top above it, "" if none is near
function automatic string census_symbol(logic [31:0] addr, output string base);
  int best;
  best = -1;
  base = "";
  foreach (census_sym_addr[i])
  if (census_sym_addr[i] <= addr && (best < 0 || census_sym_addr[i] >= census_sym_addr[best]))
    best = i;
  foreach (census_sym_addr[i])
  if (census_sym_name[i] == "__stack_top" && addr < census_sym_addr[i]
      && census_sym_addr[i] - addr <= CENSUS_STACK_REACH) begin
    base = "__stack_top";
    return $sformatf("__stack_top-0x%0h", census_sym_addr[i] - addr);
  end
  if (best < 0 || addr - census_sym_addr[best] >= CENSUS_SYMBOL_REACH) return "";
  base = census_sym_name[best];
  if (addr == census_sym_addr[best]) return base;
  return $sformatf("%s+0x%0h", base, addr - census_sym_addr[best]);
endfunction

typedef struct {
  longint unsigned grants;
  longint unsigned loads;
  longint unsigned stores;
  longint unsigned amos;
  logic [15:0] harts;
} census_word_t;

function automatic string census_harts(logic [15:0] mask);
  int n;
  n = $countones(mask);
  return $sformatf("%0d harts (%h)", n, mask);
endfunction

task automatic report_census();
  string path;
  string sync_list;
  string sync_names[$];
  longint unsigned first, last, span;
  longint unsigned total;
  longint unsigned bank_grants[8];
  longint unsigned bank_hart[8][16];
  census_word_t words[logic [31:0]];
  longint unsigned symbol_grants[string];
  logic [15:0] symbol_harts[string];
  logic [31:0] order[$];
  bit named;
  if (!$test$plusargs("grant_census")) return;
  census_on = 0;
  if (!dma_ar_seen || dma_read_beats == 0) begin
    tb_error("census: no DMA read seen, so no window");
    return;
  end
  first = dma_first_ar;
  last = dma_last_r;
  span = last - first + 1;
  named = $value$plusargs("census_syms=%s", path);
  if (named) census_read_symbols(path);

  total = 0;
  for (int b = 0; b < 8; b++) begin
    bank_grants[b] = 0;
    for (int h = 0; h < 16; h++) bank_hart[b][h] = 0;
  end
  foreach (census_grants[i]) begin
    grant_t g;
    int b;
    g = census_grants[i];
    if (g.cycle < first || g.cycle > last) continue;
    b = g.bank % 8;
    total++;
    bank_grants[b]++;
    bank_hart[b][g.hart]++;
    if (!words.exists(g.addr)) words[g.addr] = '{default: 0};
    words[g.addr].grants++;
    words[g.addr].harts[g.hart] = 1'b1;
    if (g.op == `TRI_OP_READ) words[g.addr].loads++;
    else if (g.op == `TRI_OP_WRITE) words[g.addr].stores++;
    else words[g.addr].amos++;
  end

  // Per bank
  $display("CENSUS tile %0d scalar grants from the first DMA AR to the last DMA R beat (cycles %0d to %0d, %0d cycles): %0d",
           census_tile, first, last, span, total);
  for (int b = 0; b < 8; b++) begin
    string line;
    line = $sformatf("CENSUS bank %0d: %0d scalar grants, in %0.1f%% of cycles, by hart 0 to 15:",
                     8 * census_tile + b, bank_grants[b], 100.0 * real'(bank_grants[b]) / real'(span));
    for (int h = 0; h < 16; h++) line = {line, $sformatf(" %0d", bank_hart[b][h])};
    $display("%s", line);
  end
  if (total == 0) begin
    tb_error("census: no scalar grant in the window");
    return;
  end

  // Busiest words
  foreach (words[a]) order.push_back(a);
  for (int k = 0; k < CENSUS_TOP_WORDS && k < order.size(); k++) begin
    int best;
    string name, base;
    best = k;
    for (int i = k + 1; i < order.size(); i++)
    if (words[order[i]].grants > words[order[best]].grants) best = i;
    if (best != k) begin
      logic [31:0] t;
      t = order[k];
      order[k] = order[best];
      order[best] = t;
    end
    name = named ? census_symbol(order[k], base) : "";
    $display("CENSUS word %h%s: %0d grants, %0.1f%%, %0d loads, %0d stores, %0d AMOs, %s",
             order[k], name == "" ? "" : {" ", name}, words[order[k]].grants,
             100.0 * real'(words[order[k]].grants) / real'(total), words[order[k]].loads,
             words[order[k]].stores, words[order[k]].amos, census_harts(words[order[k]].harts));
  end
  if (!named) return;

  // Per symbol, and per 4 KiB page for the words no symbol names
  foreach (words[a]) begin
    string name, base;
    name = census_symbol(a, base);
    if (base == "") base = $sformatf("page %h (no symbol)", a & ~32'hFFF);
    else base = {"symbol ", base};
    if (!symbol_grants.exists(base)) begin
      symbol_grants[base] = 0;
      symbol_harts[base]  = '0;
    end
    symbol_grants[base] += words[a].grants;
    symbol_harts[base] |= words[a].harts;
  end
  foreach (symbol_grants[name])
  $display("CENSUS %s: %0d grants, %0.1f%%, %s", name, symbol_grants[name],
           100.0 * real'(symbol_grants[name]) / real'(total), census_harts(symbol_harts[name]));

  // Barrier and decision words
  if ($value$plusargs("census_sync=%s", sync_list)) begin
    string item;
    longint unsigned sync;
    item = "";
    for (int i = 0; i <= sync_list.len(); i++) begin
      if (i == sync_list.len() || sync_list.getc(i) == ",") begin
        if (item != "") sync_names.push_back(item);
        item = "";
      end else begin
        item = {item, sync_list.substr(i, i)};
      end
    end
    sync = 0;
    foreach (sync_names[i]) begin
      bit found;
      found = 0;
      foreach (census_sym_name[k]) if (census_sym_name[k] == sync_names[i]) found = 1;
      if (!found) tb_error($sformatf("census: symbol %s is not in the program", sync_names[i]));
      if (symbol_grants.exists({"symbol ", sync_names[i]}))
        sync += symbol_grants[{"symbol ", sync_names[i]}];
    end
    $display("CENSUS barrier and decision words (%s): %0d of %0d scalar grants, %0.1f%%", sync_list,
             sync, total, 100.0 * real'(sync) / real'(total));
  end
endtask

// DMA read bandwidth against +bandwidth_target or +bandwidth_bound, or printed alone
// with +bandwidth_report
task automatic report_bandwidth(int target, int bound, bit report);
  longint unsigned span;
  real percent;
  if (target == 0 && bound == 0 && !report) return;
  span = dma_last_r - dma_first_ar + 1;
  if (dma_read_beats == 0) begin
    tb_error("no DMA read beat seen");
    return;
  end
  percent = 100.0 * real'(dma_read_beats) / real'(span);
  tb_info($sformatf("AXI read bursts in flight at most %0d (refills included)",
                    mem.max_reads_outstanding));
  if (target > 0) begin
    $display("BANDWIDTH DMA read: %0d beats over %0d cycles from the first AR, %0.1f%% (target %0d%%)",
             dma_read_beats, span, percent, target);
    if (percent < real'(target)) tb_error($sformatf("DMA read bandwidth %0.1f%% below %0d%%", percent, target));
  end
  if (target == 0 && bound == 0)
    $display("BANDWIDTH DMA read: %0d beats over %0d cycles from the first AR, %0.1f%% (no target)",
             dma_read_beats, span, percent);
  if (bound > 0) begin
    $display("BANDWIDTH DMA read: %0d beats over %0d cycles from the first AR, %0.1f%% (bound %0d%%)",
             dma_read_beats, span, percent, bound);
    if (percent > real'(bound) + 1.0)
      tb_error($sformatf("DMA read bandwidth %0.1f%% above the stated bound %0d%%", percent, bound));
  end
endtask

// DMA CHAINS UNDER CORE TRAFFIC
// The harts run their program until the stop word is set, which happens once
// every chain is done. Scratchpad words, external words and the channel
// registers are then compared with the model.
task automatic test_dma();
  int target;
  int bound;
  string workload;
  logic [19:0] start_word;
  bit wait_start;
  target = 0;
  bound  = 0;
  void'($value$plusargs("bandwidth_target=%d", target));
  void'($value$plusargs("bandwidth_bound=%d", bound));
  wait_start = $value$plusargs("dma_start_word=%h", start_word);
  if ($value$plusargs("workload=%s", workload)) begin
    case (workload)
      "vector": $display("WORKLOAD the harts run the vector interpolation kernel until the stop word");
      "scalar":
      $display("WORKLOAD the harts run the scalar load and store kernel (dma_kernel.S), since this build has no vector units");
      default: tb_error($sformatf("unknown workload %s", workload));
    endcase
  end
  if (dma_start_channel.size() == 0) begin
    tb_error("the expectation starts no DMA channel");
    return;
  end
  dma_ar_seen = 0;
  dma_read_beats = 0;
  dma_quad_waiting_cycles = 0;
  dma_quad_departures = 0;
  bulk_lower_wait_max = 0;
  bulk_node_wait_max = 0;
  bulk_node_over_lower = 0;
  census_grants.delete();
  census_tile = 0;
  census_on = $test$plusargs("grant_census");
  start_program();
  fork
    wait_program();
    if (host_traffic_on) host_traffic_loop();
    begin
      // The program sets the word once it is running its workload
      if (wait_start) begin
        logic [31:0] value;
        longint unsigned begin_cycle;
        begin_cycle = cycle;
        do begin
          repeat (200) @(posedge clk);
          host.read32(start_word, value);
        end while (value == 0 && cycle - begin_cycle < 400000);
        if (value == 0) tb_error("the program never set the DMA start word");
        tb_info("the program is running its workload, DMA chains start");
      end
      dma_run_chains();
      host.write32(MBOX_ARG, 32'h1);
    end
  join
  if (exp_word_addr.size() > 0) check_words();
  check_ext();
  check_either();
  report_monitors();
  report_quads($test$plusargs("check_quads"));
  report_bandwidth(target, bound, $test$plusargs("bandwidth_report"));
  report_bulk_wait();
  report_census();
endtask

// ABORT AGAINST A PENDING CORRECTION
// Channel 0 moves 32 rows of 16 bytes into the quads of banks 4 to 7 while
// the memory holds its read data. Hart 0 loads a word of bank 5 that carries
// a single-bit error, which queues a correction behind the loads of the other
// harts, and then writes ABORT. The image, the status word and the corrected
// word are checked, and the channel is started again.
task automatic test_dma_abort_ecc();
  localparam logic [31:0] SRC = 32'h9000_0000;
  localparam int ROWS = 32;
  localparam logic [31:0] QUADS = WINDOW_BASE + 32'h10 + 32'd128 * 320;
  localparam logic [31:0] FLIPPED = WINDOW_BASE + 32'h14 + 32'd128 * 300;
  localparam logic [31:0] VALUE = 32'h1234_5678;
  localparam logic [31:0] DESC_PTR = 32'h5_F000;
  localparam logic [19:0] LOADED = MBOX_ARG + 20'h8;
  logic [7:0] old_bytes[logic [31:0]];
  logic [31:0] status, value, ce_count;
  longint unsigned begin_cycle;
  int held;
  int changed;
  bit applied;

  if (probe_addr.size() < 1 || dma_start_channel.size() == 0) begin
    tb_error("dma_abort_ecc needs the probe word and the restart chain from the model");
    return;
  end
  dma_abort_cycle[0] = 0;
  start_program();
  foreach (fill_addr[i])
  for (int k = 0; k < 4; k++) old_bytes[fill_addr[i]+k] = fill_value[i][8*k+:8];

  // Single-bit error on a word of bank 5
  host.write32(CTRL_ERR_STATUS, 32'h7);
  inject_word(FLIPPED, VALUE, 32'h0000_0008, 7'd0, applied);
  if (!applied) return;

  // Reads of the channel held in memory
  mem.hold(SRC, SRC + 16 * ROWS);
  dma_start(0, DESC_PTR);
  begin_cycle = cycle;
  while (mem.reads_pending_in(SRC, SRC + 16 * ROWS) < 4 && cycle - begin_cycle < 5000)
    @(posedge clk);

  // Hart 0 loads the word and aborts
  host.write32(MBOX_ARG + 20'h4, 32'h1);
  begin_cycle = cycle;
  while (dma_abort_cycle[0] == 0 && cycle - begin_cycle < 5000) @(posedge clk);
  held = mem.reads_pending_in(SRC, SRC + 16 * ROWS);
  $display("DMA abort performed at cycle %0d with %0d read bursts held, %0d banks with a queued correction",
           dma_abort_cycle[0], held, dma_abort_corr_banks[0]);
  if (dma_abort_cycle[0] == 0) tb_error("hart 0 never aborted the channel");
  if (held == 0) tb_error("no read burst was outstanding at the abort");
  if (dma_abort_corr_banks[0] == 0) tb_error("no correction was pending when the abort arrived");

  // The drain waits for the held reads
  repeat (50) @(posedge clk);
  host.read32(dma_reg(0, DMA_STATUS), status);
  if (status[1:0] != 2'b11) tb_error($sformatf("STATUS %h while reads are held after the abort", status));
  mem.release_hold();
  dma_wait(0, 20000, status);

  // Status word, registers and interrupt
  if (int'(status[15:8]) != DMA_CODE_ABORTED)
    tb_error($sformatf("STATUS %h after the abort, expected code %0d", status, DMA_CODE_ABORTED));
  host.read32(DESC_PTR[19:0] + 20'h1C, value);
  if (value != 32'(DMA_CODE_ABORTED)) tb_error($sformatf("DESC_STATUS %h after the abort", value));
  host.read32(dma_reg(0, DMA_CUR_DESC), value);
  if (value != DESC_PTR) tb_error($sformatf("CUR_DESC %h after the abort", value));
  host.read32(dma_reg(0, DMA_IRQ_STATUS), value);
  if (value[1:0] != 2'b10) tb_error($sformatf("IRQ_STATUS %h after the abort", value));
  if (irq_host_dma[0] !== 1'b1) tb_error("irq_host_dma[0] low after the abort");

  // Every destination byte old or new
  changed = 0;
  for (int r = 0; r < ROWS; r++) begin
    for (int w = 0; w < 4; w++) begin
      logic [31:0] a;
      a = QUADS + 32'(128 * r + 4 * w);
      host.read32(a[19:0], value);
      for (int k = 0; k < 4; k++) begin
        logic [7:0] old_value, new_value;
        old_value = old_bytes.exists(a + k) ? old_bytes[a+k] : 8'hxx;
        new_value = mem.read_byte(SRC + 32'(16 * r + 4 * w + k));
        if (value[8*k+:8] !== old_value && value[8*k+:8] !== new_value)
          tb_error($sformatf("byte %h after the abort: %h, old %h, new %h", a + k, value[8*k+:8],
                             old_value, new_value));
        if (value[8*k+:8] !== old_value) changed++;
      end
    end
  end
  tb_info($sformatf("%0d of %0d destination bytes written before the abort", changed, 16 * ROWS));

  // The corrected word
  host.read32(FLIPPED[19:0], value);
  if (value !== VALUE) tb_error($sformatf("corrected word %h reads %h, expected %h", FLIPPED, value, VALUE));
  host.read32(CTRL_ECC_CE_COUNT, ce_count);
  if (ce_count == 0) tb_error("no corrected read counted");
  host.read32(CTRL_ECC_UE_COUNT, value);
  if (value != 0) tb_error($sformatf("ECC_UE_COUNT %0d", value));
  tb_info($sformatf("ECC_CE_COUNT %0d", ce_count));

  // The channel starts again
  dma_run_chains();
  host.write32(MBOX_ARG, 32'h1);
  wait_program();
  host.read32(LOADED, value);
  if (value !== VALUE) tb_error($sformatf("hart 0 loaded %h from the flipped word, expected %h", value, VALUE));
  if (exp_word_addr.size() > 0) check_words();
  report_monitors();
endtask

// ERROR OR ABORT WHILE THE NEXT DESCRIPTOR WRITES
// The memory holds the B response of the first descriptor's last burst, so
// the chain's later bursts, which share its AXI ID, cannot be answered either.
// Once the second descriptor has write bursts accepted and the third has been
// read, the test lets the B go (SLVERR by the model's range) or first writes
// ABORT. Status words, registers and destination bytes are compared with the
// model, which gives every started descriptor its status in chain order.
task automatic test_dma_window();
  bit abort_mode;
  int c;
  int p;
  int key;
  int next_writes;
  longint unsigned begin_cycle;
  longint unsigned held_cycle;
  logic [31:0] status;
  abort_mode = $test$plusargs("window_abort");
  if (!window_set || dma_start_channel.size() != 1) begin
    tb_error("dma_window needs one chain and the window of the model");
    return;
  end
  c = dma_start_channel[0];
  p = probe_index(window_prefetch);
  if (p < 0) begin
    tb_error("no model bank for the prefetched descriptor");
    return;
  end
  key = (probe_bank[p] << 16) | probe_row[p];
  start_program();
  fork
    wait_program();
    begin
      mem.clear_log();
      mem.hold_b(window_hold_lo, window_hold_hi);
      dma_word_read_cycle[c].delete();
      dma_start(c, dma_start_ptr[0]);

      // The held burst, then the next descriptor's writes and the prefetch
      begin_cycle = cycle;
      while (mem.b_pending_in(window_hold_lo, window_hold_hi) == 0 && cycle - begin_cycle < 20000)
        @(posedge clk);
      held_cycle = cycle;
      if (mem.b_pending_in(window_hold_lo, window_hold_hi) == 0)
        tb_error("the first descriptor's last write burst never reached the memory");
      while ((mem.writes_in(window_next_lo, window_next_hi) < 2 || !dma_word_read_cycle[c].exists(key))
             && cycle - held_cycle < 5000)
        @(posedge clk);
      next_writes = mem.writes_in(window_next_lo, window_next_hi);
      $display("DMA window: last burst of the first descriptor held from cycle %0d, %0d write bursts of the next accepted, descriptor %h %s",
               held_cycle, next_writes, window_prefetch,
               dma_word_read_cycle[c].exists(key) ?
                   $sformatf("read at cycle %0d", dma_word_read_cycle[c][key]) : "not read");
      if (next_writes == 0) tb_error("the next descriptor issued no write while the B was held");
      if (!dma_word_read_cycle[c].exists(key))
        tb_error("the descriptor after it was not read while the B was held");

      // Abort or error in the window
      if (abort_mode) begin
        host.write32(dma_reg(c, DMA_CTRL), 32'h2);
        $display("DMA window: ABORT written at cycle %0d", cycle);
        repeat (20) @(posedge clk);
      end
      mem.release_b();
      dma_wait(c, 60000, status);
      if (!status[0]) dma_check_done(c, status);
      if (!abort_mode && mem.bursts_errored == 0) tb_error("no write burst was answered with an error");
      host.write32(MBOX_ARG, 32'h1);
    end
  join
  if (exp_word_addr.size() > 0) check_words();
  check_ext();
  check_either();
  report_monitors();
endtask

// DMA WORDS WAITING FOR A HELD BANK
// The harts keep bank 6 busy with scalar loads while the chains write the
// quads of banks 4 to 7. With +held_abort the testbench writes ABORT to
// channel 0 once a quad of it has waited for its lanes for a while. When the
// channel reports stopped, no word of it may be left in flight, and the
// destination words are overwritten and must keep the new value. Without it
// both chains run to their errors, and channel 0's read error must arrive
// while a quad of the channel waits. Statuses, registers and images are
// compared with the model.
task automatic test_dma_held();
  localparam int WAIT_CYCLES = 8;
  localparam logic [19:0] START_WORD = MBOX_ARG + 20'h8;
  bit abort_mode;
  abort_mode = $test$plusargs("held_abort");
  if (dma_start_channel.size() == 0) begin
    tb_error("the expectation starts no DMA channel");
    return;
  end
  dma_rerr_cycle = '{0, 0};
  dma_quad_waiting_cycles = 0;
  dma_quad_departures = 0;
  dma_abort_cycle[0] = 0;
  start_program();
  fork
    wait_program();
    begin
      logic [31:0] value, status;
      longint unsigned begin_cycle;
      begin_cycle = cycle;
      do begin
        repeat (100) @(posedge clk);
        host.read32(START_WORD, value);
      end while (value == 0 && cycle - begin_cycle < 100000);
      if (value == 0) tb_error("the program never set the start word");
      if (!abort_mode) begin
        dma_run_chains();
        $display("DMA held: first read error of channel 0 at cycle %0d, %s",
                 dma_rerr_cycle[0], dma_rerr_quad_waiting[0] ?
                     "a quad of the channel was waiting" : "no quad of the channel was waiting");
        if (dma_rerr_cycle[0] == 0) tb_error("channel 0 saw no read error");
        else if (!dma_rerr_quad_waiting[0])
          tb_error("channel 0's read error arrived with no quad of the channel waiting");
      end else begin
        int waited;
        longint unsigned idle_cycle;
        dma_start(0, dma_start_ptr[0]);
        waited = 0;
        begin_cycle = cycle;
        while (waited < WAIT_CYCLES && cycle - begin_cycle < 50000) begin
          @(posedge clk);
          waited = (dma_quad_waiting_channel == 0 && dma_last_grant[0] != 0) ? waited + 1 : 0;
        end
        host.write32(dma_reg(0, DMA_CTRL), 32'h2);
        $display("DMA held: ABORT performed at cycle %0d, %0d words of the channel in flight, %s",
                 dma_abort_cycle[0], dma_words_owed[0],
                 waited >= WAIT_CYCLES ? "a quad waiting for its lanes" : "no quad waiting");
        if (waited < WAIT_CYCLES) tb_error("no quad of channel 0 waited for its lanes");
        // The error interrupt rises one cycle after BUSY falls
        begin_cycle = cycle;
        while (irq_host_dma[0] !== 1'b1 && cycle - begin_cycle < 200000) @(posedge clk);
        idle_cycle = cycle;
        $display("DMA held: channel stopped by cycle %0d with %0d words in flight, last grant %0d, last response %0d",
                 idle_cycle, dma_words_owed[0], dma_last_grant[0], dma_last_rsp[0]);
        if (irq_host_dma[0] !== 1'b1) tb_error("channel 0 never raised its error interrupt");
        if (dma_words_owed[0] != 0 || dma_quad_waiting_channel == 0)
          tb_error("channel 0 reports stopped with words still on their way");
        dma_wait(0, 1000, status);
        if (!status[0]) dma_check_done(0, status);
        check_either();

        // The buffer is reused: every destination word takes a new value,
        // which no late DMA word may overwrite
        foreach (either_addr[i]) if (!either_ext[i]) host.write32(either_addr[i][19:0], ~either_addr[i]);
        repeat (2000) @(posedge clk);
        foreach (either_addr[i]) begin
          if (!either_ext[i]) begin
            host.read32(either_addr[i][19:0], value);
            if (value !== ~either_addr[i])
              tb_error($sformatf("word %h reads %h after its reuse, a DMA word landed late",
                                 either_addr[i], value));
          end
        end
        if (dma_last_grant[0] > idle_cycle || dma_last_rsp[0] > idle_cycle)
          tb_error("channel 0 used the lanes after it reported stopped");
      end
      host.write32(MBOX_ARG, 32'h1);
    end
  join
  if (exp_word_addr.size() > 0) check_words();
  check_ext();
  if (!abort_mode) check_either();
  report_monitors();
  report_quads(0);
endtask
