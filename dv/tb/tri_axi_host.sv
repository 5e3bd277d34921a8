module tri_axi_host #(
    parameter int ID_W   = 4,
    parameter int DATA_W = 64
) (
    input logic clk,
    input logic rst_n,
    tri_axi_if axi
);
  import tri_tb_pkg::*;

  localparam int BUS_BYTES = DATA_W / 8;

  int gap = 10;  // percent of cycles a channel waits before VALID
  int stall = 20;  // percent of cycles RREADY and BREADY are low
  longint unsigned seed = 1;
  tb_rng rng;

  axi_burst aw_q[$];  // waiting for the AW handshake
  axi_burst w_q[$];  // waiting for their W beats, in AW order
  axi_burst ar_q[$];
  axi_burst wr_out[$];  // waiting for B
  axi_burst rd_out[$];  // waiting for R beats
  int w_beat;
  bit idle_aw, idle_w, idle_ar;

  // RESET OBSERVATION
  longint unsigned rise_cycle;  // first edge that saw rst_n high
  longint unsigned aw_accept_cycle, ar_accept_cycle;
  bit rst_seen;
  int responses;
  int resets;  // resets seen, so traffic threads can tell theirs was cut

  initial begin
    void'($value$plusargs("host_gap=%d", gap));
    void'($value$plusargs("host_stall=%d", stall));
    void'($value$plusargs("seed=%d", seed));
    rng = new(seed * 13 + 5);
  end

  // TRANSACTIONS
  task automatic write(input logic [31:0] addr, input logic [2:0] size, input logic [7:0] len,
                       input logic [1:0] burst, input logic [7:0] bytes[$], input int id,
                       output logic [1:0] resp, input bit lock = 0);
    bit enables[$];
    for (int k = 0; k < bytes.size(); k++) enables.push_back(1'b1);
    write_strobed(addr, size, len, burst, bytes, enables, id, resp, lock);
  endtask

  // As write, with one enable per data byte (sparse and empty strobes).
  task automatic write_strobed(input logic [31:0] addr, input logic [2:0] size,
                               input logic [7:0] len, input logic [1:0] burst,
                               input logic [7:0] bytes[$], input bit enables[$], input int id,
                               output logic [1:0] resp, input bit lock = 0);
    axi_burst b;
    int n;
    if ((addr & ((32'd1 << size) - 1)) != 0)
      tb_error($sformatf("host write at %h not aligned to its size %0d", addr, size));
    b = new();
    b.id = id;
    b.addr = addr;
    b.size = size;
    b.len = len;
    b.burst = burst;
    b.lock = lock;
    b.issued = cycle;
    n = 1 << size;
    for (int beat = 0; beat <= int'(len); beat++) begin
      logic [ 31:0] a;
      logic [127:0] data;
      logic [ 15:0] strb;
      a = beat_addr(addr, size, len, burst, beat);
      data = '0;
      strb = '0;
      for (int k = 0; k < n; k++) begin
        int lane;
        lane = int'(((a & ~(32'(n) - 1)) + k) % BUS_BYTES);
        data[8*lane+:8] = bytes[beat*n+k];
        strb[lane] = enables[beat*n+k];
      end
      b.data.push_back(data);
      b.strb.push_back(strb);
    end
    aw_q.push_back(b);
    w_q.push_back(b);
    while (!b.complete) @(posedge clk);
    resp = b.aborted ? 2'bxx : b.resp[0];
  endtask

  task automatic read(input logic [31:0] addr, input logic [2:0] size, input logic [7:0] len,
                      input logic [1:0] burst, output logic [7:0] bytes[$], input int id,
                      output logic [1:0] resp[$], input bit lock = 0);
    axi_burst b;
    int n;
    b = new();
    b.id = id;
    b.addr = addr;
    b.size = size;
    b.len = len;
    b.burst = burst;
    b.lock = lock;
    b.issued = cycle;
    ar_q.push_back(b);
    while (!b.complete) @(posedge clk);
    n = 1 << size;
    bytes.delete();
    resp = b.resp;
    if (b.aborted) return;
    for (int beat = 0; beat <= int'(len); beat++) begin
      logic [31:0] a;
      a = beat_addr(addr, size, len, burst, beat);
      for (int k = 0; k < n; k++) begin
        int lane;
        lane = int'(((a & ~(32'(n) - 1)) + k) % BUS_BYTES);
        bytes.push_back(b.data[beat][8*lane+:8]);
      end
    end
  endtask

  // Word access at a window offset; an unexpected response is an error.
  task automatic write32(input logic [19:0] offset, input logic [31:0] value,
                         input logic [1:0] expect_resp = RESP_OKAY);
    logic [7:0] bytes[$];
    logic [1:0] resp;
    for (int k = 0; k < 4; k++) bytes.push_back(value[8*k+:8]);
    write(WINDOW_BASE | 32'(offset), 3'd2, 8'd0, BURST_INCR, bytes, 0, resp);
    if (resp !== expect_resp)
      tb_error($sformatf("s_axi write %h: resp %0d, expected %0d", offset, resp, expect_resp));
  endtask

  task automatic read32(input logic [19:0] offset, output logic [31:0] value,
                        input logic [1:0] expect_resp = RESP_OKAY);
    logic [7:0] bytes[$];
    logic [1:0] resp [$];
    read(WINDOW_BASE | 32'(offset), 3'd2, 8'd0, BURST_INCR, bytes, 0, resp);
    value = 'x;
    if (bytes.size() == 4) value = {bytes[3], bytes[2], bytes[1], bytes[0]};
    if (resp.size() != 1 || resp[0] !== expect_resp)
      tb_error($sformatf(
               "s_axi read %h: resp %0d, expected %0d",
               offset,
               resp.size() ? resp[0] : 2'bxx,
               expect_resp
               ));
  endtask

  // Writes a byte image with 64-bit INCR bursts of up to 16 beats, and
  // single transfers of the widest aligned size at the edges. A block that
  // starts or ends inside a word writes that word partly, which the bank
  // performs as a read-modify-write.
  task automatic write_block(input logic [19:0] offset, input logic [7:0] bytes[$]);
    int pos;
    pos = 0;
    while (pos < bytes.size()) begin
      logic [31:0] a;
      logic [7:0] chunk[$];
      logic [1:0] resp;
      int beats;
      int size;
      a = WINDOW_BASE | 32'(offset) + pos;
      chunk.delete();
      if ((a & 7) == 0 && bytes.size() - pos >= 16) begin
        beats = (bytes.size() - pos) / 8;
        if (beats > 16) beats = 16;
        if (beats > (4096 - (a & 12'hFFF)) / 8) beats = (4096 - (a & 12'hFFF)) / 8;
        for (int k = 0; k < beats * 8; k++) chunk.push_back(bytes[pos+k]);
        write(a, 3'd3, 8'(beats - 1), BURST_INCR, chunk, 1, resp);
        pos += beats * 8;
      end else begin
        size = 3;
        while (size > 0 && ((a & ((1 << size) - 1)) != 0 || bytes.size() - pos < (1 << size)))
        size--;
        for (int k = 0; k < (1 << size); k++) chunk.push_back(bytes[pos+k]);
        write(a, 3'(size), 8'd0, BURST_INCR, chunk, 1, resp);
        pos += 1 << size;
      end
      if (resp !== RESP_OKAY) tb_error($sformatf("s_axi block write at %h: resp %0d", a, resp));
    end
  endtask

  function automatic bit idle();
    return aw_q.size() == 0 && w_q.size() == 0 && ar_q.size() == 0 && wr_out.size() == 0
        && rd_out.size() == 0;
  endfunction

  function automatic int outstanding();
    return wr_out.size() + rd_out.size() + aw_q.size() + ar_q.size();
  endfunction

  // CHANNELS
  always @(posedge clk) begin
    axi_burst b;
    bit found;
    if (!rst_n) begin
      // Transfers in flight are abandoned together with the cluster.
      foreach (aw_q[i]) begin
        aw_q[i].aborted  = 1;
        aw_q[i].complete = 1;
      end
      foreach (ar_q[i]) begin
        ar_q[i].aborted  = 1;
        ar_q[i].complete = 1;
      end
      foreach (wr_out[i]) begin
        wr_out[i].aborted  = 1;
        wr_out[i].complete = 1;
      end
      foreach (rd_out[i]) begin
        rd_out[i].aborted  = 1;
        rd_out[i].complete = 1;
      end
      aw_q.delete();
      w_q.delete();
      ar_q.delete();
      wr_out.delete();
      rd_out.delete();
      w_beat = 0;
      if (rst_seen) resets++;
      rst_seen = 0;
      axi.awvalid <= 1'b0;
      axi.wvalid  <= 1'b0;
      axi.arvalid <= 1'b0;
      axi.bready  <= 1'b0;
      axi.rready  <= 1'b0;
      axi.wlast   <= 1'b0;
      axi.awcache <= 4'b0011;
      axi.arcache <= 4'b0011;
      axi.awprot  <= 3'b000;
      axi.arprot  <= 3'b000;
      axi.awlock  <= 1'b0;
      axi.arlock  <= 1'b0;
    end else begin
      if (!rst_seen) begin
        rst_seen = 1;
        rise_cycle = cycle;
        aw_accept_cycle = 0;
        ar_accept_cycle = 0;
      end

      // WRITE ADDRESS
      if (axi.awvalid && axi.awready) begin
        if (aw_accept_cycle == 0) aw_accept_cycle = cycle;
        wr_out.push_back(aw_q.pop_front());
      end
      if (!(axi.awvalid && !axi.awready)) begin
        if (aw_q.size() > 0 && !rng.percent(gap)) begin
          b = aw_q[0];
          axi.awvalid <= 1'b1;
          axi.awid <= ID_W'(b.id);
          axi.awaddr <= b.addr;
          axi.awlen <= b.len;
          axi.awsize <= b.size;
          axi.awburst <= b.burst;
          axi.awlock <= b.lock;
        end else begin
          axi.awvalid <= 1'b0;
        end
      end

      // WRITE DATA
      if (axi.wvalid && axi.wready) begin
        w_beat++;
        if (w_beat > int'(w_q[0].len)) begin
          void'(w_q.pop_front());
          w_beat = 0;
        end
      end
      if (!(axi.wvalid && !axi.wready)) begin
        if (w_q.size() > 0 && !rng.percent(gap)) begin
          b = w_q[0];
          axi.wvalid <= 1'b1;
          axi.wdata  <= DATA_W'(b.data[w_beat]);
          axi.wstrb  <= (DATA_W / 8)'(b.strb[w_beat]);
          axi.wlast  <= (w_beat == int'(b.len));
        end else begin
          axi.wvalid <= 1'b0;
          axi.wlast  <= 1'b0;
        end
      end

      // WRITE RESPONSE
      if (axi.bvalid && axi.bready) begin
        found = 0;
        foreach (wr_out[i]) begin
          if (wr_out[i].id == int'(axi.bid)) begin
            wr_out[i].resp.push_back(axi.bresp);
            wr_out[i].complete = 1;
            wr_out.delete(i);
            found = 1;
            break;
          end
        end
        if (!found) tb_error($sformatf("s_axi B with ID %0d and no write outstanding", axi.bid));
        responses++;
      end
      axi.bready <= !rng.percent(stall);

      // READ ADDRESS
      if (axi.arvalid && axi.arready) begin
        if (ar_accept_cycle == 0) ar_accept_cycle = cycle;
        rd_out.push_back(ar_q.pop_front());
      end
      if (!(axi.arvalid && !axi.arready)) begin
        if (ar_q.size() > 0 && !rng.percent(gap)) begin
          b = ar_q[0];
          axi.arvalid <= 1'b1;
          axi.arid <= ID_W'(b.id);
          axi.araddr <= b.addr;
          axi.arlen <= b.len;
          axi.arsize <= b.size;
          axi.arburst <= b.burst;
          axi.arlock <= b.lock;
        end else begin
          axi.arvalid <= 1'b0;
        end
      end

      // READ DATA
      if (axi.rvalid && axi.rready) begin
        found = 0;
        foreach (rd_out[i]) begin
          if (rd_out[i].id == int'(axi.rid)) begin
            b = rd_out[i];
            b.data.push_back(128'(axi.rdata));
            b.resp.push_back(axi.rresp);
            if (axi.rlast != (b.data.size() == int'(b.len) + 1))
              tb_error($sformatf(
                       "s_axi RLAST %0d on beat %0d of %0d", axi.rlast, b.data.size() - 1, b.len + 1
                       ));
            if (b.data.size() == int'(b.len) + 1 || axi.rlast) begin
              b.complete = 1;
              rd_out.delete(i);
            end
            found = 1;
            break;
          end
        end
        if (!found) tb_error($sformatf("s_axi R with ID %0d and no read outstanding", axi.rid));
        responses++;
      end
      axi.rready <= !rng.percent(stall);
    end
  end

  // SLAVE HANDSHAKE RULES
  r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi.rvalid && !axi.rready |=> axi.rvalid && $stable(
      {axi.rid, axi.rdata, axi.rresp, axi.rlast}
  ))
  else tb_error("s_axi R changed before RREADY");
  b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi.bvalid && !axi.bready |=> axi.bvalid && $stable(
      {axi.bid, axi.bresp}
  ))
  else tb_error("s_axi B changed before BREADY");

endmodule
