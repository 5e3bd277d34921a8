`include "tri_defs.vh"

module tri_axi_checker #(
    parameter int S_AXI_ID_W = 4
) (
    /* verilator lint_off UNUSEDSIGNAL */  // the port list mirrors tri_axi; payloads are checked by the testbench
    input logic                  clk,
    input logic                  rst_n,
    input logic [           3:0] m_axi_awid,
    input logic [          31:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic [           2:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic                  m_axi_awlock,
    input logic [           3:0] m_axi_awcache,
    input logic [           2:0] m_axi_awprot,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [         127:0] m_axi_wdata,
    input logic [          15:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [           3:0] m_axi_bid,
    input logic [           1:0] m_axi_bresp,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic [           3:0] m_axi_arid,
    input logic [          31:0] m_axi_araddr,
    input logic [           7:0] m_axi_arlen,
    input logic [           2:0] m_axi_arsize,
    input logic [           1:0] m_axi_arburst,
    input logic                  m_axi_arlock,
    input logic [           3:0] m_axi_arcache,
    input logic [           2:0] m_axi_arprot,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [           3:0] m_axi_rid,
    input logic [         127:0] m_axi_rdata,
    input logic [           1:0] m_axi_rresp,
    input logic                  m_axi_rlast,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,
    input logic [           3:0] s_refill_req_valid,
    input logic [           3:0] s_refill_req_ready,
    input logic [         127:0] s_refill_req_addr,
    input logic [           3:0] s_refill_rsp_valid,
    input logic [         511:0] s_refill_rsp_data,
    input logic [           3:0] s_refill_rsp_last,
    input logic [           3:0] s_refill_rsp_err,
    input logic [S_AXI_ID_W-1:0] s_axi_awid,
    input logic [          31:0] s_axi_awaddr,
    input logic [           7:0] s_axi_awlen,
    input logic [           2:0] s_axi_awsize,
    input logic [           1:0] s_axi_awburst,
    input logic                  s_axi_awlock,
    input logic [           3:0] s_axi_awcache,
    input logic [           2:0] s_axi_awprot,
    input logic                  s_axi_awvalid,
    input logic                  s_axi_awready,
    input logic [          63:0] s_axi_wdata,
    input logic [           7:0] s_axi_wstrb,
    input logic                  s_axi_wlast,
    input logic                  s_axi_wvalid,
    input logic                  s_axi_wready,
    input logic [S_AXI_ID_W-1:0] s_axi_bid,
    input logic [           1:0] s_axi_bresp,
    input logic                  s_axi_bvalid,
    input logic                  s_axi_bready,
    input logic [S_AXI_ID_W-1:0] s_axi_arid,
    input logic [          31:0] s_axi_araddr,
    input logic [           7:0] s_axi_arlen,
    input logic [           2:0] s_axi_arsize,
    input logic [           1:0] s_axi_arburst,
    input logic                  s_axi_arlock,
    input logic [           3:0] s_axi_arcache,
    input logic [           2:0] s_axi_arprot,
    input logic                  s_axi_arvalid,
    input logic                  s_axi_arready,
    input logic [S_AXI_ID_W-1:0] s_axi_rid,
    input logic [          63:0] s_axi_rdata,
    input logic [           1:0] s_axi_rresp,
    input logic                  s_axi_rlast,
    input logic                  s_axi_rvalid,
    input logic                  s_axi_rready,
    input logic                  m_host_req_valid,
    input logic                  m_host_req_ready,
    input logic [          19:0] m_host_req_addr,
    input logic                  m_host_req_write,
    input logic [           3:0] m_host_req_be,
    input logic [          31:0] m_host_req_wdata,
    input logic [           4:0] m_host_req_tag,
    input logic                  m_host_rsp_valid,
    input logic [           4:0] m_host_rsp_tag,
    input logic [          31:0] m_host_rsp_data,
    input logic                  m_host_rsp_err,
    input logic                  s_sba_ar_valid,
    input logic                  s_sba_ar_ready,
    input logic [          31:0] s_sba_ar_addr,
    input logic [           2:0] s_sba_ar_size,
    input logic                  s_sba_r_valid,
    input logic                  s_sba_aw_valid,
    input logic                  s_sba_aw_ready,
    input logic [          31:0] s_sba_aw_addr,
    input logic [           2:0] s_sba_aw_size,
    input logic [         127:0] s_sba_w_data,
    input logic [          15:0] s_sba_w_strb,
    input logic                  s_sba_b_valid
);

  localparam S_IDS = 1 << S_AXI_ID_W;
  localparam M_IDS = 16;
  localparam RING_W = 5;
  localparam RING = 1 << RING_W;
  localparam logic [RING_W:0] REFILL_LIMIT = 2;

  // HANDSHAKES
  wire s_ar_fire = s_axi_arvalid && s_axi_arready;
  wire s_aw_fire = s_axi_awvalid && s_axi_awready;
  wire s_w_fire = s_axi_wvalid && s_axi_wready;
  wire s_r_fire = s_axi_rvalid && s_axi_rready;
  wire s_b_fire = s_axi_bvalid && s_axi_bready;
  wire m_ar_fire = m_axi_arvalid && m_axi_arready;
  wire m_r_fire = m_axi_rvalid && m_axi_rready;

  // SLAVE READ TRACKING
  logic [7:0] s_rd_len[S_IDS][RING];
  logic [RING_W:0] s_rd_count[S_IDS];
  logic [RING_W-1:0] s_rd_head[S_IDS];
  logic [7:0] s_rd_beat[S_IDS];

  wire s_r_known = s_rd_count[s_axi_rid] != 0;
  wire s_r_last_expected = s_rd_beat[s_axi_rid] == s_rd_len[s_axi_rid][s_rd_head[s_axi_rid]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < S_IDS; id++) begin
        s_rd_count[id] <= '0;
        s_rd_head[id]  <= '0;
        s_rd_beat[id]  <= '0;
      end
    end else begin
      for (int id = 0; id < S_IDS; id++) begin
        s_rd_count[id] <= s_rd_count[id] + (s_ar_fire && (s_axi_arid == S_AXI_ID_W'(id)))
            - (s_r_fire && s_axi_rlast && s_r_known && (s_axi_rid == S_AXI_ID_W'(id)));
      end
      if (s_ar_fire) begin
        s_rd_len[s_axi_arid][s_rd_head[s_axi_arid]+s_rd_count[s_axi_arid][RING_W-1:0]] <= s_axi_arlen;
      end
      if (s_r_fire && s_r_known) begin
        if (s_axi_rlast) begin
          s_rd_beat[s_axi_rid] <= '0;
          s_rd_head[s_axi_rid] <= s_rd_head[s_axi_rid] + 1'b1;
        end else begin
          s_rd_beat[s_axi_rid] <= s_rd_beat[s_axi_rid] + 1'b1;
        end
      end
    end
  end

  // SLAVE WRITE TRACKING
  logic [7:0] s_aw_len_ring[RING];
  logic [7:0] s_w_len_ring[RING];
  logic [RING_W:0] s_wr_count[S_IDS];
  int unsigned s_aw_total;
  int unsigned s_wlast_total;
  int unsigned s_b_total;
  logic [7:0] s_w_beat;

  wire s_w_addr_known = s_wlast_total < s_aw_total;
  wire s_w_last_expected = s_w_beat == s_aw_len_ring[s_wlast_total[RING_W-1:0]];
  wire s_aw_data_early = s_aw_total < s_wlast_total;
  wire s_aw_len_matches = s_axi_awlen == s_w_len_ring[s_aw_total[RING_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_aw_total    <= 0;
      s_wlast_total <= 0;
      s_b_total     <= 0;
      s_w_beat      <= '0;
      for (int id = 0; id < S_IDS; id++) begin
        s_wr_count[id] <= '0;
      end
    end else begin
      for (int id = 0; id < S_IDS; id++) begin
        s_wr_count[id] <= s_wr_count[id] + (s_aw_fire && (s_axi_awid == S_AXI_ID_W'(id)))
            - (s_b_fire && (s_axi_bid == S_AXI_ID_W'(id)) && (s_wr_count[id] != 0));
      end
      if (s_aw_fire) begin
        s_aw_len_ring[s_aw_total[RING_W-1:0]] <= s_axi_awlen;
        s_aw_total <= s_aw_total + 1;
      end
      if (s_w_fire) begin
        if (s_axi_wlast) begin
          s_w_len_ring[s_wlast_total[RING_W-1:0]] <= s_w_beat;
          s_wlast_total <= s_wlast_total + 1;
          s_w_beat <= '0;
        end else begin
          s_w_beat <= s_w_beat + 1'b1;
        end
      end
      if (s_b_fire) begin
        s_b_total <= s_b_total + 1;
      end
    end
  end

  // MASTER READ TRACKING
  logic [7:0] m_rd_len[M_IDS][RING];
  logic [RING_W:0] m_rd_count[M_IDS];
  logic [RING_W-1:0] m_rd_head[M_IDS];
  logic [7:0] m_rd_beat[M_IDS];

  wire m_r_known = m_rd_count[m_axi_rid] != 0;
  wire m_r_last_expected = m_rd_beat[m_axi_rid] == m_rd_len[m_axi_rid][m_rd_head[m_axi_rid]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < M_IDS; id++) begin
        m_rd_count[id] <= '0;
        m_rd_head[id]  <= '0;
        m_rd_beat[id]  <= '0;
      end
    end else begin
      for (int id = 0; id < M_IDS; id++) begin
        m_rd_count[id] <= m_rd_count[id] + (m_ar_fire && (m_axi_arid == 4'(id)))
            - (m_r_fire && m_axi_rlast && m_r_known && (m_axi_rid == 4'(id)));
      end
      if (m_ar_fire) begin
        m_rd_len[m_axi_arid][m_rd_head[m_axi_arid]+m_rd_count[m_axi_arid][RING_W-1:0]] <= m_axi_arlen;
      end
      if (m_r_fire && m_r_known) begin
        if (m_axi_rlast) begin
          m_rd_beat[m_axi_rid] <= '0;
          m_rd_head[m_axi_rid] <= m_rd_head[m_axi_rid] + 1'b1;
        end else begin
          m_rd_beat[m_axi_rid] <= m_rd_beat[m_axi_rid] + 1'b1;
        end
      end
    end
  end

  // RESET
  // Every READY and VALID output is low while rst_n is low.
  assert property (@(posedge clk) !rst_n |-> !(s_axi_awready || s_axi_wready || s_axi_arready ||
      s_axi_rvalid || s_axi_bvalid || m_axi_awvalid || m_axi_wvalid || m_axi_arvalid ||
      m_axi_rready || m_axi_bready || (|s_refill_req_ready) || (|s_refill_rsp_valid) ||
      m_host_req_valid))
  else $error("tri_axi: READY or VALID output high in reset");

  // SLAVE PORT HANDSHAKES
  // In the cluster the port reset closes the inputs as soon as rst_n falls, and this unit's
  // reset follows at the next edges. An input VALID may therefore fall before its READY, but
  // only when that reset comes within two edges of the fall.
  logic       s_input_drop;
  logic [2:0] s_input_wait_reg;  // AR, AW and W valid without ready at the last edge
  logic       s_drop_pending_reg;
  logic [1:0] s_drop_age_reg;

  assign s_input_drop = (s_input_wait_reg[0] && !s_axi_arvalid) ||
      (s_input_wait_reg[1] && !s_axi_awvalid) || (s_input_wait_reg[2] && !s_axi_wvalid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_input_wait_reg <= 3'd0;
    end else begin
      s_input_wait_reg <= {
        s_axi_wvalid && !s_axi_wready,
        s_axi_awvalid && !s_axi_awready,
        s_axi_arvalid && !s_axi_arready
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_drop_pending_reg <= 1'b0;
      s_drop_age_reg     <= 2'd0;
    end else if (s_input_drop) begin
      s_drop_pending_reg <= 1'b1;
      s_drop_age_reg     <= 2'd0;
    end else if (s_drop_pending_reg) begin
      s_drop_age_reg <= s_drop_age_reg + 2'd1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(s_drop_pending_reg && s_drop_age_reg[1]))
  else $error("tri_axi: s_axi input VALID dropped before its READY without a reset");

  assert property (@(posedge clk) disable iff (!rst_n) s_axi_arvalid && !s_axi_arready |=>
      !s_axi_arvalid || $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst,
      s_axi_arlock, s_axi_arcache, s_axi_arprot}
  ))
  else $error("tri_axi: s_axi AR changed before ARREADY");

  assert property (@(posedge clk) disable iff (!rst_n) s_axi_awvalid && !s_axi_awready |=>
      !s_axi_awvalid || $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst,
      s_axi_awlock, s_axi_awcache, s_axi_awprot}
  ))
  else $error("tri_axi: s_axi AW changed before AWREADY");

  assert property (@(posedge clk) disable iff (!rst_n) s_axi_wvalid && !s_axi_wready |=>
      !s_axi_wvalid || $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ))
  else $error("tri_axi: s_axi W changed before WREADY");

  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid && !s_axi_rready |=>
      s_axi_rvalid && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ))
  else $error("tri_axi: s_axi R dropped or changed before RREADY");

  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid && !s_axi_bready |=>
      s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ))
  else $error("tri_axi: s_axi B dropped or changed before BREADY");

  // SLAVE PORT TRANSACTIONS
  assert property (@(posedge clk) disable iff (!rst_n) s_ar_fire |-> s_rd_count[s_axi_arid] < RING)
  else $error("tri_axi: checker read ring overflow");

  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> s_r_known)
  else $error("tri_axi: s_axi RID %0d has no outstanding read", s_axi_rid);

  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid && s_r_known |->
      s_axi_rlast == s_r_last_expected)
  else $error("tri_axi: s_axi RLAST wrong for RID %0d", s_axi_rid);

  assert property (@(posedge clk) disable iff (!rst_n) s_axi_wvalid && s_w_addr_known |->
      s_axi_wlast == s_w_last_expected)
  else $error("tri_axi: s_axi WLAST wrong");

  assert property (@(posedge clk) disable iff (!rst_n) s_aw_fire && s_aw_data_early |->
      s_aw_len_matches)
  else $error("tri_axi: s_axi W burst sent ahead of AW has the wrong length");

  assert property (@(posedge clk) disable iff (!rst_n) s_aw_fire |->
      (s_aw_total - s_b_total < RING) && (s_wr_count[s_axi_awid] < RING))
  else $error("tri_axi: checker write ring overflow");

  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |->
      (s_wr_count[s_axi_bid] != 0) && (s_b_total < s_wlast_total) && (s_b_total < s_aw_total))
  else $error("tri_axi: s_axi B for BID %0d without a completed write", s_axi_bid);

  // MASTER PORT HANDSHAKES
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst,
      m_axi_arlock, m_axi_arcache, m_axi_arprot}
  ))
  else $error("tri_axi: m_axi AR dropped or changed before ARREADY");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst,
      m_axi_awlock, m_axi_awcache, m_axi_awprot}
  ))
  else $error("tri_axi: m_axi AW dropped or changed before AWREADY");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("tri_axi: m_axi W dropped or changed before WREADY");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && !m_axi_rready |=>
      m_axi_rvalid && $stable(
      {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}
  ))
  else $error("tri_axi: m_axi R dropped or changed before RREADY");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && !m_axi_bready |=>
      m_axi_bvalid && $stable(
      {m_axi_bid, m_axi_bresp}
  ))
  else $error("tri_axi: m_axi B dropped or changed before BREADY");

  // MASTER PORT WRITES
  // Only the DMA (ID 5 or 7) and the system bus (ID 8) write, and every B
  // follows an accepted AW and a completed W burst. W may reach the port ahead
  // of its AW, as AXI allows, because the AW and W slices drain independently.
  // Without WID the beats of each write must follow AW order, so WLAST must
  // close every burst at the length of the AW it belongs to.
  int unsigned m_aw_total;
  int unsigned m_wlast_total;
  int unsigned m_b_total;
  logic [7:0] m_aw_len_ring[RING];
  logic [7:0] m_w_len_ring[RING];
  logic [7:0] m_w_beat;

  wire m_aw_fire = m_axi_awvalid && m_axi_awready;
  wire m_w_fire = m_axi_wvalid && m_axi_wready;
  wire m_w_addr_known = m_wlast_total < m_aw_total;
  wire m_w_last_expected = m_w_beat == m_aw_len_ring[m_wlast_total[RING_W-1:0]];
  wire m_aw_data_early = m_aw_total < m_wlast_total;
  wire m_aw_len_matches = m_axi_awlen == m_w_len_ring[m_aw_total[RING_W-1:0]];

  always @(posedge clk) begin
    if (!rst_n) begin
      m_aw_total    <= 0;
      m_wlast_total <= 0;
      m_b_total     <= 0;
      m_w_beat      <= '0;
    end else begin
      m_aw_total    <= m_aw_total + int'(m_aw_fire);
      m_wlast_total <= m_wlast_total + int'(m_w_fire && m_axi_wlast);
      m_b_total     <= m_b_total + int'(m_axi_bvalid && m_axi_bready);
      if (m_aw_fire) begin
        m_aw_len_ring[m_aw_total[RING_W-1:0]] <= m_axi_awlen;
      end
      if (m_w_fire) begin
        if (m_axi_wlast) begin
          m_w_len_ring[m_wlast_total[RING_W-1:0]] <= m_w_beat;
          m_w_beat <= '0;
        end else begin
          m_w_beat <= m_w_beat + 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      (m_axi_awid == 4'd5) || (m_axi_awid == 4'd7) || (m_axi_awid == `TRI_AXI_ID_SBA))
  else $error("tri_axi: m_axi AWID %0d is not a DMA or system bus write ID", m_axi_awid);

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && m_w_addr_known |->
      m_axi_wlast == m_w_last_expected)
  else $error("tri_axi: m_axi WLAST does not close the burst of the AW in order");

  assert property (@(posedge clk) disable iff (!rst_n) m_aw_fire && m_aw_data_early |->
      m_aw_len_matches)
  else $error("tri_axi: m_axi W burst sent ahead of AW has the wrong length");

  assert property (@(posedge clk) disable iff (!rst_n)
      ((m_aw_total >= m_wlast_total) ? m_aw_total - m_wlast_total : m_wlast_total - m_aw_total) <
      RING)
  else $error("tri_axi: checker master write ring overflow");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |->
      (m_b_total < m_wlast_total) && (m_b_total < m_aw_total))
  else $error("tri_axi: m_axi B without an outstanding write");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> m_r_known)
  else $error("tri_axi: m_axi RID %0d has no outstanding read", m_axi_rid);

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_r_known |->
      m_axi_rlast == m_r_last_expected)
  else $error("tri_axi: m_axi RLAST wrong for RID %0d", m_axi_rid);

  assert property (@(posedge clk) disable iff (!rst_n) m_ar_fire && (m_axi_arid < 4) |->
      m_rd_count[m_axi_arid] < REFILL_LIMIT)
  else $error("tri_axi: more than two refills in flight for tile %0d", m_axi_arid);

  // HOST STREAM
  assert property (@(posedge clk) disable iff (!rst_n) m_host_req_valid && !m_host_req_ready |=>
      m_host_req_valid && $stable(
      {m_host_req_addr, m_host_req_write, m_host_req_be, m_host_req_wdata, m_host_req_tag}
  ))
  else $error("tri_axi: host request dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n) m_host_req_valid |->
      (m_host_req_addr[1:0] == 2'b00) && (m_host_req_addr < 20'h8_4000))
  else $error("tri_axi: host request to offset %05h", m_host_req_addr);

  // REFILL PORTS
  logic [2:0] refill_open [4];
  logic [3:0] refill_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_beat <= '0;
      for (int tile = 0; tile < 4; tile++) begin
        refill_open[tile] <= '0;
      end
    end else begin
      for (int tile = 0; tile < 4; tile++) begin
        refill_open[tile] <= refill_open[tile]
            + (s_refill_req_valid[tile] && s_refill_req_ready[tile])
            - (s_refill_rsp_valid[tile] && s_refill_rsp_last[tile] && (refill_open[tile] != 0));
        if (s_refill_rsp_valid[tile]) begin
          refill_beat[tile] <= !s_refill_rsp_last[tile];
        end
      end
    end
  end

  for (genvar tile = 0; tile < 4; tile++) begin : gen_refill
    assert property (@(posedge clk) disable iff (!rst_n)
        s_refill_req_valid[tile] && !s_refill_req_ready[tile] |=>
        s_refill_req_valid[tile] && $stable(
        s_refill_req_addr[tile*32+:32]
    ))
    else $error("tri_axi: refill request of tile %0d dropped or changed before ready", tile);

    assert property (@(posedge clk) disable iff (!rst_n) s_refill_rsp_valid[tile] |->
        (refill_open[tile] != 0) && (s_refill_rsp_last[tile] == refill_beat[tile]))
    else $error("tri_axi: refill beat of tile %0d out of order", tile);

    assert property (@(posedge clk) disable iff (!rst_n) refill_open[tile] <= 2)
    else $error("tri_axi: more than two refills accepted for tile %0d", tile);
  end

  // HOST TAGS
  // A tag is issued again only after its response, and every response
  // carries an issued tag.
  logic [31:0] host_tag_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_tag_busy <= '0;
    end else begin
      for (int tag = 0; tag < 32; tag++) begin
        if (m_host_req_valid && m_host_req_ready && (m_host_req_tag == 5'(tag))) begin
          host_tag_busy[tag] <= 1'b1;
        end else if (m_host_rsp_valid && (m_host_rsp_tag == 5'(tag))) begin
          host_tag_busy[tag] <= 1'b0;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) m_host_req_valid |->
      !host_tag_busy[m_host_req_tag])
  else $error("tri_axi: host tag %0d issued while outstanding", m_host_req_tag);

  assert property (@(posedge clk) disable iff (!rst_n) m_host_rsp_valid |->
      host_tag_busy[m_host_rsp_tag])
  else $error("tri_axi: host response for tag %0d that is not outstanding", m_host_rsp_tag);

  // SYSTEM BUS PORT
  // One access is open at a time, from its address handshake to its R beat or
  // B, and it leaves as one beat of at most four bytes with ID 8.
  localparam logic [2:0] SBA_MAX_SIZE = 3'd2;
  localparam logic [2:0] SBA_PROT = 3'b001;

  logic sba_open;
  logic sba_open_write;
  wire  sba_ar_fire = s_sba_ar_valid && s_sba_ar_ready;
  wire  sba_aw_fire = s_sba_aw_valid && s_sba_aw_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sba_open       <= 1'b0;
      sba_open_write <= 1'b0;
    end else if (sba_ar_fire || sba_aw_fire) begin
      sba_open       <= 1'b1;
      sba_open_write <= sba_aw_fire;
    end else if (s_sba_r_valid || s_sba_b_valid) begin
      sba_open <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) s_sba_ar_valid && !s_sba_ar_ready |=>
      s_sba_ar_valid && $stable(
      {s_sba_ar_addr, s_sba_ar_size}
  ))
  else $error("tri_axi: system bus read dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n) s_sba_aw_valid && !s_sba_aw_ready |=>
      s_sba_aw_valid && $stable(
      {s_sba_aw_addr, s_sba_aw_size, s_sba_w_data, s_sba_w_strb}
  ))
  else $error("tri_axi: system bus write dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n) (sba_ar_fire || sba_aw_fire) |->
      !sba_open && !(sba_ar_fire && sba_aw_fire))
  else $error("tri_axi: a second system bus access started while one is open");

  assert property (@(posedge clk) disable iff (!rst_n) s_sba_r_valid || s_sba_b_valid |->
      sba_open && !(s_sba_r_valid && s_sba_b_valid) && (s_sba_b_valid == sba_open_write))
  else $error("tri_axi: system bus response without its access");

  assert property (@(posedge clk) disable iff (!rst_n)
      sba_ar_fire |-> s_sba_ar_size <= SBA_MAX_SIZE)
  else $error("tri_axi: system bus read of size %0d", s_sba_ar_size);

  assert property (@(posedge clk) disable iff (!rst_n)
      sba_aw_fire |-> s_sba_aw_size <= SBA_MAX_SIZE)
  else $error("tri_axi: system bus write of size %0d", s_sba_aw_size);

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && (m_axi_arid == `TRI_AXI_ID_SBA) |->
      (m_axi_arlen == 8'd0) && (m_axi_arsize <= SBA_MAX_SIZE) && (m_axi_arprot == SBA_PROT))
  else $error("tri_axi: system bus AR is not one beat of at most four bytes");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && (m_axi_awid == `TRI_AXI_ID_SBA) |->
      (m_axi_awlen == 8'd0) && (m_axi_awsize <= SBA_MAX_SIZE) && (m_axi_awprot == SBA_PROT))
  else $error("tri_axi: system bus AW is not one beat of at most four bytes");

  // The count of open DMA bursts never wraps
  assert property (@(posedge clk) disable iff (!rst_n)
      !(master.dma_aw_take && !master.dma_last_take && (&master.dma_bursts_reg)) &&
      !(master.dma_last_take && !master.dma_aw_take && (master.dma_bursts_reg == '0)))
  else $error("tri_axi: open DMA burst count wrapped");

  // SLAVE INTERNALS
  // A registered word response must find its read word pending, or its
  // write burst with an unacknowledged word.
  assert property (@(posedge clk) disable iff (!rst_n)
      slave.read_engine.s_rsp_valid |->
      slave.read_engine.slot_valid_reg[slave.read_engine.rsp_slot] &&
      slave.read_engine.slot_pending_reg[slave.read_engine.rsp_slot][slave.read_engine.rsp_word])
  else $error("tri_axi: read word response for a word that is not pending");

  assert property (@(posedge clk) disable iff (!rst_n)
      slave.write_engine.s_rsp_valid |->
      slave.write_engine.tag_busy_reg[slave.write_engine.s_rsp_index] &&
      (slave.write_engine.entry_count_reg[slave.write_engine.rsp_entry] != 0) &&
      slave.write_engine.entry_valid_reg[slave.write_engine.rsp_entry])
  else $error("tri_axi: write word response without an open write");

endmodule

bind tri_axi tri_axi_checker #(
    .S_AXI_ID_W(S_AXI_ID_W)
) axi_checker (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awlock(m_axi_awlock),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot(m_axi_awprot),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bresp(m_axi_bresp),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arlock(m_axi_arlock),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot(m_axi_arprot),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rdata(m_axi_rdata),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .s_refill_req_valid(s_refill_req_valid),
    .s_refill_req_ready(s_refill_req_ready),
    .s_refill_req_addr(s_refill_req_addr),
    .s_refill_rsp_valid(s_refill_rsp_valid),
    .s_refill_rsp_data(s_refill_rsp_data),
    .s_refill_rsp_last(s_refill_rsp_last),
    .s_refill_rsp_err(s_refill_rsp_err),
    .s_axi_awid(s_axi_awid),
    .s_axi_awaddr(s_axi_awaddr),
    .s_axi_awlen(s_axi_awlen),
    .s_axi_awsize(s_axi_awsize),
    .s_axi_awburst(s_axi_awburst),
    .s_axi_awlock(s_axi_awlock),
    .s_axi_awcache(s_axi_awcache),
    .s_axi_awprot(s_axi_awprot),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_wdata(s_axi_wdata),
    .s_axi_wstrb(s_axi_wstrb),
    .s_axi_wlast(s_axi_wlast),
    .s_axi_wvalid(s_axi_wvalid),
    .s_axi_wready(s_axi_wready),
    .s_axi_bid(s_axi_bid),
    .s_axi_bresp(s_axi_bresp),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_arid(s_axi_arid),
    .s_axi_araddr(s_axi_araddr),
    .s_axi_arlen(s_axi_arlen),
    .s_axi_arsize(s_axi_arsize),
    .s_axi_arburst(s_axi_arburst),
    .s_axi_arlock(s_axi_arlock),
    .s_axi_arcache(s_axi_arcache),
    .s_axi_arprot(s_axi_arprot),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rdata(s_axi_rdata),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .m_host_req_valid(m_host_req_valid),
    .m_host_req_ready(m_host_req_ready),
    .m_host_req_addr(m_host_req_addr),
    .m_host_req_write(m_host_req_write),
    .m_host_req_be(m_host_req_be),
    .m_host_req_wdata(m_host_req_wdata),
    .m_host_req_tag(m_host_req_tag),
    .m_host_rsp_valid(m_host_rsp_valid),
    .m_host_rsp_tag(m_host_rsp_tag),
    .m_host_rsp_data(m_host_rsp_data),
    .m_host_rsp_err(m_host_rsp_err),
    .s_sba_ar_valid(s_sba_ar_valid),
    .s_sba_ar_ready(s_sba_ar_ready),
    .s_sba_ar_addr(s_sba_ar_addr),
    .s_sba_ar_size(s_sba_ar_size),
    .s_sba_r_valid(s_sba_r_valid),
    .s_sba_aw_valid(s_sba_aw_valid),
    .s_sba_aw_ready(s_sba_aw_ready),
    .s_sba_aw_addr(s_sba_aw_addr),
    .s_sba_aw_size(s_sba_aw_size),
    .s_sba_w_data(s_sba_w_data),
    .s_sba_w_strb(s_sba_w_strb),
    .s_sba_b_valid(s_sba_b_valid)
);

// COVER POINTS
module tri_axi_cover (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] m_axi_rid,
    input logic [1:0] m_axi_rresp,
    input logic       m_axi_rlast,
    input logic       m_axi_rvalid,
    input logic       m_axi_rready,
    input logic [1:0] m_axi_bresp,
    input logic       m_axi_bvalid,
    input logic       m_axi_bready,
    input logic [3:0] s_refill_rsp_valid,
    input logic [3:0] s_refill_rsp_err,
    input logic [1:0] s_axi_awburst,
    input logic       s_axi_awvalid,
    input logic       s_axi_awready,
    input logic [1:0] s_axi_arburst,
    input logic       s_axi_arlock,
    input logic       s_axi_arvalid,
    input logic       s_axi_arready,
    input logic [1:0] s_axi_bresp,
    input logic       s_axi_bvalid,
    input logic       s_axi_bready,
    input logic [1:0] s_axi_rresp,
    input logic       s_axi_rvalid,
    input logic       s_axi_rready,
    input logic       sba_behind_dma,
    input logic       sba_error
);

  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  // An R beat of another ID between two beats of one burst
  logic       burst_open_reg;
  logic [3:0] burst_id_reg;
  logic       reset_reg;
  wire        r_beat = m_axi_rvalid && m_axi_rready;

  always_ff @(posedge clk) begin
    reset_reg <= !rst_n;
    if (!rst_n) begin
      burst_open_reg <= 1'b0;
      burst_id_reg   <= 4'd0;
    end else if (r_beat) begin
      burst_open_reg <= !m_axi_rlast;
      burst_id_reg   <= m_axi_rid;
    end
  end

  c_axi_read_interleave :
  cover property (@(posedge clk) disable iff (!rst_n)
    r_beat && burst_open_reg && m_axi_rid != burst_id_reg);

  c_axi_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) r_beat && m_axi_rresp == RespSlverr);

  c_axi_read_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) r_beat && m_axi_rresp == RespDecerr);

  c_axi_write_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid && m_axi_bready && m_axi_bresp[1]);

  c_axi_refill_error :
  cover property (@(posedge clk) disable iff (!rst_n) |(s_refill_rsp_valid & s_refill_rsp_err));

  c_axi_host_wrap_read :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_axi_arvalid && s_axi_arready && s_axi_arburst == BurstWrap);

  c_axi_host_fixed_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_axi_awvalid && s_axi_awready && s_axi_awburst == BurstFixed);

  c_axi_host_exclusive :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_axi_arvalid && s_axi_arready && s_axi_arlock);

  c_axi_host_read_decerr :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid && s_axi_rready && s_axi_rresp == RespDecerr);

  c_axi_host_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid && s_axi_bready && s_axi_bresp == RespSlverr);

  // A system bus write whose beat waits for the beats of earlier DMA bursts
  c_axi_sba_write_behind_dma :
  cover property (@(posedge clk) disable iff (!rst_n) sba_behind_dma);

  c_axi_sba_error :
  cover property (@(posedge clk) disable iff (!rst_n) sba_error);

  // An address taken in the first cycle after reset
  c_axi_host_first_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
    reset_reg && (s_axi_arvalid && s_axi_arready || s_axi_awvalid && s_axi_awready));

