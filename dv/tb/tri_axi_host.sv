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

  axi_host_port port = new(BUS_BYTES);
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
    port.write(addr, size, len, burst, bytes, id, resp, lock);
  endtask

  task automatic write_strobed(input logic [31:0] addr, input logic [2:0] size,
                               input logic [7:0] len, input logic [1:0] burst,
                               input logic [7:0] bytes[$], input bit enables[$], input int id,
                               output logic [1:0] resp, input bit lock = 0);
    port.write_strobed(addr, size, len, burst, bytes, enables, id, resp, lock);
  endtask

  task automatic read(input logic [31:0] addr, input logic [2:0] size, input logic [7:0] len,
                      input logic [1:0] burst, output logic [7:0] bytes[$], input int id,
                      output logic [1:0] resp[$], input bit lock = 0);
    port.read(addr, size, len, burst, bytes, id, resp, lock);
  endtask

  task automatic write32(input logic [19:0] offset, input logic [31:0] value,
                         input logic [1:0] expect_resp = RESP_OKAY);
    port.write32(offset, value, expect_resp);
  endtask

  task automatic read32(input logic [19:0] offset, output logic [31:0] value,
                        input logic [1:0] expect_resp = RESP_OKAY);
    port.read32(offset, value, expect_resp);
  endtask

  task automatic write_block(input logic [19:0] offset, input logic [7:0] bytes[$]);
    port.write_block(offset, bytes);
  endtask

  function automatic bit idle();
    return port.aw_q.size() == 0 && port.w_q.size() == 0 && port.ar_q.size() == 0
        && wr_out.size() == 0 && rd_out.size() == 0;
  endfunction

  function automatic int outstanding();
    return wr_out.size() + rd_out.size() + port.aw_q.size() + port.ar_q.size();
  endfunction

  // CHANNELS
  always @(posedge clk) begin
    axi_burst b;
    bit found;
    if (!rst_n) begin
      // Transfers in flight are abandoned together with the cluster.
      foreach (port.aw_q[i]) begin
        port.aw_q[i].aborted  = 1;
        port.aw_q[i].complete = 1;
      end
      foreach (port.ar_q[i]) begin
        port.ar_q[i].aborted  = 1;
        port.ar_q[i].complete = 1;
      end
      foreach (wr_out[i]) begin
        wr_out[i].aborted  = 1;
        wr_out[i].complete = 1;
      end
      foreach (rd_out[i]) begin
        rd_out[i].aborted  = 1;
        rd_out[i].complete = 1;
      end
      port.aw_q.delete();
      port.w_q.delete();
      port.ar_q.delete();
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
        wr_out.push_back(port.aw_q.pop_front());
      end
      if (!(axi.awvalid && !axi.awready)) begin
        if (port.aw_q.size() > 0 && !rng.percent(gap)) begin
          b = port.aw_q[0];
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
        if (w_beat > int'(port.w_q[0].len)) begin
          void'(port.w_q.pop_front());
          w_beat = 0;
        end
      end
      if (!(axi.wvalid && !axi.wready)) begin
        if (port.w_q.size() > 0 && !rng.percent(gap)) begin
          b = port.w_q[0];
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
        rd_out.push_back(port.ar_q.pop_front());
      end
      if (!(axi.arvalid && !axi.arready)) begin
        if (port.ar_q.size() > 0 && !rng.percent(gap)) begin
          b = port.ar_q[0];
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
    ->port.clock_done;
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
