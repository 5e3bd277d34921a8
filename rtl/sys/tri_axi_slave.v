// Host AXI4 slave: turns 64-bit bursts into word requests toward the system node.
module tri_axi_slave #(
    parameter S_AXI_ID_W = 4
) (
    input wire clk,
    input wire rst_n,

    // WRITE ADDRESS
    input  wire [S_AXI_ID_W-1:0] s_axi_awid,
    input  wire [          31:0] s_axi_awaddr,
    input  wire [           7:0] s_axi_awlen,
    input  wire [           2:0] s_axi_awsize,
    input  wire [           1:0] s_axi_awburst,
    input  wire                  s_axi_awlock,
    input  wire [           3:0] s_axi_awcache,
    input  wire [           2:0] s_axi_awprot,
    input  wire                  s_axi_awvalid,
    output wire                  s_axi_awready,

    // WRITE DATA
    input  wire [63:0] s_axi_wdata,
    input  wire [ 7:0] s_axi_wstrb,
    input  wire        s_axi_wlast,
    input  wire        s_axi_wvalid,
    output wire        s_axi_wready,

    // WRITE RESPONSE
    output wire [S_AXI_ID_W-1:0] s_axi_bid,
    output wire [           1:0] s_axi_bresp,
    output wire                  s_axi_bvalid,
    input  wire                  s_axi_bready,

    // READ ADDRESS
    input  wire [S_AXI_ID_W-1:0] s_axi_arid,
    input  wire [          31:0] s_axi_araddr,
    input  wire [           7:0] s_axi_arlen,
    input  wire [           2:0] s_axi_arsize,
    input  wire [           1:0] s_axi_arburst,
    input  wire                  s_axi_arlock,
    input  wire [           3:0] s_axi_arcache,
    input  wire [           2:0] s_axi_arprot,
    input  wire                  s_axi_arvalid,
    output wire                  s_axi_arready,

    // READ DATA
    output wire [S_AXI_ID_W-1:0] s_axi_rid,
    output wire [          63:0] s_axi_rdata,
    output wire [           1:0] s_axi_rresp,
    output wire                  s_axi_rlast,
    output wire                  s_axi_rvalid,
    input  wire                  s_axi_rready,

    // HOST WORD REQUESTS
    output wire        m_host_req_valid,
    input  wire        m_host_req_ready,
    output wire [19:0] m_host_req_addr,
    output wire        m_host_req_write,
    output wire [ 3:0] m_host_req_be,
    output wire [31:0] m_host_req_wdata,
    output wire [ 4:0] m_host_req_tag,

    // HOST WORD RESPONSES
    input wire        m_host_rsp_valid,
    input wire [ 4:0] m_host_rsp_tag,
    input wire [31:0] m_host_rsp_data,
    input wire        m_host_rsp_err
);

  localparam ADDR_QUEUE_DEPTH_W = 2;
  localparam DATA_QUEUE_DEPTH_W = 2;
  localparam ADDR_W = 20;  // window offset bits
  localparam ADDR_ENTRY_W = S_AXI_ID_W + ADDR_W + 8 + 2 + 2;
  localparam DATA_ENTRY_W = 64 + 8;
  localparam REQ_W = ADDR_W + 1 + 4 + 32 + 5;
  localparam R_W = S_AXI_ID_W + 64 + 2 + 1;
  localparam B_W = S_AXI_ID_W + 2;

  // Upper address bits are not decoded because the interconnect only routes
  // window addresses here. Exclusive accesses are performed as normal
  // accesses and answered OKAY.
  /* verilator lint_off UNUSEDSIGNAL */  // upper address, lock, cache and prot do not change an access; WLAST follows from AxLEN
  wire unused_inputs;
  assign unused_inputs = &{1'b0, s_axi_awaddr[31:ADDR_W], s_axi_araddr[31:ADDR_W],
                           s_axi_awlock, s_axi_arlock, s_axi_awcache, s_axi_arcache,
                           s_axi_awprot, s_axi_arprot, s_axi_wlast};
  /* verilator lint_on UNUSEDSIGNAL */

  wire [             1:0] aw_size;
  wire [             1:0] ar_size;
  wire                    aw_queue_ready;
  wire                    aw_head_valid;
  wire                    aw_head_ready;
  wire [ADDR_ENTRY_W-1:0] aw_head;
  wire                    ar_queue_ready;
  wire                    ar_head_valid;
  wire                    ar_head_ready;
  wire [ADDR_ENTRY_W-1:0] ar_head;
  wire                    w_queue_ready;
  wire                    w_head_valid;
  wire                    w_head_ready;
  wire [DATA_ENTRY_W-1:0] w_head;

  wire                    read_req_valid;
  wire                    read_req_grant;
  wire [      ADDR_W-1:0] read_req_addr;
  wire [             3:0] read_req_be;
  wire [             4:0] read_req_tag;
  wire                    write_req_valid;
  wire                    write_req_grant;
  wire [      ADDR_W-1:0] write_req_addr;
  wire [             3:0] write_req_be;
  wire [            31:0] write_req_wdata;
  wire [             4:0] write_req_tag;

  wire [             1:0] issue_grant;
  wire                    issue_index;
  wire                    issue_valid;
  wire                    req_slice_ready;
  wire [       REQ_W-1:0] req_slice_in;
  wire                    req_slice_valid;
  wire [       REQ_W-1:0] req_slice_out;

  reg                     rsp_valid_reg;
  reg  [             4:0] rsp_tag_reg;
  reg  [            31:0] rsp_data_reg;
  reg                     rsp_err_reg;

  wire                    r_engine_valid;
  wire                    r_engine_ready;
  wire [  S_AXI_ID_W-1:0] r_engine_id;
  wire [            63:0] r_engine_data;
  wire [             1:0] r_engine_resp;
  wire                    r_engine_last;
  wire                    r_slice_valid;
  wire [         R_W-1:0] r_slice_out;
  wire                    b_engine_valid;
  wire                    b_engine_ready;
  wire [  S_AXI_ID_W-1:0] b_engine_id;
  wire [             1:0] b_engine_resp;
  wire                    b_slice_valid;
  wire [         B_W-1:0] b_slice_out;

  // Sizes above 64 bits are illegal on this port and are taken as 64 bits.
  assign aw_size = s_axi_awsize[2] ? 2'd3 : s_axi_awsize[1:0];
  assign ar_size = s_axi_arsize[2] ? 2'd3 : s_axi_arsize[1:0];

  // ADDRESS AND DATA QUEUES
  tri_axi_fifo #(
      .WIDTH  (ADDR_ENTRY_W),
      .DEPTH_W(ADDR_QUEUE_DEPTH_W)
  ) aw_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_axi_awvalid && rst_n),
      .s_ready(aw_queue_ready),
      .s_data ({s_axi_awid, s_axi_awaddr[ADDR_W-1:0], s_axi_awlen, aw_size, s_axi_awburst}),
      .m_valid(aw_head_valid),
      .m_ready(aw_head_ready),
      .m_data (aw_head)
  );

  tri_axi_fifo #(
      .WIDTH  (ADDR_ENTRY_W),
      .DEPTH_W(ADDR_QUEUE_DEPTH_W)
  ) ar_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_axi_arvalid && rst_n),
      .s_ready(ar_queue_ready),
      .s_data ({s_axi_arid, s_axi_araddr[ADDR_W-1:0], s_axi_arlen, ar_size, s_axi_arburst}),
      .m_valid(ar_head_valid),
      .m_ready(ar_head_ready),
      .m_data (ar_head)
  );

  tri_axi_fifo #(
      .WIDTH  (DATA_ENTRY_W),
      .DEPTH_W(DATA_QUEUE_DEPTH_W)
  ) w_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_axi_wvalid && rst_n),
      .s_ready(w_queue_ready),
      .s_data ({s_axi_wdata, s_axi_wstrb}),
      .m_valid(w_head_valid),
      .m_ready(w_head_ready),
      .m_data (w_head)
  );

  assign s_axi_awready = rst_n && aw_queue_ready;
  assign s_axi_arready = rst_n && ar_queue_ready;
  assign s_axi_wready  = rst_n && w_queue_ready;

  // BURST ENGINES
  tri_axi_slave_read #(
      .ID_W(S_AXI_ID_W)
  ) read_engine (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_ar_valid (ar_head_valid),
      .s_ar_ready (ar_head_ready),
      .s_ar_id    (ar_head[ADDR_ENTRY_W-1-:S_AXI_ID_W]),
      .s_ar_addr  (ar_head[12+:ADDR_W]),
      .s_ar_len   (ar_head[4+:8]),
      .s_ar_size  (ar_head[2+:2]),
      .s_ar_burst (ar_head[0+:2]),
      .m_req_valid(read_req_valid),
      .m_req_grant(read_req_grant),
      .m_req_addr (read_req_addr),
      .m_req_be   (read_req_be),
      .m_req_tag  (read_req_tag),
      .s_rsp_valid(rsp_valid_reg && !rsp_tag_reg[4]),
      .s_rsp_index(rsp_tag_reg[3:0]),
      .s_rsp_data (rsp_data_reg),
      .s_rsp_err  (rsp_err_reg),
      .m_r_valid  (r_engine_valid),
      .m_r_ready  (r_engine_ready),
      .m_r_id     (r_engine_id),
      .m_r_data   (r_engine_data),
      .m_r_resp   (r_engine_resp),
      .m_r_last   (r_engine_last)
  );

  tri_axi_slave_write #(
      .ID_W(S_AXI_ID_W)
  ) write_engine (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_aw_valid (aw_head_valid),
      .s_aw_ready (aw_head_ready),
      .s_aw_id    (aw_head[ADDR_ENTRY_W-1-:S_AXI_ID_W]),
      .s_aw_addr  (aw_head[12+:ADDR_W]),
      .s_aw_len   (aw_head[4+:8]),
      .s_aw_size  (aw_head[2+:2]),
      .s_aw_burst (aw_head[0+:2]),
      .s_w_valid  (w_head_valid),
      .s_w_ready  (w_head_ready),
      .s_w_data   (w_head[8+:64]),
      .s_w_strb   (w_head[0+:8]),
      .m_req_valid(write_req_valid),
      .m_req_grant(write_req_grant),
      .m_req_addr (write_req_addr),
      .m_req_be   (write_req_be),
      .m_req_wdata(write_req_wdata),
      .m_req_tag  (write_req_tag),
      .s_rsp_valid(rsp_valid_reg && rsp_tag_reg[4]),
      .s_rsp_index(rsp_tag_reg[3:0]),
      .s_rsp_err  (rsp_err_reg),
      .m_b_valid  (b_engine_valid),
      .m_b_ready  (b_engine_ready),
      .m_b_id     (b_engine_id),
      .m_b_resp   (b_engine_resp)
  );

  // WORD REQUEST ARBITRATION
  tri_axi_rr_arbiter #(
      .NUM    (2),
      .INDEX_W(1)
  ) issue_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    ({write_req_valid, read_req_valid}),
      .advance    (req_slice_ready),
      .grant      (issue_grant),
      .grant_index(issue_index),
      .grant_valid(issue_valid)
  );

  assign read_req_grant = issue_grant[0] && req_slice_ready;
  assign write_req_grant = issue_grant[1] && req_slice_ready;
  assign req_slice_in    = issue_index ?
      {write_req_addr, 1'b1, write_req_be, write_req_wdata, write_req_tag} :
      {read_req_addr, 1'b0, read_req_be, 32'd0, read_req_tag};

  tri_axi_skid #(
      .WIDTH(REQ_W)
  ) req_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue_valid),
      .s_ready(req_slice_ready),
      .s_data (req_slice_in),
      .m_valid(req_slice_valid),
      .m_ready(m_host_req_ready),
      .m_data (req_slice_out)
  );

  assign m_host_req_valid = rst_n && req_slice_valid;
  assign m_host_req_addr  = req_slice_out[REQ_W-1-:ADDR_W];
  assign m_host_req_write = req_slice_out[41];
  assign m_host_req_be    = req_slice_out[37+:4];
  assign m_host_req_wdata = req_slice_out[5+:32];
  assign m_host_req_tag   = req_slice_out[0+:5];

  // HOST WORD RESPONSES
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= m_host_rsp_valid;
    end
  end

  always @(posedge clk) begin
    rsp_tag_reg  <= m_host_rsp_tag;
    rsp_data_reg <= m_host_rsp_data;
    rsp_err_reg  <= m_host_rsp_err;
  end

  // READ DATA AND WRITE RESPONSE SLICES
  tri_axi_skid #(
      .WIDTH(R_W)
  ) r_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(r_engine_valid),
      .s_ready(r_engine_ready),
      .s_data ({r_engine_id, r_engine_data, r_engine_resp, r_engine_last}),
      .m_valid(r_slice_valid),
      .m_ready(s_axi_rready),
      .m_data (r_slice_out)
  );

  assign s_axi_rvalid = rst_n && r_slice_valid;
  assign s_axi_rid    = r_slice_out[R_W-1-:S_AXI_ID_W];
  assign s_axi_rdata  = r_slice_out[3+:64];
  assign s_axi_rresp  = r_slice_out[1+:2];
  assign s_axi_rlast  = r_slice_out[0];

  tri_axi_skid #(
      .WIDTH(B_W)
  ) b_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(b_engine_valid),
      .s_ready(b_engine_ready),
      .s_data ({b_engine_id, b_engine_resp}),
      .m_valid(b_slice_valid),
      .m_ready(s_axi_bready),
      .m_data (b_slice_out)
  );

  assign s_axi_bvalid = rst_n && b_slice_valid;
  assign s_axi_bid    = b_slice_out[B_W-1-:S_AXI_ID_W];
  assign s_axi_bresp  = b_slice_out[1:0];

endmodule