endmodule

bind tri_axi tri_axi_cover u_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .m_axi_rid         (m_axi_rid),
    .m_axi_rresp       (m_axi_rresp),
    .m_axi_rlast       (m_axi_rlast),
    .m_axi_rvalid      (m_axi_rvalid),
    .m_axi_rready      (m_axi_rready),
    .m_axi_bresp       (m_axi_bresp),
    .m_axi_bvalid      (m_axi_bvalid),
    .m_axi_bready      (m_axi_bready),
    .s_refill_rsp_valid(s_refill_rsp_valid),
    .s_refill_rsp_err  (s_refill_rsp_err),
    .s_axi_awburst     (s_axi_awburst),
    .s_axi_awvalid     (s_axi_awvalid),
    .s_axi_awready     (s_axi_awready),
    .s_axi_arburst     (s_axi_arburst),
    .s_axi_arlock      (s_axi_arlock),
    .s_axi_arvalid     (s_axi_arvalid),
    .s_axi_arready     (s_axi_arready),
    .s_axi_bresp       (s_axi_bresp),
    .s_axi_bvalid      (s_axi_bvalid),
    .s_axi_bready      (s_axi_bready),
    .s_axi_rresp       (s_axi_rresp),
    .s_axi_rvalid      (s_axi_rvalid),
    .s_axi_rready      (s_axi_rready),
    .sba_behind_dma    (master.sba_aw_send && (master.dma_bursts_next != '0)),
    .sba_error         ((s_sba_r_valid && s_sba_r_resp[1]) || (s_sba_b_valid && s_sba_b_resp[1]))
);
