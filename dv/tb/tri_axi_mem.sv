module tri_axi_mem #(
    parameter int ID_W   = 4,
    parameter int DATA_W = 128
) (
    input logic clk,
    input logic rst_n,
    tri_axi_if axi
);
  import tri_tb_pkg::*;

  localparam int BUS_BYTES = DATA_W / 8;
  localparam int BUS_SHIFT = $clog2(BUS_BYTES);

  // SETTINGS (plusargs)
  int latency = 120;  // address accepted to first read beat, last write beat to B
  int jitter = 8;  // extra random cycles per burst, gives reordering across IDs
  int stall = 20;  // percent of cycles each channel holds back
  int err_rate = 0;  // random SLVERR or DECERR per 10000 bursts
  bit interleave = 0;  // read beats of different IDs may interleave
  bit trace = 0;
  logic [31:0] slverr_lo = 0, slverr_hi = 0;
  logic [31:0] decerr_lo = 0, decerr_hi = 0;
  longint unsigned seed = 1;
  tb_rng rng;

  // STORAGE
  logic [7:0] mem[logic [31:0]];

  // HOLD WINDOW (read data for these addresses waits for release)
  logic [31:0] hold_lo = 0, hold_hi = 0;
  bit hold_on = 0;
  longint unsigned hold_cycle;

  // B HOLD (write responses of bursts starting in this range wait for release)
  logic [31:0] bhold_lo = 0, bhold_hi = 0;
  bit bhold_on = 0;

  // LOG
  logic [31:0] ar_log_addr[$];
  longint unsigned ar_log_cycle[$];
  logic [31:0] aw_log_addr[$];
  int reads_accepted, writes_accepted, bursts_errored;
  int max_reads_outstanding;

  axi_burst rd_list[$];
  axi_burst aw_list[$];
  axi_burst b_list[$];
  axi_burst rd_cur;
  logic [127:0] w_data_q[$];
  logic [15:0] w_strb_q[$];
  bit w_last_q[$];

  initial begin
    void'($value$plusargs("mem_latency=%d", latency));
    void'($value$plusargs("mem_jitter=%d", jitter));
    void'($value$plusargs("mem_stall=%d", stall));
    void'($value$plusargs("mem_err_rate=%d", err_rate));
    void'($value$plusargs("mem_interleave=%d", interleave));
    trace = $test$plusargs("mem_trace");
    void'($value$plusargs("mem_slverr_lo=%h", slverr_lo));
    void'($value$plusargs("mem_slverr_hi=%h", slverr_hi));
    void'($value$plusargs("mem_decerr_lo=%h", decerr_lo));
    void'($value$plusargs("mem_decerr_hi=%h", decerr_hi));
    void'($value$plusargs("seed=%d", seed));
    rng = new(seed * 7 + 3);
  end

  // BACKDOOR
  function automatic void write_byte(logic [31:0] addr, logic [7:0] value);
    mem[addr] = value;
  endfunction

  function automatic logic [7:0] read_byte(logic [31:0] addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic void write_word(logic [31:0] addr, logic [31:0] value);
    for (int i = 0; i < 4; i++) mem[addr+i] = value[8*i+:8];
  endfunction

  function automatic logic [31:0] read_word(logic [31:0] addr);
    logic [31:0] value;
    for (int i = 0; i < 4; i++) value[8*i+:8] = read_byte(addr + i);
    return value;
  endfunction

  function automatic void clear_all();
    mem.delete();
  endfunction

  function automatic void hold(logic [31:0] lo, logic [31:0] hi);
    hold_lo = lo;
    hold_hi = hi;
    hold_on = 1;
    hold_cycle = cycle;
  endfunction

  function automatic void release_hold();
    hold_on = 0;
  endfunction

  function automatic void clear_log();
    ar_log_addr.delete();
    ar_log_cycle.delete();
    aw_log_addr.delete();
  endfunction

  function automatic void hold_b(logic [31:0] lo, logic [31:0] hi);
    bhold_lo = lo;
    bhold_hi = hi;
    bhold_on = 1;
  endfunction

  function automatic void release_b();
    bhold_on = 0;
  endfunction

  // Accepted AWs starting in the range, since the last clear_log
  function automatic int writes_in(logic [31:0] lo, logic [31:0] hi);
    int n;
    n = 0;
    foreach (aw_log_addr[i]) if (aw_log_addr[i] >= lo && aw_log_addr[i] < hi) n++;
    return n;
  endfunction

  // Write bursts of the range whose B is still owed
  function automatic int b_pending_in(logic [31:0] lo, logic [31:0] hi);
    int n;
    n = 0;
    foreach (b_list[i]) if (b_list[i].addr >= lo && b_list[i].addr < hi) n++;
    foreach (aw_list[i]) if (aw_list[i].addr >= lo && aw_list[i].addr < hi) n++;
    return n;
  endfunction

  function automatic int reads_in(logic [31:0] lo, logic [31:0] hi);
    int n;
    n = 0;
    foreach (ar_log_addr[i]) if (ar_log_addr[i] >= lo && ar_log_addr[i] < hi) n++;
    return n;
  endfunction

  function automatic int reads_pending_in(logic [31:0] lo, logic [31:0] hi);
    int n;
    n = 0;
    foreach (rd_list[i]) if (rd_list[i].addr >= lo && rd_list[i].addr < hi) n++;
    return n;
  endfunction

  function automatic int outstanding();
    return rd_list.size() + aw_list.size() + b_list.size();
  endfunction

  // ERROR DECISION PER BEAT
  function automatic logic [1:0] beat_resp(logic [31:0] addr);
    if (addr >= decerr_lo && addr < decerr_hi) return RESP_DECERR;
    if (addr >= slverr_lo && addr < slverr_hi) return RESP_SLVERR;
    return RESP_OKAY;
  endfunction

  function automatic logic [1:0] burst_resp();
    if (err_rate == 0 || rng.below(10000) >= err_rate) return RESP_OKAY;
    return rng.percent(50) ? RESP_SLVERR : RESP_DECERR;
  endfunction

  function automatic void check_burst(string channel, logic [31:0] addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst);
    if ((1 << size) > BUS_BYTES)
      tb_error($sformatf("m_axi %s size %0d wider than the bus", channel, size));
    if (burst == 2'd3) tb_error($sformatf("m_axi %s reserved burst type", channel));
    if (burst == BURST_WRAP && !(len inside {8'd1, 8'd3, 8'd7, 8'd15}))
      tb_error($sformatf("m_axi %s WRAP length %0d", channel, len + 1));
    if (burst == BURST_WRAP && (addr & ((1 << size) - 1)) != 0)
      tb_error($sformatf("m_axi %s unaligned WRAP at %h", channel, addr));
    if (burst == BURST_INCR && (addr[31:12] != beat_addr(addr, size, len, burst, len) >> 12))
      tb_error($sformatf("m_axi %s INCR burst at %h crosses 4 KiB", channel, addr));
  endfunction

  function automatic bit held(axi_burst b);
    logic [31:0] last;
    last = beat_addr(b.addr, b.size, b.len, b.burst, b.len);
    return hold_on && last >= hold_lo && b.addr < hold_hi;
  endfunction

  function automatic bit b_held(axi_burst b);
    return bhold_on && b.addr >= bhold_lo && b.addr < bhold_hi;
  endfunction

  // Oldest burst of each ID that is due, picked at random among IDs.
  function automatic int pick(ref axi_burst list[$], input bit check_hold);
    int candidates[$];
    bit seen[int];
    foreach (list[i]) begin
      if (!seen.exists(list[i].id) && list[i].complete) begin
        seen[list[i].id] = 1;
        if (list[i].due <= cycle && !(check_hold && held(list[i])) && !(!check_hold && b_held(list[i])))
          candidates.push_back(i);
      end else begin
        seen[list[i].id] = 1;
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[rng.below(candidates.size())];
  endfunction

  // CHANNELS
  always @(posedge clk) begin
    axi_burst b;
    int index;
    logic [31:0] a;
    logic [31:0] bus;
    if (!rst_n) begin
      rd_list.delete();
      aw_list.delete();
      b_list.delete();
      w_data_q.delete();
      w_strb_q.delete();
      w_last_q.delete();
      rd_cur = null;
      axi.arready <= 1'b0;
      axi.awready <= 1'b0;
      axi.wready <= 1'b0;
      axi.rvalid <= 1'b0;
      axi.bvalid <= 1'b0;
      axi.rid <= '0;
      axi.rdata <= '0;
      axi.rresp <= '0;
      axi.rlast <= 1'b0;
      axi.bid <= '0;
      axi.bresp <= '0;
    end else begin
      // READ ADDRESS
      if (axi.arvalid && axi.arready) begin
        check_burst("AR", axi.araddr, axi.arlen, axi.arsize, axi.arburst);
        b = new();
        b.id = int'(axi.arid);
        b.addr = axi.araddr;
        b.len = axi.arlen;
        b.size = axi.arsize;
        b.burst = axi.arburst;
        b.issued = cycle;
        b.due = cycle + latency + rng.below(jitter + 1);
        b.complete = 1;
        b.beat = 0;
        // Data is captured when the address is accepted, as a memory that
        // has already opened the row, so a later backdoor write cannot leak
        // into a read that was in flight.
        begin
          logic [1:0] whole;
          whole = burst_resp();
          if (whole != RESP_OKAY) bursts_errored++;
          for (int beat = 0; beat <= int'(axi.arlen); beat++) begin
            logic [127:0] word;
            a = beat_addr(axi.araddr, axi.arsize, axi.arlen, axi.arburst, beat);
            bus = a & ~(BUS_BYTES - 1);
            word = '0;
            for (int j = 0; j < BUS_BYTES; j++) word[8*j+:8] = read_byte(bus + j);
            b.data.push_back(word);
            b.resp.push_back(whole != RESP_OKAY ? whole : beat_resp(a));
          end
        end
        if (trace)
          tb_info($sformatf("m_axi AR id %0d addr %h len %0d", axi.arid, axi.araddr, axi.arlen));
        rd_list.push_back(b);
        ar_log_addr.push_back(axi.araddr);
        ar_log_cycle.push_back(cycle);
        reads_accepted++;
        if (rd_list.size() > max_reads_outstanding) max_reads_outstanding = rd_list.size();
      end

      // READ DATA
      if (axi.rvalid && axi.rready) begin
        rd_cur.beat++;
        if (rd_cur.beat > int'(rd_cur.len)) begin
          foreach (rd_list[i])
          if (rd_list[i] == rd_cur) begin
            rd_list.delete(i);
            break;
          end
          rd_cur = null;
        end else if (interleave) begin
          rd_cur = null;
        end
      end
      if (!(axi.rvalid && !axi.rready)) begin
        if (rd_cur == null) begin
          index = pick(rd_list, 1);
          if (index >= 0) rd_cur = rd_list[index];
        end
        if (rd_cur != null && !rng.percent(stall)) begin
          axi.rvalid <= 1'b1;
          axi.rid <= ID_W'(rd_cur.id);
          axi.rdata <= DATA_W'(rd_cur.data[rd_cur.beat]);
          axi.rresp <= rd_cur.resp[rd_cur.beat];
          axi.rlast <= (rd_cur.beat == int'(rd_cur.len));
        end else begin
          axi.rvalid <= 1'b0;
          axi.rlast  <= 1'b0;
        end
      end

      // WRITE ADDRESS
      if (axi.awvalid && axi.awready) begin
        check_burst("AW", axi.awaddr, axi.awlen, axi.awsize, axi.awburst);
        b = new();
        b.id = int'(axi.awid);
        b.addr = axi.awaddr;
        b.len = axi.awlen;
        b.size = axi.awsize;
        b.burst = axi.awburst;
        b.issued = cycle;
        b.beat = 0;
        b.complete = 0;
        b.resp.push_back(burst_resp());
        aw_list.push_back(b);
        aw_log_addr.push_back(axi.awaddr);
        writes_accepted++;
      end

      // WRITE DATA
      if (axi.wvalid && axi.wready) begin
        w_data_q.push_back(128'(axi.wdata));
        w_strb_q.push_back(16'(axi.wstrb));
        w_last_q.push_back(axi.wlast);
      end
      while (aw_list.size() > 0 && w_data_q.size() > 0) begin
        logic [127:0] data;
        logic [15:0] strb;
        bit last;
        logic [1:0] resp;
        b = aw_list[0];
        data = w_data_q.pop_front();
        strb = w_strb_q.pop_front();
        last = w_last_q.pop_front();
        a = beat_addr(b.addr, b.size, b.len, b.burst, b.beat);
        bus = a & ~(BUS_BYTES - 1);
        resp = (b.resp[0] != RESP_OKAY) ? b.resp[0] : beat_resp(a);
        for (int j = 0; j < BUS_BYTES; j++) begin
          if (strb[j]) begin
            if (bus + j < a - (a & ((1 << b.size) - 1)) || bus + j >= (a & ~((1 << b.size) - 1)) + (1 << b.size))
              tb_error($sformatf("m_axi W strobe %0d outside the beat at %h", j, a));
            if (resp == RESP_OKAY) mem[bus+j] = data[8*j+:8];
          end
        end
        if (resp != RESP_OKAY && b.resp[0] == RESP_OKAY) b.resp[0] = resp;
        if (last != (b.beat == int'(b.len)))
          tb_error($sformatf("m_axi WLAST %0d on beat %0d of %0d", last, b.beat, b.len + 1));
        b.beat++;
        if (b.beat > int'(b.len)) begin
          void'(aw_list.pop_front());
          b.complete = 1;
          b.due = cycle + latency + rng.below(jitter + 1);
          if (b.resp[0] != RESP_OKAY) bursts_errored++;
          b_list.push_back(b);
        end
      end

      // WRITE RESPONSE
      if (axi.bvalid && axi.bready) begin
        foreach (b_list[i])
        if (int'(axi.bid) == b_list[i].id) begin
          b_list.delete(i);
          break;
        end
      end
      if (!(axi.bvalid && !axi.bready)) begin
        index = pick(b_list, 0);
        if (index >= 0 && !rng.percent(stall)) begin
          axi.bvalid <= 1'b1;
          axi.bid <= ID_W'(b_list[index].id);
          axi.bresp <= b_list[index].resp[0];
          // Move it to the front of its ID so the handshake above removes it.
          b = b_list[index];
          b_list.delete(index);
          b_list.push_front(b);
        end else begin
          axi.bvalid <= 1'b0;
        end
      end

      // READY BACKPRESSURE
      axi.arready <= !rng.percent(stall);
      axi.awready <= !rng.percent(stall);
      axi.wready  <= !rng.percent(stall);
    end
  end

  // MASTER HANDSHAKE RULES
  property stable_until_ready(logic valid, logic ready, logic [255:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  ar_stable :
  assert property (stable_until_ready(
      axi.arvalid, axi.arready, 256'({axi.arid, axi.araddr, axi.arlen, axi.arsize, axi.arburst})
  ))
  else tb_error("m_axi AR changed before ARREADY");
  aw_stable :
  assert property (stable_until_ready(
      axi.awvalid, axi.awready, 256'({axi.awid, axi.awaddr, axi.awlen, axi.awsize, axi.awburst})
  ))
  else tb_error("m_axi AW changed before AWREADY");
  w_stable :
  assert property (stable_until_ready(
      axi.wvalid, axi.wready, 256'({axi.wdata, axi.wstrb, axi.wlast})
  ))
  else tb_error("m_axi W changed before WREADY");

endmodule
