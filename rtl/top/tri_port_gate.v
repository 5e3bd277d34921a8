// Port reset gating of the AXI handshakes and host interrupts at the cluster boundary.
module tri_port_gate (
    input wire port_rst_n,

    // AXI SLAVE, PINS
    input  wire s_axi_awvalid,
    output wire s_axi_awready,
    input  wire s_axi_wvalid,
    output wire s_axi_wready,
    output wire s_axi_bvalid,
    input  wire s_axi_bready,
    input  wire s_axi_arvalid,
    output wire s_axi_arready,
    output wire s_axi_rvalid,
    input  wire s_axi_rready,

    // AXI SLAVE, SYSTEM NODE
    output wire node_s_axi_awvalid,
    input  wire node_s_axi_awready,
    output wire node_s_axi_wvalid,
    input  wire node_s_axi_wready,
    input  wire node_s_axi_bvalid,
    output wire node_s_axi_bready,
    output wire node_s_axi_arvalid,
    input  wire node_s_axi_arready,
    input  wire node_s_axi_rvalid,
    output wire node_s_axi_rready,

    // AXI MASTER, PINS
    output wire m_axi_awvalid,
    input  wire m_axi_awready,
    output wire m_axi_wvalid,
    input  wire m_axi_wready,
    input  wire m_axi_bvalid,
    output wire m_axi_bready,
    output wire m_axi_arvalid,
    input  wire m_axi_arready,
    input  wire m_axi_rvalid,
    output wire m_axi_rready,

    // AXI MASTER, SYSTEM NODE
    input  wire node_m_axi_awvalid,
    output wire node_m_axi_awready,
    input  wire node_m_axi_wvalid,
    output wire node_m_axi_wready,
    output wire node_m_axi_bvalid,
    input  wire node_m_axi_bready,
    input  wire node_m_axi_arvalid,
    output wire node_m_axi_arready,
    output wire node_m_axi_rvalid,
    input  wire node_m_axi_rready,

    // HOST INTERRUPTS
    input  wire [1:0] node_irq_host_dma,
    input  wire       node_irq_host_err,
    output wire [1:0] irq_host_dma,
    output wire       irq_host_err
);

  // Each handshake is gated on both sides, so the system node takes a
  // transfer exactly when the pins show one.

  // AXI SLAVE
  assign s_axi_awready      = port_rst_n && node_s_axi_awready;
  assign node_s_axi_awvalid = port_rst_n && s_axi_awvalid;
  assign s_axi_wready       = port_rst_n && node_s_axi_wready;
  assign node_s_axi_wvalid  = port_rst_n && s_axi_wvalid;
  assign s_axi_bvalid       = port_rst_n && node_s_axi_bvalid;
  assign node_s_axi_bready  = port_rst_n && s_axi_bready;
  assign s_axi_arready      = port_rst_n && node_s_axi_arready;
  assign node_s_axi_arvalid = port_rst_n && s_axi_arvalid;
  assign s_axi_rvalid       = port_rst_n && node_s_axi_rvalid;
  assign node_s_axi_rready  = port_rst_n && s_axi_rready;

  // AXI MASTER
  assign m_axi_awvalid      = port_rst_n && node_m_axi_awvalid;
  assign node_m_axi_awready = port_rst_n && m_axi_awready;
  assign m_axi_wvalid       = port_rst_n && node_m_axi_wvalid;
  assign node_m_axi_wready  = port_rst_n && m_axi_wready;
  assign node_m_axi_bvalid  = port_rst_n && m_axi_bvalid;
  assign m_axi_bready       = port_rst_n && node_m_axi_bready;
  assign m_axi_arvalid      = port_rst_n && node_m_axi_arvalid;
  assign node_m_axi_arready = port_rst_n && m_axi_arready;
  assign node_m_axi_rvalid  = port_rst_n && m_axi_rvalid;
  assign m_axi_rready       = port_rst_n && node_m_axi_rready;

  // HOST INTERRUPTS
  assign irq_host_dma       = node_irq_host_dma & {2{port_rst_n}};
  assign irq_host_err       = port_rst_n && node_irq_host_err;

endmodule
