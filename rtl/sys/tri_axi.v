// AXI4 system port of the cluster: the refill master and the host slave.
module tri_axi #(
    parameter S_AXI_ID_W = 4
) (
    input wire clk,
    input wire rst_n,

    // MASTER WRITE ADDRESS
    output wire [3:0] m_axi_awid,
    output wire [31:0] m_axi_awaddr,
    output wire [7:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire m_axi_awlock,
    output wire [3:0] m_axi_awcache,
    output wire [2:0] m_axi_awprot,
    output wire m_axi_awvalid,
    input wire m_axi_awready,

    // MASTER WRITE DATA
    output wire [127:0] m_axi_wdata,
    output wire [15:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,

    // MASTER WRITE RESPONSE
    input wire [3:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,

    // MASTER READ ADDRESS
    output wire [3:0] m_axi_arid,
    output wire [31:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire m_axi_arlock,
    output wire [3:0] m_axi_arcache,
    output wire [2:0] m_axi_arprot,
    output wire m_axi_arvalid,
    input wire m_axi_arready,

    // MASTER READ DATA
    input wire [3:0] m_axi_rid,
    input wire [127:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready,

    // REFILLS
    input  wire [  3:0] s_refill_req_valid,
    output wire [  3:0] s_refill_req_ready,
    input  wire [127:0] s_refill_req_addr,
    output wire [  3:0] s_refill_rsp_valid,
    output wire [511:0] s_refill_rsp_data,
    output wire [  3:0] s_refill_rsp_last,
    output wire [  3:0] s_refill_rsp_err,

    // SLAVE WRITE ADDRESS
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

    // SLAVE WRITE DATA
    input wire [63:0] s_axi_wdata,
    input wire [7:0] s_axi_wstrb,
    input wire s_axi_wlast,
    input wire s_axi_wvalid,
    output wire s_axi_wready,

    // SLAVE WRITE RESPONSE
    output wire [S_AXI_ID_W-1:0] s_axi_bid,
    output wire [           1:0] s_axi_bresp,
    output wire                  s_axi_bvalid,
    input  wire                  s_axi_bready,

    // SLAVE READ ADDRESS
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

    // SLAVE READ DATA
    output wire [S_AXI_ID_W-1:0] s_axi_rid,
    output wire [          63:0] s_axi_rdata,
    output wire [           1:0] s_axi_rresp,
    output wire                  s_axi_rlast,
    output wire                  s_axi_rvalid,
    input  wire                  s_axi_rready,

    // HOST WORD REQUESTS
    output wire m_host_req_valid,
    input wire m_host_req_ready,
    output wire [19:0] m_host_req_addr,
    output wire m_host_req_write,
    output wire [3:0] m_host_req_be,
    output wire [31:0] m_host_req_wdata,
    output wire [4:0] m_host_req_tag,

    // HOST WORD RESPONSES
    input wire m_host_rsp_valid,
    input wire [4:0] m_host_rsp_tag,
    input wire [31:0] m_host_rsp_data,
    input wire m_host_rsp_err
);

  tri_axi_master master (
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
      .s_refill_rsp_err(s_refill_rsp_err)
  );

  tri_axi_slave #(
      .S_AXI_ID_W(S_AXI_ID_W)
  ) slave (
      .clk(clk),
      .rst_n(rst_n),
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
      .m_host_rsp_err(m_host_rsp_err)
  );

endmodule
