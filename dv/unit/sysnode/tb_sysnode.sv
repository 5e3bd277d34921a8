`include "tri_defs.vh"

module tb_sysnode;

  localparam int NH = `TRI_NUM_HARTS;
  localparam int NB = `TRI_NUM_BANKS;
  localparam int NT = `TRI_NUM_TILES;
  localparam int NL = NT * `TRI_LINK_LANES;
  localparam int NC = NH * 8;
`ifdef TB_PERF_HARTS
  localparam int PC = `TB_PERF_HARTS * 8;
`else
  localparam int PC = NC;
`endif
  localparam int REQ_W = `TRI_REQ_W;
  localparam int RSP_W = `TRI_RSP_W;
  localparam int ROW_W = `TRI_ROW_W;
  localparam int IDW = 4;
  localparam int HOST = NT;
  localparam int LANE_DEPTH = `TRI_QUAD_LANE_DEPTH;
  localparam logic [31:0] WBASE = 32'h1000_0000;
  localparam logic [31:0] REGS = 32'h0008_0000;
  localparam logic [31:0] SYNC = 32'h0000_1000;
  localparam logic [31:0] DMA = 32'h0000_2000;
  localparam logic [31:0] DBG = 32'h0000_3000;

  // Register values from the interface specification
  localparam logic [31:0] ID_VALUE = 32'h5452_4931;
  localparam logic [31:0] CONFIG_VALUE = 32'h0002_0447;

  localparam logic [3:0] OP_READ = 4'd0;
  localparam logic [3:0] OP_WRITE = 4'd1;
  localparam logic [3:0] OP_AMOADD = 4'd5;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int cyc = 0;
  int errors = 0;
  int case_errors = 0;
  int cases_passed = 0;
  int cases_failed = 0;

  // DUT PORTS
  logic [1:0] irq_host_dma;
  logic irq_host_err;
  logic [3:0] m_axi_awid, m_axi_arid;
  logic [31:0] m_axi_awaddr, m_axi_araddr;
  logic [7:0] m_axi_awlen, m_axi_arlen;
  logic [2:0] m_axi_awsize, m_axi_arsize, m_axi_awprot, m_axi_arprot;
  logic [1:0] m_axi_awburst, m_axi_arburst;
  logic m_axi_awlock, m_axi_arlock;
  logic [3:0] m_axi_awcache, m_axi_arcache;
  logic m_axi_awvalid, m_axi_arvalid, m_axi_wvalid, m_axi_wlast, m_axi_bready, m_axi_rready;
  logic [127:0] m_axi_wdata;
  logic [ 15:0] m_axi_wstrb;

  logic [IDW-1:0] s_axi_awid = '0, s_axi_arid = '0;
  logic [31:0] s_axi_awaddr = '0, s_axi_araddr = '0;
  logic [7:0] s_axi_awlen = '0, s_axi_arlen = '0;
  logic [2:0] s_axi_awsize = '0, s_axi_arsize = '0;
  logic [1:0] s_axi_awburst = '0, s_axi_arburst = '0;
  logic s_axi_awvalid = 1'b0, s_axi_arvalid = 1'b0, s_axi_wvalid = 1'b0, s_axi_wlast = 1'b0;
  logic [63:0] s_axi_wdata = '0;
  logic [ 7:0] s_axi_wstrb = '0;
  logic s_axi_bready = 1'b0, s_axi_rready = 1'b0;
  logic s_axi_awready, s_axi_arready, s_axi_wready, s_axi_bvalid, s_axi_rvalid, s_axi_rlast;
  logic [IDW-1:0] s_axi_bid, s_axi_rid;
  logic [1:0] s_axi_bresp, s_axi_rresp;
  logic [63:0] s_axi_rdata;

  logic [NL-1:0] m_sys_req_valid;
  logic [NL*REQ_W-1:0] m_sys_req;
  logic [NB-1:0] s_sys_credit = '0;
  logic [NB-1:0] s_sys_rsp_valid = '0;
  logic [NB*RSP_W-1:0] s_sys_rsp = '0;
  logic [NT-1:0] s_sysreg_req_valid = '0;
  logic [NT-1:0] s_sysreg_req_ready;
  logic [NT*REQ_W-1:0] s_sysreg_req = '0;
  logic [NT-1:0] m_sysreg_rsp_valid;
  logic [NT*RSP_W-1:0] m_sysreg_rsp;
  logic [NT-1:0] s_refill_req_ready, s_refill_rsp_valid, s_refill_rsp_last, s_refill_rsp_err;
  logic [NT*128-1:0] s_refill_rsp_data;

  logic [ NH*32-1:0] boot_addr;
  logic [NH-1:0] fetch_enable, irq_software, irq_timer, irq_dma, event_pulse;
  logic [NH*8-1:0] perf_event = '0;
  logic [NH-1:0] buserr_valid = '0;
  logic [NH*32-1:0] buserr_addr = '0;
  logic [63:0] mtime;
  logic [4*`TRI_REGION_W-1:0] region_cfg;
  logic [NB-1:0] ecc_inject_arm;
  logic [38:0] ecc_inject_mask;
  logic [NB-1:0] ecc_inject_done = '0, ecc_corrected = '0, ecc_uncorrectable = '0;
  logic [NB*ROW_W-1:0] ecc_row = '0;
  logic [NH-1:0] m_dbg_halt_req, m_dbg_resume_req, m_dbg_reset_halt;
  logic m_dbg_stop, m_dbg_hart_reset, m_dbg_cache_inval, m_dbg_fetch_err;
  logic [NT-1:0] m_dbg_cmd_start, m_dbg_cmd_abort, m_dbg_fetch_valid;
  logic [1:0] m_dbg_cmd_core, m_dbg_fetch_core;
  logic [31:0] m_dbg_cmd_data0, m_dbg_cmd_data1;
  logic [`TRI_LINE_W-1:0] m_dbg_fetch_data;

  tri_sysnode #(
      .WINDOW_BASE(WBASE),
      .S_AXI_ID_W (IDW)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .irq_host_dma      (irq_host_dma),
      .irq_host_err      (irq_host_err),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (1'b1),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (1'b1),
      .m_axi_bid         (4'd0),
      .m_axi_bresp       (2'd0),
      .m_axi_bvalid      (1'b0),
      .m_axi_bready      (m_axi_bready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (1'b1),
      .m_axi_rid         (4'd0),
      .m_axi_rdata       (128'd0),
      .m_axi_rresp       (2'd0),
      .m_axi_rlast       (1'b0),
      .m_axi_rvalid      (1'b0),
      .m_axi_rready      (m_axi_rready),
      .s_axi_awid        (s_axi_awid),
      .s_axi_awaddr      (s_axi_awaddr),
      .s_axi_awlen       (s_axi_awlen),
      .s_axi_awsize      (s_axi_awsize),
      .s_axi_awburst     (s_axi_awburst),
      .s_axi_awlock      (1'b0),
      .s_axi_awcache     (4'd0),
      .s_axi_awprot      (3'd0),
      .s_axi_awvalid     (s_axi_awvalid),
      .s_axi_awready     (s_axi_awready),
      .s_axi_wdata       (s_axi_wdata),
      .s_axi_wstrb       (s_axi_wstrb),
      .s_axi_wlast       (s_axi_wlast),
      .s_axi_wvalid      (s_axi_wvalid),
      .s_axi_wready      (s_axi_wready),
      .s_axi_bid         (s_axi_bid),
      .s_axi_bresp       (s_axi_bresp),
      .s_axi_bvalid      (s_axi_bvalid),
      .s_axi_bready      (s_axi_bready),
      .s_axi_arid        (s_axi_arid),
      .s_axi_araddr      (s_axi_araddr),
      .s_axi_arlen       (s_axi_arlen),
      .s_axi_arsize      (s_axi_arsize),
      .s_axi_arburst     (s_axi_arburst),
      .s_axi_arlock      (1'b0),
      .s_axi_arcache     (4'd0),
      .s_axi_arprot      (3'd0),
      .s_axi_arvalid     (s_axi_arvalid),
      .s_axi_arready     (s_axi_arready),
      .s_axi_rid         (s_axi_rid),
      .s_axi_rdata       (s_axi_rdata),
      .s_axi_rresp       (s_axi_rresp),
      .s_axi_rlast       (s_axi_rlast),
      .s_axi_rvalid      (s_axi_rvalid),
      .s_axi_rready      (s_axi_rready),
      .m_sys_req_valid   (m_sys_req_valid),
      .m_sys_req         (m_sys_req),
      .s_sys_credit      (s_sys_credit),
      .s_sys_rsp_valid   (s_sys_rsp_valid),
      .s_sys_rsp         (s_sys_rsp),
      .s_sysreg_req_valid(s_sysreg_req_valid),
      .s_sysreg_req_ready(s_sysreg_req_ready),
      .s_sysreg_req      (s_sysreg_req),
      .m_sysreg_rsp_valid(m_sysreg_rsp_valid),
      .m_sysreg_rsp      (m_sysreg_rsp),
      .s_refill_req_valid(4'd0),
      .s_refill_req_ready(s_refill_req_ready),
      .s_refill_req_addr (128'd0),
      .s_refill_rsp_valid(s_refill_rsp_valid),
      .s_refill_rsp_data (s_refill_rsp_data),
      .s_refill_rsp_last (s_refill_rsp_last),
      .s_refill_rsp_err  (s_refill_rsp_err),
      .boot_addr         (boot_addr),
      .fetch_enable      (fetch_enable),
      .irq_software      (irq_software),
      .irq_timer         (irq_timer),
      .irq_dma           (irq_dma),
      .event_pulse       (event_pulse),
      .perf_event        (perf_event),
      .buserr_valid      (buserr_valid),
      .buserr_addr       (buserr_addr),
      .mtime             (mtime),
      .region_cfg        (region_cfg),
      .ecc_inject_arm    (ecc_inject_arm),
      .ecc_inject_mask   (ecc_inject_mask),
      .ecc_inject_done   (ecc_inject_done),
      .ecc_corrected     (ecc_corrected),
      .ecc_uncorrectable (ecc_uncorrectable),
      .ecc_row           (ecc_row),
      .m_dbg_halt_req    (m_dbg_halt_req),
      .m_dbg_resume_req  (m_dbg_resume_req),
      .m_dbg_reset_halt  (m_dbg_reset_halt),
      .m_dbg_stop        (m_dbg_stop),
      .m_dbg_hart_reset  (m_dbg_hart_reset),
      .m_dbg_cache_inval (m_dbg_cache_inval),
      .m_dbg_cmd_start   (m_dbg_cmd_start),
      .m_dbg_cmd_abort   (m_dbg_cmd_abort),
      .m_dbg_cmd_core    (m_dbg_cmd_core),
      .m_dbg_cmd_data0   (m_dbg_cmd_data0),
      .m_dbg_cmd_data1   (m_dbg_cmd_data1),
      .m_dbg_fetch_valid (m_dbg_fetch_valid),
      .m_dbg_fetch_core  (m_dbg_fetch_core),
      .m_dbg_fetch_err   (m_dbg_fetch_err),
      .m_dbg_fetch_data  (m_dbg_fetch_data),
      .s_dbg_halted      ('0),
      .s_dbg_running     ('0),
      .s_dbg_stopped     ('0),
      .s_dbg_resume_ack  ('0),
      .s_dbg_fetch_valid ('0),
      .s_dbg_fetch_core  ('0),
      .s_dbg_fetch_addr  ('0),
      .s_dbg_done_valid  ('0),
      .s_dbg_done_core   ('0),
      .s_dbg_done_exception('0),
      .s_dbg_done_data0  ('0),
      .s_dbg_done_data1  ('0)
  );

  // tri_ctrl at its reduced layout size, without the counters of the harts above
`ifdef TB_PERF_HARTS
  defparam dut.u_ctrl.PERF_HARTS = `TB_PERF_HARTS;
`endif

  // CHECK HELPERS
  task automatic fail(input string msg);
    errors++;
    case_errors++;
    if (errors <= 40) $display("ERROR %0d @%0d: %s", errors, cyc, msg);
  endtask

  task automatic check32(input string what, input logic [31:0] got, input logic [31:0] exp);
    if (got !== exp) fail($sformatf("%s: got %08h, expected %08h", what, got, exp));
  endtask

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [3:0] be);
    logic [31:0] result;
    for (int i = 0; i < 4; i++) result[i*8+:8] = be[i] ? new_value[i*8+:8] : old_value[i*8+:8];
    return result;
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] be);
    return {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
  endfunction

  // Word request and response layouts from the unit boundary note
  function automatic logic [REQ_W-1:0] mk_req(
      input logic [3:0] op, input logic [16:0] index, input logic [3:0] be, input logic [31:0] data,
      input logic cls, input logic [5:0] src, input logic [4:0] tag);
    return {op, index, be, data, cls, src, tag};
  endfunction

  function automatic logic [RSP_W-1:0] mk_rsp(input logic [31:0] data, input logic err,
                                              input logic cls, input logic [5:0] src,
                                              input logic [4:0] tag);
    return {data, err, cls, src, tag};
  endfunction

  // REGISTER MODEL
  // A cycle model of every register, advanced at each clock edge from the
  // stimulus the testbench drives and the accesses seen at the ports.
  logic [63:0] m_mtime;
  logic [NH-1:0] m_msip, m_irq_timer, m_event;
  logic [63:0] m_cmp[NH];
  logic [15:0] m_bar_mask[8], m_bar_arrived[8], m_bar_gen[8];
  logic [NH-1:0] m_fetch_en;
  logic [2:0] m_err_status, m_err_en;
  logic [31:0] m_ce, m_ue;
  logic [16:0] m_last;
  logic [19:0] m_buserr_ofs;
  logic [3:0] m_buserr_hart;
  logic m_arm;
  logic [4:0] m_inj_bank;
  logic [31:0] m_inj_mask;
  logic [6:0] m_inj_check;
  logic [31:0] m_boot[NH];
  logic [11:0] m_rbase[4], m_rlimit[4];
  logic [3:0] m_rk[4];
  logic m_ren[4];
  logic [63:0] m_perf[NC];
  logic [NH*8-1:0] m_perf_ev;
  int m_ce_inc, m_ue_inc;
  logic m_last_valid;
  logic [16:0] m_last_index;
  logic m_bus_any;
  logic [3:0] m_bus_hart;
  logic [19:0] m_bus_ofs;

  task automatic model_reset();
    m_mtime = 0;
    m_msip = 0;
    m_irq_timer = 0;
    m_event = 0;
    for (int h = 0; h < NH; h++) begin
      m_cmp[h]  = '1;
      m_boot[h] = 0;
    end
    for (int b = 0; b < 8; b++) begin
      m_bar_mask[b] = 0;
      m_bar_arrived[b] = 0;
      m_bar_gen[b] = 0;
    end
    m_fetch_en = 0;
    m_err_status = 0;
    m_err_en = 0;
    m_ce = 0;
    m_ue = 0;
    m_last = 0;
    m_buserr_ofs = 0;
    m_buserr_hart = 0;
    m_arm = 0;
    m_inj_bank = 0;
    m_inj_mask = 0;
    m_inj_check = 0;
    for (int r = 0; r < 4; r++) begin
      m_rbase[r] = 0;
      m_rlimit[r] = 0;
      m_rk[r] = 0;
      m_ren[r] = 0;
    end
    for (int c = 0; c < NC; c++) m_perf[c] = 0;
    m_perf_ev = 0;
    m_ce_inc = 0;
    m_ue_inc = 0;
    m_last_valid = 0;
    m_last_index = 0;
    m_bus_any = 0;
    m_bus_hart = 0;
    m_bus_ofs = 0;
  endtask

  function automatic logic [31:0] ctrl_read(input logic [9:0] w);
    if (w >= 10'h100 && w < 10'h200) begin
      return w[0] ? m_perf[w[7:1]][63:32] : m_perf[w[7:1]][31:0];
    end
    if (w >= 10'h010 && w < 10'h020) return m_boot[w[3:0]];
    if (w >= 10'h020 && w < 10'h030) begin
      case (w[1:0])
        2'd0: return {13'd0, m_rbase[w[3:2]], 7'd0};
        2'd1: return {13'd0, m_rlimit[w[3:2]], 7'd0};
        2'd2: return {24'd0, m_rk[w[3:2]], 3'd0, m_ren[w[3:2]]};
        default: return 0;
      endcase
    end
    case (w)
      10'h000: return ID_VALUE;
      10'h001: return CONFIG_VALUE;
      10'h002: return {16'd0, m_fetch_en};
      10'h003: return {29'd0, m_err_status};
      10'h004: return {29'd0, m_err_en};
      10'h005: return m_ce;
      10'h006: return m_ue;
      10'h007: return {15'd0, m_last};
      10'h008: return {12'd0, m_buserr_ofs};
      10'h009: return {28'd0, m_buserr_hart};
      10'h00A: return {19'd0, m_inj_bank, 7'd0, m_arm};
      10'h00B: return m_inj_mask;
      10'h00C: return {25'd0, m_inj_check};
      default: return 0;
    endcase
  endfunction

  function automatic logic [31:0] sync_read(input logic [9:0] w);
    if (w == 10'h000) return m_mtime[31:0];
    if (w == 10'h001) return m_mtime[63:32];
    if (w >= 10'h040 && w < 10'h050) return {31'd0, m_msip[w[3:0]]};
    if (w >= 10'h080 && w < 10'h0A0) return w[0] ? m_cmp[w[4:1]][63:32] : m_cmp[w[4:1]][31:0];
    if (w >= 10'h100 && w < 10'h120) begin
      case (w[1:0])
        2'd0: return {16'd0, m_bar_mask[w[4:2]]};
        2'd2: return {m_bar_gen[w[4:2]], m_bar_arrived[w[4:2]]};
        default: return 0;
      endcase
    end
    return 0;
  endfunction

  // The debug block answers the host only, and its read data is taken from
  // the module in the access cycle.
  function automatic void model_read(input logic [16:0] index, input logic [3:0] op,
                                     input bit from_host, output logic [31:0] data,
                                     output logic err);
    data = 0;
    err  = 0;
    if (index[16:14] != 0 || index[13:10] > 3 || (index[13:10] == 3 && !from_host) ||
        (op != OP_READ && op != OP_WRITE)) begin
      err = 1;
    end else if (op == OP_READ && index[13:10] == 3) begin
      data = dut.reg_dbg_rdata;
    end else if (op == OP_READ && index[13:10] == 0) begin
      data = ctrl_read(index[9:0]);
    end else if (op == OP_READ && index[13:10] == 1) begin
      data = sync_read(index[9:0]);
    end
  endfunction

  // Accesses seen at the ports, performed by the model at cycle a
  typedef struct {
    int a;
    int dest;
    int id;
    logic [REQ_W-1:0] req;
  } access_t;
  access_t acc_q[$];

  typedef struct {
    int id;
    int due;
    logic [RSP_W-1:0] rsp;
  } expect_t;
  expect_t exp_q[NT+1][$];

  task automatic model_step();
    logic [63:0] mtime_n;
    logic [NH-1:0] msip_n, timer_n, event_n, fetch_n;
    logic [63:0] cmp_n[NH];
    logic [15:0] mask_n[8], arrived_n[8], gen_n[8];
    logic [2:0] status_n, en_n, err_set;
    logic [31:0] ce_n, ue_n, boot_n[NH], inj_mask_n;
    logic [16:0] last_n;
    logic [19:0] bus_ofs_n;
    logic [3:0] bus_hart_n;
    logic arm_n;
    logic [4:0] bank_n;
    logic [6:0] check_n;
    logic [11:0] rbase_n[4], rlimit_n[4];
    logic [3:0] rk_n[4];
    logic ren_n[4];
    logic [63:0] perf_n[NC];
    logic [32:0] sum;

    if (!rst_n) begin
      model_reset();
      return;
    end

    // Free-running behaviour
    mtime_n = m_mtime + 1;
    msip_n  = m_msip;
    event_n = 0;
    fetch_n = m_fetch_en;
    for (int h = 0; h < NH; h++) begin
      timer_n[h] = (m_mtime >= m_cmp[h]);
      cmp_n[h]   = m_cmp[h];
      boot_n[h]  = m_boot[h];
    end
    for (int b = 0; b < 8; b++) begin
      mask_n[b] = m_bar_mask[b];
      arrived_n[b] = m_bar_arrived[b];
      gen_n[b] = m_bar_gen[b];
    end
    err_set = {m_bus_any, m_ue_inc != 0, m_ce_inc != 0};
    status_n = m_err_status | err_set;
    en_n = m_err_en;
    sum = {1'b0, m_ce} + m_ce_inc;
    ce_n = sum[32] ? '1 : sum[31:0];
    sum = {1'b0, m_ue} + m_ue_inc;
    ue_n = sum[32] ? '1 : sum[31:0];
    last_n = m_last_valid ? m_last_index : m_last;
    bus_ofs_n = m_bus_any ? m_bus_ofs : m_buserr_ofs;
    bus_hart_n = m_bus_any ? m_bus_hart : m_buserr_hart;
    arm_n = m_arm && !ecc_inject_done[m_inj_bank];
    bank_n = m_inj_bank;
    inj_mask_n = m_inj_mask;
    check_n = m_inj_check;
    for (int r = 0; r < 4; r++) begin
      rbase_n[r] = m_rbase[r];
      rlimit_n[r] = m_rlimit[r];
      rk_n[r] = m_rk[r];
      ren_n[r] = m_ren[r];
    end
    for (int c = 0; c < PC; c++) perf_n[c] = m_perf[c] + m_perf_ev[c];
    for (int c = PC; c < NC; c++) perf_n[c] = 0;

    // The access of this cycle
    if (acc_q.size() != 0 && acc_q[0].a < cyc) begin
      fail($sformatf("model missed access id %0d at %0d", acc_q[0].id, acc_q[0].a));
      void'(acc_q.pop_front());
    end
    if (acc_q.size() != 0 && acc_q[0].a == cyc) begin
      access_t acc;
      logic [3:0] op, be;
      logic [16:0] index;
      logic [31:0] wdata, rdata, old_value, value;
      logic [5:0] src;
      logic err;
      expect_t e;
      acc = acc_q.pop_front();
      if (acc_q.size() != 0 && acc_q[0].a == cyc) fail("two register accesses in one cycle");
      op = acc.req[68:65];
      index = acc.req[64:48];
      be = acc.req[47:44];
      wdata = acc.req[43:12];
      src = acc.req[10:5];
      model_read(index, op, acc.dest == HOST, rdata, err);
      e.id  = acc.id;
      e.due = cyc + 1;
      e.rsp = mk_rsp(rdata, err, acc.req[11], src, acc.req[4:0]);
      exp_q[acc.dest].push_back(e);

      if (!err && op == OP_WRITE) begin
        logic [9:0] w;
        w = index[9:0];
        if (index[13:10] == 0) begin
          old_value = ctrl_read(w);
          value = merge(old_value, wdata, be);
          if (w >= 10'h100 && w < 10'h200) begin
            // A counter that is not built ignores the write
            if (w[7:1] < PC) begin
              perf_n[w[7:1]] = m_perf[w[7:1]];
              if (w[0]) perf_n[w[7:1]][63:32] = value;
              else perf_n[w[7:1]][31:0] = value;
            end
          end else if (w >= 10'h010 && w < 10'h020) begin
            boot_n[w[3:0]] = value;
          end else if (w >= 10'h020 && w < 10'h030) begin
            case (w[1:0])
              2'd0: rbase_n[w[3:2]] = value[18:7];
              2'd1: rlimit_n[w[3:2]] = value[18:7];
              2'd2: begin
                ren_n[w[3:2]] = value[0];
                rk_n[w[3:2]]  = value[7:4];
              end
              default: ;
            endcase
          end else begin
            case (w)
              10'h002: fetch_n = value[15:0];
              10'h003: status_n = (m_err_status & ~(wdata[2:0] &{3{be[0]}})) | err_set;
              10'h004: en_n = value[2:0];
              10'h005: ce_n = value;
              10'h006: ue_n = value;
              10'h00A: begin
                arm_n  = value[0];
                bank_n = value[12:8];
              end
              10'h00B: inj_mask_n = value;
              10'h00C: check_n = value[6:0];
              default: ;
            endcase
          end
        end else if (index[13:10] == 1) begin
          old_value = sync_read(w);
          value = merge(old_value, wdata, be);
          if (w == 10'h000) mtime_n = {m_mtime[63:32], value};
          else if (w == 10'h001) mtime_n = {value, m_mtime[31:0]};
          else if (w == 10'h004) event_n = event_n | value[15:0];
          else if (w >= 10'h040 && w < 10'h050) msip_n[w[3:0]] = value[0];
          else if (w >= 10'h080 && w < 10'h0A0) begin
            if (w[0]) cmp_n[w[4:1]][63:32] = value;
            else cmp_n[w[4:1]][31:0] = value;
          end else if (w >= 10'h100 && w < 10'h120) begin
            logic [2:0] b;
            b = w[4:2];
            if (w[1:0] == 2'd0) begin
              mask_n[b] = value[15:0];
              arrived_n[b] = 0;
            end else if (w[1:0] == 2'd1) begin
              logic [15:0] after;
              after = m_bar_arrived[b];
              if (src < 16 && m_bar_mask[b][src[3:0]]) after[src[3:0]] = 1'b1;
              if (m_bar_mask[b] != 0 && after == m_bar_mask[b]) begin
                arrived_n[b] = 0;
                gen_n[b] = m_bar_gen[b] + 1;
                event_n = event_n | m_bar_mask[b];
              end else begin
                arrived_n[b] = after;
              end
            end
          end
        end
      end
    end

    // Report stages take this cycle's pulses
    m_ce_inc = $countones(ecc_corrected);
    m_ue_inc = $countones(ecc_uncorrectable);
    m_last_valid = 0;
    for (int b = NB - 1; b >= 0; b--) begin
      if (ecc_corrected[b] || ecc_uncorrectable[b]) begin
        m_last_valid = 1;
        m_last_index = {ecc_row[b*ROW_W+:ROW_W], 5'(b)};
      end
    end
    m_bus_any = 0;
    for (int h = NH - 1; h >= 0; h--) begin
      if (buserr_valid[h]) begin
        m_bus_any  = 1;
        m_bus_hart = 4'(h);
        m_bus_ofs  = {buserr_addr[h*32+2+:18], 2'b00};
      end
    end
    m_perf_ev = perf_event;

    // Commit
    m_mtime = mtime_n;
    m_msip = msip_n;
    m_irq_timer = timer_n;
    m_event = event_n;
    m_fetch_en = fetch_n;
    for (int h = 0; h < NH; h++) begin
      m_cmp[h]  = cmp_n[h];
      m_boot[h] = boot_n[h];
    end
    for (int b = 0; b < 8; b++) begin
      m_bar_mask[b] = mask_n[b];
      m_bar_arrived[b] = arrived_n[b];
      m_bar_gen[b] = gen_n[b];
    end
    m_err_status = status_n;
    m_err_en = en_n;
    m_ce = ce_n;
    m_ue = ue_n;
    m_last = last_n;
    m_buserr_ofs = bus_ofs_n;
    m_buserr_hart = bus_hart_n;
    m_arm = arm_n;
    m_inj_bank = bank_n;
    m_inj_mask = inj_mask_n;
    m_inj_check = check_n;
    for (int r = 0; r < 4; r++) begin
      m_rbase[r] = rbase_n[r];
      m_rlimit[r] = rlimit_n[r];
      m_rk[r] = rk_n[r];
      m_ren[r] = ren_n[r];
    end
    for (int c = 0; c < NC; c++) m_perf[c] = perf_n[c];
  endtask

  always @(posedge clk) begin
    model_step();
    cyc++;
  end

  // OUTPUT CHECKS
  // Every hart and bank output is compared with the model in every cycle.
  int output_mismatches = 0;
  bit check_outputs = 1'b1;

  function automatic logic [4*`TRI_REGION_W-1:0] model_region_cfg();
    logic [4*`TRI_REGION_W-1:0] cfg;
    for (int r = 0; r < 4; r++) begin
      cfg[r*`TRI_REGION_W+:`TRI_REGION_W] = {m_ren[r], m_rk[r], m_rbase[r], m_rlimit[r]};
    end
    return cfg;
  endfunction

  task automatic output_check(input string what, input logic [511:0] got, input logic [511:0] exp);
    if (got !== exp) begin
      output_mismatches++;
      fail($sformatf("output %s: got %0h, expected %0h", what, got, exp));
    end
  endtask

  // Outputs change at the first clock edge in reset
  bit reset_edge_seen = 1'b0;
  always @(posedge clk) reset_edge_seen <= !rst_n;

  always @(negedge clk) begin
    if (check_outputs) begin
      logic [NH*32-1:0] boot_exp;
      for (int h = 0; h < NH; h++) boot_exp[h*32+:32] = m_boot[h];
      if (!rst_n && reset_edge_seen) begin
        output_check("event_pulse in reset", 512'(event_pulse), 0);
        output_check("m_sys_req_valid in reset", 512'(m_sys_req_valid), 0);
        output_check("irq_host_err in reset", 512'(irq_host_err), 0);
        output_check("debug link in reset", 512'({m_dbg_halt_req, m_dbg_resume_req, m_dbg_stop,
                                                 m_dbg_hart_reset, m_dbg_cache_inval,
                                                 m_dbg_cmd_start, m_dbg_cmd_abort,
                                                 m_dbg_fetch_valid}), 0);
      end else if (rst_n) begin
        output_check("mtime", 512'(mtime), 512'(m_mtime));
        output_check("irq_software", 512'(irq_software), 512'(m_msip));
        output_check("irq_timer", 512'(irq_timer), 512'(m_irq_timer));
        output_check("event_pulse", 512'(event_pulse), 512'(m_event));
        output_check("fetch_enable", 512'(fetch_enable), 512'(m_fetch_en));
        output_check("boot_addr", 512'(boot_addr), 512'(boot_exp));
        output_check("region_cfg", 512'(region_cfg), 512'(model_region_cfg()));
        output_check("ecc_inject_arm", 512'(ecc_inject_arm),
                     512'(m_arm ? (32'd1 << m_inj_bank) : 32'd0));
        output_check("ecc_inject_mask", 512'(ecc_inject_mask), 512'({m_inj_check, m_inj_mask}));
        output_check("irq_host_err", 512'(irq_host_err), 512'(|(m_err_status & m_err_en)));
      end
      output_check("irq_dma", 512'(irq_dma), 0);
      output_check("irq_host_dma", 512'(irq_host_dma), 0);
    end
  end

  // TILE REGISTER LINKS
  typedef struct {
    int id;
    logic [REQ_W-1:0] req;
  } tile_item_t;
  tile_item_t tile_q[NT][$];
  int next_id = 1;
  logic [31:0] result_data[int];
  logic result_err[int];
  int result_grant[int];
  int result_cycle[int];
  logic [NT-1:0] tile_busy = '0;
  tile_item_t tile_cur[NT];
  int tile_present[NT];
  int max_link_wait = 0;

  // Register link drivers and the host register port monitor
  initial begin
    forever begin
      @(negedge clk);
      for (int t = 0; t < NT; t++) begin
        if (!rst_n) tile_present[t] = cyc + 1;
        if (!tile_busy[t] && tile_q[t].size() != 0 && rst_n) begin
          tile_cur[t] = tile_q[t].pop_front();
          tile_busy[t] = 1'b1;
          tile_present[t] = cyc;
        end
        s_sysreg_req_valid[t] = tile_busy[t];
        s_sysreg_req[t*REQ_W+:REQ_W] = tile_busy[t] ? tile_cur[t].req : '0;
      end
      #1;
      for (int t = 0; t < NT; t++) begin
        if (!rst_n && s_sysreg_req_ready[t]) fail($sformatf("tile %0d link ready in reset", t));
        if (s_sysreg_req_valid[t] && s_sysreg_req_ready[t] && rst_n) begin
          access_t acc;
          acc.a = cyc + 1;
          acc.dest = t;
          acc.id = tile_cur[t].id;
          acc.req = tile_cur[t].req;
          acc_q.push_back(acc);
          result_grant[acc.id] = cyc;
          tile_busy[t] = 1'b0;
          // Round-robin over four links and the host
          if (cyc - tile_present[t] > max_link_wait) max_link_wait = cyc - tile_present[t];
          if (cyc - tile_present[t] > NT) begin
            fail($sformatf(
                 "tile %0d waited %0d cycles for the register port", t, cyc - tile_present[t]));
          end
        end
      end
      if (dut.host_reg_req_valid && dut.host_reg_req_ready) begin
        access_t acc;
        acc.a = cyc + 1;
        acc.dest = HOST;
        acc.id = 0;
        acc.req = dut.host_reg_req;
        acc_q.push_back(acc);
      end
    end
  end

  // Register responses toward the tiles, and toward the host buffer
  logic [RSP_W-1:0] host_reg_expect[$];
  always @(negedge clk) begin
    if (rst_n) begin
      for (int t = 0; t <= NT; t++) begin
        logic valid;
        logic [RSP_W-1:0] rsp;
        if (t < NT) begin
          valid = m_sysreg_rsp_valid[t];
          rsp   = m_sysreg_rsp[t*RSP_W+:RSP_W];
        end else begin
          valid = dut.host_reg_rsp_valid;
          rsp   = dut.host_reg_rsp;
        end
        if (valid) begin
          if (exp_q[t].size() == 0) begin
            fail($sformatf("unexpected register response on port %0d", t));
          end else begin
            expect_t e;
            e = exp_q[t].pop_front();
            if (rsp !== e.rsp) begin
              fail($sformatf("port %0d response %h, expected %h", t, rsp, e.rsp));
            end
            if (cyc != e.due) fail($sformatf("port %0d response at %0d, due %0d", t, cyc, e.due));
            if (t < NT) begin
              result_data[e.id]  = rsp[44:13];
              result_err[e.id]   = rsp[12];
              result_cycle[e.id] = cyc;
            end else begin
              host_reg_expect.push_back(e.rsp);
            end
          end
        end
      end
    end
  end

  function automatic logic [16:0] reg_index(input logic [31:0] offset);
    return {3'd0, offset[15:2]};
  endfunction

  // One register access on a tile link; returns data, error and grant cycle
  task automatic tile_access(input int t, input logic [5:0] src, input logic [3:0] op,
                             input logic [31:0] offset, input logic [3:0] be,
                             input logic [31:0] wdata, output logic [31:0] rdata, output logic err,
                             output int grant);
    tile_item_t item;
    int id;
    id = next_id++;
    item.id = id;
    item.req = mk_req(op, reg_index(offset), be, wdata, 1'b0, src, 5'(id));
    tile_q[t].push_back(item);
    while (!result_data.exists(
        id
    )) begin
      @(negedge clk);
      if (!rst_n) begin
        rdata = 'x;
        err   = 1'bx;
        grant = -1;
        return;
      end
    end
    rdata = result_data[id];
    err   = result_err[id];
    grant = result_grant[id];
    result_data.delete(id);
    result_err.delete(id);
    result_grant.delete(id);
    result_cycle.delete(id);
  endtask

  task automatic reg_write(input logic [31:0] offset, input logic [31:0] value,
                           input logic [3:0] be = 4'hF, input int t = 0);
    logic [31:0] rdata;
    logic err;
    int grant;
    tile_access(t, 6'(t * 4), OP_WRITE, offset, be, value, rdata, err, grant);
  endtask

  task automatic reg_read(input logic [31:0] offset, output logic [31:0] value, input int t = 0);
    logic err;
    int   grant;
    tile_access(t, 6'(t * 4), OP_READ, offset, 4'hF, 32'd0, value, err, grant);
  endtask

  task automatic tick(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  // BANK LANE MODEL
  // Stands in for tri_net and the banks: lane buffers of the credited depth,
  // a word memory per {row, bank} index, and in-order responses per bank.
  logic [31:0] mem[int];
  bit poisoned[int];
  logic [REQ_W-1:0] lane_buf[NB][$];
  typedef struct {
    int due;
    logic [RSP_W-1:0] rsp;
  } bank_rsp_t;
  bank_rsp_t bank_rsp_q[NB][$];
  int bank_last_due[NB];
  bit bank_stall[NB];
  int accept_pct = 60;
  int credit_delay = 0;
  int credit_q[NB][$];
  int lane_count[NB];
  localparam int RSP_DEPTH = 2;  // responses per bank the host path keeps pending
  int max_latency = 8;
  int foreign_pct = 0;
  int lane_requests = 0;

  function automatic logic [31:0] mem_default(input int index);
    return 32'(index) * 32'h9E37_79B9 ^ 32'h5A5A_0F0F;
  endfunction

  always @(negedge clk) begin
    logic [NB-1:0] credit;
    logic [NB-1:0] rsp_valid;
    logic [NB*RSP_W-1:0] rsp;
    credit = 0;
    rsp_valid = 0;
    rsp = 0;
    if (!rst_n) begin
      for (int b = 0; b < NB; b++) begin
        lane_buf[b].delete();
        bank_rsp_q[b].delete();
        bank_last_due[b] = 0;
        credit_q[b].delete();
      end
    end else begin
      // Lane capture
      if ($countones(m_sys_req_valid) > 1) fail("more than one quad lane valid");
      for (int l = 0; l < NL; l++) begin
        if (m_sys_req_valid[l]) begin
          logic [REQ_W-1:0] req;
          logic [4:0] bank;
          req  = m_sys_req[l*REQ_W+:REQ_W];
          bank = req[52:48];
          lane_requests++;
          lane_count[bank]++;
          if ({bank[4:3], bank[1:0]} != 4'(l)) fail($sformatf("bank %0d on lane %0d", bank, l));
          if (req[10:5] != `TRI_SRC_HOST || req[11] != `TRI_CLS_BULK) fail("lane source or class");
          lane_buf[bank].push_back(req);
          if (lane_buf[bank].size() > LANE_DEPTH) fail($sformatf("bank %0d lane overflow", bank));
        end
      end

      // Bank service
      for (int b = 0; b < NB; b++) begin
        if (lane_buf[b].size() != 0 && !bank_stall[b] && $urandom_range(99) < accept_pct) begin
          logic [REQ_W-1:0] req;
          int index;
          bank_rsp_t r;
          logic [31:0] data;
          req = lane_buf[b].pop_front();
          credit_q[b].push_back(cyc + credit_delay);
          index = int'(req[64:48]);
          if (!mem.exists(index)) mem[index] = mem_default(index);
          data = 0;
          if (req[68:65] == OP_WRITE) mem[index] = merge(mem[index], req[43:12], req[47:44]);
          else data = mem[index];
          r.due = cyc + 1 + $urandom_range(max_latency);
          if (r.due <= bank_last_due[b]) r.due = bank_last_due[b] + 1;
          bank_last_due[b] = r.due;
          r.rsp = mk_rsp(data, poisoned.exists(index) && req[68:65] == OP_READ, req[11], req[10:5],
                         req[4:0]);
          bank_rsp_q[b].push_back(r);
        end
      end

      // Responses, and stray responses for another system node source
      for (int b = 0; b < NB; b++) begin
        if (bank_rsp_q[b].size() != 0 && bank_rsp_q[b][0].due <= cyc) begin
          bank_rsp_t r;
          r = bank_rsp_q[b].pop_front();
          rsp_valid[b] = 1'b1;
          rsp[b*RSP_W+:RSP_W] = r.rsp;
        end else if ($urandom_range(99) < foreign_pct) begin
          rsp_valid[b] = 1'b1;
          rsp[b*RSP_W+:RSP_W] = mk_rsp($urandom, 1'b0, 1'b1, `TRI_SRC_DMA0, 5'($urandom));
        end
      end
    end
    // Credits return one per cycle and bank, possibly late
    if (rst_n) begin
      for (int b = 0; b < NB; b++) begin
        if (credit_q[b].size() != 0 && credit_q[b][0] <= cyc) begin
          void'(credit_q[b].pop_front());
          credit[b] = 1'b1;
        end
      end
    end
    s_sys_credit = credit;
    s_sys_rsp_valid = rsp_valid;
    s_sys_rsp = rsp;
  end

  // AXI HOST MASTER
  logic [7:0] shadow[int];
  int rready_pct = 100;
  int bready_pct = 100;

  task automatic axi_write(input logic [31:0] addr, input int len, input int size,
                           input logic [1:0] burst, input logic [63:0] data[],
                           input logic [7:0] strb[], input logic [IDW-1:0] id,
                           output logic [1:0] resp, output bit aborted);
    aborted = 0;
    resp = 2'bxx;
    @(negedge clk);
    s_axi_awvalid = 1;
    s_axi_awaddr = addr;
    s_axi_awlen = 8'(len);
    s_axi_awsize = 3'(size);
    s_axi_awburst = burst;
    s_axi_awid = id;
    forever begin
      #1;
      if (!rst_n) begin
        s_axi_awvalid = 0;
        aborted = 1;
        return;
      end
      if (s_axi_awready) break;
      @(negedge clk);
    end
    @(negedge clk);
    s_axi_awvalid = 0;
    for (int i = 0; i <= len; i++) begin
      s_axi_wvalid = 1;
      s_axi_wdata  = data[i];
      s_axi_wstrb  = strb[i];
      s_axi_wlast  = (i == len);
      forever begin
        #1;
        if (!rst_n) begin
          s_axi_wvalid = 0;
          aborted = 1;
          return;
        end
        if (s_axi_wready) break;
        @(negedge clk);
      end
      @(negedge clk);
    end
    s_axi_wvalid = 0;
    s_axi_wlast  = 0;
    forever begin
      s_axi_bready = ($urandom_range(99) < bready_pct);
      #1;
      if (!rst_n) begin
        s_axi_bready = 0;
        aborted = 1;
        return;
      end
      if (s_axi_bvalid && s_axi_bready) begin
        if (s_axi_bid !== id) fail("BID mismatch");
        resp = s_axi_bresp;
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    s_axi_bready = 0;
  endtask

  task automatic axi_read(input logic [31:0] addr, input int len, input int size,
                          input logic [1:0] burst, input logic [IDW-1:0] id,
                          output logic [63:0] data[], output logic [1:0] resp[],
                          output bit aborted);
    aborted = 0;
    data = new[len + 1];
    resp = new[len + 1];
    @(negedge clk);
    s_axi_arvalid = 1;
    s_axi_araddr = addr;
    s_axi_arlen = 8'(len);
    s_axi_arsize = 3'(size);
    s_axi_arburst = burst;
    s_axi_arid = id;
    forever begin
      #1;
      if (!rst_n) begin
        s_axi_arvalid = 0;
        aborted = 1;
        return;
      end
      if (s_axi_arready) break;
      @(negedge clk);
    end
    @(negedge clk);
    s_axi_arvalid = 0;
    for (int i = 0; i <= len; i++) begin
      forever begin
        s_axi_rready = ($urandom_range(99) < rready_pct);
        #1;
        if (!rst_n) begin
          s_axi_rready = 0;
          aborted = 1;
          return;
        end
        if (s_axi_rvalid && s_axi_rready) begin
          data[i] = s_axi_rdata;
          resp[i] = s_axi_rresp;
          if (s_axi_rid !== id) fail("RID mismatch");
          if (s_axi_rlast !== (i == len)) fail("RLAST on the wrong beat");
          break;
        end
        @(negedge clk);
      end
      @(negedge clk);
    end
    s_axi_rready = 0;
  endtask

  // 32-bit register access through the slave port
  task automatic host_reg_write(input logic [31:0] offset, input logic [31:0] value,
                                input logic [3:0] be, output logic [1:0] resp);
    logic [63:0] data[];
    logic [7:0] strb[];
    bit aborted;
    data = new[1];
    strb = new[1];
    data[0] = offset[2] ? {value, 32'd0} : {32'd0, value};
    strb[0] = offset[2] ? {be, 4'd0} : {4'd0, be};
    axi_write(WBASE + REGS + offset, 0, 2, 2'b01, data, strb, 4'(offset[5:2]), resp, aborted);
  endtask

  task automatic host_reg_read(input logic [31:0] offset, output logic [31:0] value,
                               output logic [1:0] resp);
    logic [63:0] data[];
    logic [1:0] resps[];
    bit aborted;
    axi_read(WBASE + REGS + offset, 0, 2, 2'b01, 4'(offset[5:2]), data, resps, aborted);
    value = offset[2] ? data[0][63:32] : data[0][31:0];
    resp  = resps[0];
  endtask

  task automatic host_expect_one(input string what);
    if (host_reg_expect.size() == 1) void'(host_reg_expect.pop_front());
    else
      fail($sformatf("%s: %0d register responses toward the host", what, host_reg_expect.size()));
    host_reg_expect.delete();
  endtask

  // Checks a host register access against the model's answer
  task automatic host_reg_check(input string what, input logic [31:0] offset,
                                input logic [31:0] expected_value, input bit check_value = 1);
    logic [31:0] value;
    logic [1:0] resp;
    logic [RSP_W-1:0] e;
    host_reg_read(offset, value, resp);
    if (host_reg_expect.size() != 1) begin
      fail($sformatf("%s: %0d register responses toward the host", what, host_reg_expect.size()));
      host_reg_expect.delete();
      return;
    end
    e = host_reg_expect.pop_front();
    check32({what, " (model)"}, value, e[44:13]);
    if (check_value) check32(what, value, expected_value);
    if (resp !== 2'b00) fail($sformatf("%s: RRESP %0d", what, resp));
  endtask

  // Scratchpad mapping from the interface specification
  function automatic logic [16:0] spm_index(input logic [18:0] offset);
    logic [16:0] w;
    logic [ 4:0] bank;
    w = offset[18:2];
    bank = w[4:0];
    for (int r = 0; r < 4; r++) begin
      if (m_ren[r] && m_rk[r] >= 4 && m_rk[r] <= 14 && offset[18:7] >= m_rbase[r] &&
          offset[18:7] < m_rlimit[r]) begin
        int rs;
        rs   = int'(m_rk[r]) - 2;
        bank = w[4:0] ^ 5'(w >> rs);
        break;
      end
    end
    return {w[16:5], bank};
  endfunction

  task automatic spm_write(input logic [18:0] offset, input int len, input int size,
                           input logic [1:0] burst, input bit random_strobes, input logic [3:0] id,
                           output bit aborted);
    logic [63:0] data[];
    logic [7:0] strb[];
    logic [1:0] resp;
    logic [31:0] addr;
    int bytes;
    data  = new[len + 1];
    strb  = new[len + 1];
    bytes = 1 << size;
    addr  = {13'd0, offset};
    for (int i = 0; i <= len; i++) begin
      logic [31:0] beat_addr;
      logic [ 7:0] lanes;
      beat_addr = (burst == 2'b00) ? addr : ((addr & ~(bytes - 1)) + i * bytes);
      if (i == 0) beat_addr = addr;
      lanes = 0;
      for (int k = 0; k < 8; k++) begin
        if (k >= (beat_addr & 7) && k < ((beat_addr & ~(bytes - 1)) & 7) + bytes) lanes[k] = 1;
      end
      data[i] = {$urandom, $urandom};
      strb[i] = lanes & (random_strobes ? 8'($urandom) : 8'hFF);
      for (int k = 0; k < 8; k++) begin
        if (strb[i][k]) shadow[int'({beat_addr[31:3], 3'(k)})] = data[i][k*8+:8];
      end
    end
    axi_write(WBASE + addr, len, size, burst, data, strb, id, resp, aborted);
    if (!aborted && resp !== 2'b00) fail($sformatf("write at %05h BRESP %0d", offset, resp));
  endtask

  task automatic spm_read_check(input logic [18:0] offset, input int len, input int size,
                                input logic [1:0] burst, input logic [3:0] id, output bit aborted);
    logic [63:0] data[];
    logic [1:0] resp[];
    logic [31:0] addr;
    int bytes;
    addr  = {13'd0, offset};
    bytes = 1 << size;
    axi_read(WBASE + addr, len, size, burst, id, data, resp, aborted);
    if (aborted) return;
    for (int i = 0; i <= len; i++) begin
      logic [31:0] beat_addr;
      bit poison_hit;
      beat_addr = (burst == 2'b00) ? addr : ((addr & ~(bytes - 1)) + i * bytes);
      if (i == 0) beat_addr = addr;
      poison_hit = 0;
      for (int k = 0; k < 8; k++) begin
        if (k >= (beat_addr & 7) && k < ((beat_addr & ~(bytes - 1)) & 7) + bytes) begin
          if (poisoned.exists(int'(spm_index(19'({beat_addr[31:3], 3'(k)}))))) poison_hit = 1;
        end
      end
      for (int k = 0; k < 8; k++) begin
        if (!poison_hit && k >= (beat_addr & 7) && k < ((beat_addr & ~(bytes - 1)) & 7) + bytes) begin
          int byte_addr;
          byte_addr = int'({beat_addr[31:3], 3'(k)});
          if (!shadow.exists(byte_addr)) continue;
          else if (data[i][k*8+:8] !== shadow[byte_addr]) begin
            fail($sformatf(
                 "read %05h byte %0d: %02h, expected %02h",
                 beat_addr,
                 k,
                 data[i][k*8+:8],
                 shadow[byte_addr]
                 ));
          end
        end
      end
      if (resp[i] !== (poison_hit ? 2'b10 : 2'b00)) begin
        fail($sformatf("read %05h beat %0d RRESP %0d", offset, i, resp[i]));
      end
    end
  endtask

  // CASES
  task automatic begin_case();
    case_errors = 0;
  endtask

  task automatic end_case(input string name);
    if (case_errors == 0) begin
      cases_passed++;
      $display("CASE %s: PASS", name);
    end else begin
      cases_failed++;
      $display("CASE %s: FAIL (%0d errors)", name, case_errors);
    end
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 0;
    s_axi_awvalid = 0;
    s_axi_wvalid = 0;
    s_axi_arvalid = 0;
    s_axi_bready = 0;
    s_axi_rready = 0;
    perf_event = 0;
    buserr_valid = 0;
    ecc_corrected = 0;
    ecc_uncorrectable = 0;
    ecc_inject_done = 0;
    repeat (cycles) @(negedge clk);
    rst_n = 1;
  endtask

  typedef struct {
    logic [31:0] offset;
    logic [31:0] reset_value;
    logic [31:0] writable;
    int kind;
  } reg_desc_t;
  localparam int RW = 0, RO = 1, W1C = 2, WO = 3;

  function automatic void reg_table(ref reg_desc_t table_out[$]);
    reg_desc_t d;
    table_out.delete();
    d = '{32'h000, ID_VALUE, 32'h0, RO};
    table_out.push_back(d);
    d = '{32'h004, CONFIG_VALUE, 32'h0, RO};
    table_out.push_back(d);
    d = '{32'h008, 32'h0, 32'h0000_FFFF, RW};
    table_out.push_back(d);
    d = '{32'h00C, 32'h0, 32'h0000_0007, W1C};
    table_out.push_back(d);
    d = '{32'h010, 32'h0, 32'h0000_0007, RW};
    table_out.push_back(d);
    d = '{32'h014, 32'h0, 32'hFFFF_FFFF, RW};
    table_out.push_back(d);
    d = '{32'h018, 32'h0, 32'hFFFF_FFFF, RW};
    table_out.push_back(d);
    d = '{32'h01C, 32'h0, 32'h0, RO};
    table_out.push_back(d);
    d = '{32'h020, 32'h0, 32'h0, RO};
    table_out.push_back(d);
    d = '{32'h024, 32'h0, 32'h0, RO};
    table_out.push_back(d);
    d = '{32'h028, 32'h0, 32'h0000_1F01, RW};
    table_out.push_back(d);
    d = '{32'h02C, 32'h0, 32'hFFFF_FFFF, RW};
    table_out.push_back(d);
    d = '{32'h030, 32'h0, 32'h0000_007F, RW};
    table_out.push_back(d);
    for (int h = 0; h < NH; h++) begin
      d = '{32'h040 + 4 * h, 32'h0, 32'hFFFF_FFFF, RW};
      table_out.push_back(d);
    end
    for (int r = 0; r < 4; r++) begin
      d = '{32'h080 + 16 * r, 32'h0, 32'h0007_FF80, RW};
      table_out.push_back(d);
      d = '{32'h084 + 16 * r, 32'h0, 32'h0007_FF80, RW};
      table_out.push_back(d);
      d = '{32'h088 + 16 * r, 32'h0, 32'h0000_00F1, RW};
      table_out.push_back(d);
    end
    for (int c = 0; c < 2 * NC; c++) begin
      if (c < 2 * PC) d = '{32'h400 + 4 * c, 32'h0, 32'hFFFF_FFFF, RW};
      else d = '{32'h400 + 4 * c, 32'h0, 32'h0, RO};
      table_out.push_back(d);
    end
    d = '{SYNC + 32'h010, 32'h0, 32'h0, WO};
    table_out.push_back(d);
    for (int h = 0; h < NH; h++) begin
      d = '{SYNC + 32'h100 + 4 * h, 32'h0, 32'h1, RW};
      table_out.push_back(d);
      d = '{SYNC + 32'h200 + 8 * h, 32'hFFFF_FFFF, 32'hFFFF_FFFF, RW};
      table_out.push_back(d);
      d = '{SYNC + 32'h204 + 8 * h, 32'hFFFF_FFFF, 32'hFFFF_FFFF, RW};
      table_out.push_back(d);
    end
    for (int b = 0; b < 8; b++) begin
      d = '{SYNC + 32'h400 + 16 * b, 32'h0, 32'h0000_FFFF, RW};
      table_out.push_back(d);
      d = '{SYNC + 32'h404 + 16 * b, 32'h0, 32'h0, WO};
      table_out.push_back(d);
      d = '{SYNC + 32'h408 + 16 * b, 32'h0, 32'h0, RO};
      table_out.push_back(d);
    end
  endfunction

  // Reset values, checked against the specification table
  task automatic check_reset_values(input string prefix);
    reg_desc_t table_regs[$];
    logic [31:0] value;
    reg_table(table_regs);
    foreach (table_regs[i]) begin
      reg_read(table_regs[i].offset, value, i % NT);
      check32($sformatf("%s reset value at %05h", prefix, table_regs[i].offset), value,
              table_regs[i].reset_value);
    end
  endtask

  // Access types: all ones, zeros and a sub-word pattern through every register
  task automatic case_access_types();
    reg_desc_t table_regs[$];
    logic [31:0] value, expect_value;
    begin_case();
    reg_table(table_regs);
    foreach (table_regs[i]) begin
      logic [31:0] offset;
      offset = table_regs[i].offset;
      if (table_regs[i].kind == WO) continue;
      reg_write(offset, 32'hFFFF_FFFF, 4'hF, i % NT);
      reg_read(offset, value, (i + 1) % NT);
      case (table_regs[i].kind)
        RW: expect_value = table_regs[i].writable;
        default: expect_value = table_regs[i].reset_value;
      endcase
      check32($sformatf("all-ones write at %05h", offset), value, expect_value);
      // Byte 1 only
      reg_write(offset, 32'h0000_0000, 4'b0010, i % NT);
      reg_read(offset, value, (i + 2) % NT);
      if (table_regs[i].kind == RW) expect_value = table_regs[i].writable & 32'hFFFF_00FF;
      check32($sformatf("byte-1 clear at %05h", offset), value, expect_value);
      reg_write(offset, table_regs[i].reset_value, 4'hF, i % NT);
    end
    // Reserved offsets inside the blocks, and the DMA CTRL register
    begin
      logic [31:0] reserved[] = '{
          32'h034,
          32'h03C,
          32'h08C,
          32'h0C0,
          32'h3FC,
          32'h800,
          32'hFFC,
          SYNC + 32'h008,
          SYNC + 32'h014,
          SYNC + 32'h180,
          SYNC + 32'h300,
          SYNC + 32'h40C,
          SYNC + 32'h480,
          SYNC + 32'hFFC,
          DMA + 32'h080,
          DMA + 32'h44,
          DMA + 32'hFFC
      };
      foreach (reserved[i]) begin
        logic err;
        int   grant;
        tile_access(i % NT, 6'(i), OP_WRITE, reserved[i], 4'hF, 32'hFFFF_FFFF, value, err, grant);
        if (err !== 1'b0) fail($sformatf("write to reserved %05h answered err", reserved[i]));
        tile_access(i % NT, 6'(i), OP_READ, reserved[i], 4'hF, 0, value, err, grant);
        check32($sformatf("reserved %05h", reserved[i]), value, 0);
        if (err !== 1'b0) fail($sformatf("read of reserved %05h answered err", reserved[i]));
      end
    end
    // Hart accesses beyond the DMA block and atomics answer with an error
    begin
      logic [31:0] bad[] = '{32'h3000, 32'h3FFC, 32'h4000, 32'h8000, 32'hFFFC};
      logic err;
      int grant;
      foreach (bad[i]) begin
        tile_access(i % NT, 6'(i), OP_READ, bad[i], 4'hF, 0, value, err, grant);
        if (err !== 1'b1) fail($sformatf("read of %05h not answered with err", bad[i]));
        tile_access(i % NT, 6'(i), OP_WRITE, bad[i], 4'hF, 0, value, err, grant);
        if (err !== 1'b1) fail($sformatf("write of %05h not answered with err", bad[i]));
      end
      tile_access(1, 6'd5, OP_AMOADD, 32'h040, 4'hF, 32'd1, value, err, grant);
      if (err !== 1'b1) fail("AMO on BOOT_ADDR[0] not answered with err");
      reg_read(32'h040, value);
      check32("BOOT_ADDR[0] after AMO", value, 0);
    end
    end_case("access_types");
  endtask

  task automatic case_subword();
    logic [31:0] value;
    begin_case();
    reg_write(32'h044, 32'h1122_3344);
    reg_write(32'h044, 32'hAABB_CCDD, 4'b0100, 1);
    reg_read(32'h044, value, 2);
    check32("BOOT_ADDR[1] byte 2", value, 32'h11BB_3344);
    reg_write(32'h044, 32'h5566_7788, 4'b1001, 3);
    reg_read(32'h044, value, 0);
    check32("BOOT_ADDR[1] bytes 0 and 3", value, 32'h55BB_3388);
    reg_write(32'h008, 32'h0000_AB00, 4'b0010);
    reg_read(32'h008, value);
    check32("FETCH_EN byte 1", value, 32'h0000_AB00);
    reg_write(32'h008, 32'h0000_00CD, 4'b0011);
    reg_read(32'h008, value);
    check32("FETCH_EN half", value, 32'h0000_00CD);
    reg_write(32'h008, 32'h0);
    reg_write(SYNC + 32'h204, 32'h1234_5678, 4'b1100);
    reg_read(SYNC + 32'h204, value);
    check32("MTIMECMP_HI[0] upper half", value, 32'h1234_FFFF);
    reg_write(SYNC + 32'h204, 32'hFFFF_FFFF);
    reg_write(32'h088, 32'h0000_00A1, 4'b0010);
    reg_read(32'h088, value);
    check32("REGION_CTRL[0] byte 1 only", value, 32'h0);
    reg_write(32'h0A0, 32'h0007_FFFF, 4'b0100);
    reg_read(32'h0A0, value);
    check32("REGION_BASE[2] byte 2", value, 32'h0007_0000);
    reg_write(32'h0A0, 32'h0);
    end_case("subword");
  endtask

  task automatic case_w1c();
    logic [31:0] value;
    begin_case();
    @(negedge clk);
    ecc_corrected[4] = 1;
    ecc_uncorrectable[9] = 1;
    buserr_valid[2] = 1;
    buserr_addr[2*32+:32] = WBASE + 32'h0001_2344;
    @(negedge clk);
    ecc_corrected = 0;
    ecc_uncorrectable = 0;
    buserr_valid = 0;
    tick(3);
    reg_read(32'h00C, value);
    check32("ERR_STATUS after errors", value, 32'h7);
    reg_write(32'h00C, 32'h2);
    reg_read(32'h00C, value);
    check32("ERR_STATUS after clearing bit 1", value, 32'h5);
    reg_write(32'h00C, 32'h5, 4'b0010);
    reg_read(32'h00C, value);
    check32("ERR_STATUS after a write to byte 1", value, 32'h5);
    reg_write(32'h010, 32'h4);
    tick(2);
    if (irq_host_err !== 1'b1) fail("irq_host_err low with bit 2 set and enabled");
    reg_write(32'h00C, 32'h4);
    tick(1);
    if (irq_host_err !== 1'b0) fail("irq_host_err high after clearing bit 2");
    // A new error in the cycle of the clearing write stays set
    reg_write(32'h00C, 32'h7);
    reg_write(32'h010, 32'h1);
    fork
      begin
        tick(4);
        reg_write(32'h00C, 32'h1);
      end
      begin
        // Continuous reports, so one lands in the cycle of the clear
        for (int i = 0; i < 12; i++) begin
          @(negedge clk);
          ecc_corrected[0] = 1'b1;
        end
        ecc_corrected = 0;
      end
    join
    tick(4);
    reg_read(32'h00C, value);
    check32("ERR_STATUS after clear under errors", value, {31'd0, 1'b1});
    reg_write(32'h00C, 32'h7);
    reg_write(32'h010, 32'h0);
    reg_read(32'h024, value);
    check32("BUSERR_HART", value, 2);
    reg_read(32'h020, value);
    check32("BUSERR_ADDR", value, 32'h0001_2344);
    end_case("w1c");
  endtask

  task automatic case_ecc();
    logic [31:0] value;
    int ce_total;
    begin_case();
    reg_write(32'h014, 0);
    reg_write(32'h018, 0);
    // Several banks in one cycle: counts add, the lowest bank is recorded
    @(negedge clk);
    ecc_corrected = (32'd1 << 7) | (32'd1 << 20) | (32'd1 << 31);
    ecc_row[7*ROW_W+:ROW_W] = 12'hABC;
    ecc_row[20*ROW_W+:ROW_W] = 12'h123;
    @(negedge clk);
    ecc_corrected = 0;
    ecc_uncorrectable = (32'd1 << 30) | (32'd1 << 12);
    ecc_corrected[25] = 1;
    ecc_row[12*ROW_W+:ROW_W] = 12'h456;
    ecc_row[25*ROW_W+:ROW_W] = 12'h789;
    @(negedge clk);
    ecc_corrected = 0;
    ecc_uncorrectable = 0;
    tick(3);
    reg_read(32'h014, value);
    check32("ECC_CE_COUNT", value, 4);
    reg_read(32'h018, value);
    check32("ECC_UE_COUNT", value, 2);
    reg_read(32'h01C, value);
    check32("ECC_LAST_ADDR", value, {15'd0, 12'h456, 5'd12});
    // Random pulses for a while, counted by the model
    ce_total = 0;
    for (int i = 0; i < 200; i++) begin
      @(negedge clk);
      ecc_corrected = $urandom & $urandom;
      ecc_uncorrectable = $urandom & $urandom & $urandom;
      for (int b = 0; b < NB; b++) ecc_row[b*ROW_W+:ROW_W] = 12'($urandom);
    end
    @(negedge clk);
    ecc_corrected = 0;
    ecc_uncorrectable = 0;
    tick(3);
    reg_read(32'h014, value);
    check32("ECC_CE_COUNT after random pulses", value, m_ce);
    reg_read(32'h01C, value, 1);
    check32("ECC_LAST_ADDR after random pulses", value, {15'd0, m_last});
    // Saturation
    reg_write(32'h014, 32'hFFFF_FFFD);
    @(negedge clk);
    ecc_corrected = 32'hF;
    @(negedge clk);
    ecc_corrected = 0;
    tick(3);
    reg_read(32'h014, value);
    check32("ECC_CE_COUNT saturates", value, 32'hFFFF_FFFF);
    reg_write(32'h018, 32'hFFFF_FFFF);
    @(negedge clk);
    ecc_uncorrectable = 32'h1;
    @(negedge clk);
    ecc_uncorrectable = 0;
    tick(3);
    reg_read(32'h018, value);
    check32("ECC_UE_COUNT stays saturated", value, 32'hFFFF_FFFF);
    // A write sets the value
    reg_write(32'h014, 32'h0000_0010);
    reg_read(32'h014, value);
    check32("ECC_CE_COUNT set by a write", value, 32'h10);
    reg_write(32'h014, 0);
    reg_write(32'h018, 0);
    reg_write(32'h00C, 32'h7);
    end_case("ecc_counts");
  endtask

  task automatic case_injection();
    logic [31:0] value;
    begin_case();
    reg_write(32'h02C, 32'h8000_0001);
    reg_write(32'h030, 32'h0000_0041);
    reg_write(32'h028, 32'h0000_0901);
    tick(1);
    if (ecc_inject_arm !== (32'd1 << 9)) fail("arm not on bank 9");
    if (ecc_inject_mask !== {7'h41, 32'h8000_0001}) fail("injection mask");
    // Another bank's done pulse does not disarm
    @(negedge clk);
    ecc_inject_done[3] = 1;
    @(negedge clk);
    ecc_inject_done = 0;
    reg_read(32'h028, value);
    check32("ECC_INJ_CTRL still armed", value, 32'h0000_0901);
    @(negedge clk);
    ecc_inject_done[9] = 1;
    @(negedge clk);
    ecc_inject_done = 0;
    if (ecc_inject_arm !== 0) fail("arm still high after done");
    reg_read(32'h028, value);
    check32("ECC_INJ_CTRL disarmed", value, 32'h0000_0900);
    // Re-arm on bank 31, then a write that disarms
    reg_write(32'h028, 32'h0000_1F01);
    tick(1);
    if (ecc_inject_arm !== 32'h8000_0000) fail("arm not on bank 31");
    reg_write(32'h028, 32'h0000_1F00);
    tick(1);
    if (ecc_inject_arm !== 0) fail("arm not cleared by a write");
    reg_write(32'h02C, 0);
    reg_write(32'h030, 0);
    end_case("injection");
  endtask

  // Counters of the carry and write checks, built in either size
  localparam int CARRY_COUNTER = 37 % PC;
  localparam int WRITE_COUNTER = (PC > 100) ? 100 : PC - 4;

  // Both words of one counter, each read from its own tile
  task automatic check_counter(input int c, input logic [31:0] high);
    logic [31:0] value;
    reg_read(32'h400 + 8 * c, value, c % NT);
    check32($sformatf("PERF[%0d][%0d] low", c / 8, c % 8), value, m_perf[c][31:0]);
    reg_read(32'h404 + 8 * c, value, (c + 1) % NT);
    check32($sformatf("PERF[%0d][%0d] high", c / 8, c % 8), value, high);
  endtask

  task automatic case_perf();
    logic [31:0] value;
    begin_case();
    for (int i = 0; i < 300; i++) begin
      @(negedge clk);
      for (int c = 0; c < NC; c++) perf_event[c] = ($urandom_range(99) < 30);
    end
    @(negedge clk);
    perf_event = 0;
    tick(2);
    for (int c = 0; c < NC; c++) check_counter(c, 0);
    // Carry into the high word
    reg_write(32'h400 + 8 * CARRY_COUNTER, 32'hFFFF_FFF8);
    for (int i = 0; i < 20; i++) begin
      @(negedge clk);
      perf_event[CARRY_COUNTER] = 1;
    end
    @(negedge clk);
    perf_event = 0;
    tick(2);
    reg_read(32'h404 + 8 * CARRY_COUNTER, value);
    check32("PERF carry", value, 1);
    reg_read(32'h400 + 8 * CARRY_COUNTER, value);
    check32("PERF low after carry", value, m_perf[CARRY_COUNTER][31:0]);
    // A write while the event is continuously set wins for that cycle
    fork
      begin
        @(negedge clk);
        perf_event[WRITE_COUNTER] = 1;
        tick(30);
        perf_event[WRITE_COUNTER] = 0;
      end
      begin
        tick(5);
        reg_write(32'h400 + 8 * WRITE_COUNTER, 32'h1000, 4'hF, 2);
        reg_write(32'h404 + 8 * WRITE_COUNTER, 32'h0000_0002, 4'b0001, 3);
      end
    join
    tick(2);
    reg_read(32'h400 + 8 * WRITE_COUNTER, value);
    check32($sformatf(
            "PERF[%0d][%0d] low after writes under events", WRITE_COUNTER / 8, WRITE_COUNTER % 8),
            value, m_perf[WRITE_COUNTER][31:0]);
    if (m_perf[WRITE_COUNTER][31:0] < 32'h1000 || m_perf[WRITE_COUNTER][31:0] > 32'h1020) begin
      fail($sformatf("model value %h out of range", m_perf[WRITE_COUNTER]));
    end
    reg_read(32'h404 + 8 * WRITE_COUNTER, value);
    check32($sformatf("PERF[%0d][%0d] high", WRITE_COUNTER / 8, WRITE_COUNTER % 8), value, 2);
    end_case("perf");
  endtask

  // Reduced size only. Every word of a counter that is not built is written under random
  // events, and every counter is then read, so a write that lands on a built counter shows.
  task automatic case_perf_unbuilt();
    bit writes_done = 0;
    begin_case();
    fork
      while (!writes_done) begin
        @(negedge clk);
        for (int c = 0; c < NC; c++) perf_event[c] = ($urandom_range(99) < 30);
      end
      begin
        for (int c = PC; c < NC; c++) begin
          reg_write(32'h400 + 8 * c, 32'hA500_0000 | c, 4'hF, c % NT);
          reg_write(32'h404 + 8 * c, 32'h5A00_0000 | c, 4'hF, (c + 1) % NT);
        end
        writes_done = 1;
      end
    join
    @(negedge clk);
    perf_event = 0;
    tick(2);
    for (int c = 0; c < NC; c++) begin
      check_counter(c, m_perf[c][63:32]);
      if (c >= PC && m_perf[c] != 0) fail($sformatf("model counter %0d not zero", c));
      if (c < PC && m_perf[c] == 0) fail($sformatf("built counter %0d did not count", c));
    end
    end_case("perf_unbuilt");
  endtask

  task automatic case_boot();
    logic [31:0] value;
    begin_case();
    for (int h = 0; h < NH; h++)
      reg_write(32'h040 + 4 * h, 32'h8000_0000 + h * 32'h100, 4'hF, h % NT);
    reg_write(32'h008, 32'h0000_8421);
    tick(1);
    if (fetch_enable !== 16'h8421) fail("fetch_enable");
    for (int h = 0; h < NH; h++) begin
      if (boot_addr[h*32+:32] !== 32'h8000_0000 + h * 32'h100) fail($sformatf("boot_addr[%0d]", h));
    end
    reg_write(32'h008, 32'h0);
    for (int h = 0; h < NH; h++) reg_write(32'h040 + 4 * h, 0, 4'hF, h % NT);
    end_case("fetch_boot");
  endtask

  task automatic case_timer();
    logic [31:0] value;
    logic [63:0] target;
    begin_case();
    // mtime counts every cycle; a write sets one word
    reg_read(SYNC + 32'h000, value);
    reg_write(SYNC + 32'h000, 32'hFFFF_FFF0);
    reg_write(SYNC + 32'h004, 32'h0000_0007, 4'b0001, 2);
    tick(40);
    reg_read(SYNC + 32'h004, value, 1);
    check32("MTIME_HI after carry", value, 32'h8);
    // mtimecmp for two harts, in the future
    target = m_mtime + 64'd60;
    reg_write(SYNC + 32'h200 + 8 * 5, target[31:0], 4'hF, 1);
    reg_write(SYNC + 32'h204 + 8 * 5, target[63:32], 4'hF, 1);
    reg_write(SYNC + 32'h204 + 8 * 11, 32'h0, 4'hF, 2);
    reg_write(SYNC + 32'h200 + 8 * 11, 32'h0, 4'hF, 2);
    tick(2);
    if (irq_timer !== 16'h0800) fail($sformatf("irq_timer %04h, expected 0800", irq_timer));
    tick(80);
    if (irq_timer !== 16'h0820) fail($sformatf("irq_timer %04h, expected 0820", irq_timer));
    reg_write(SYNC + 32'h204 + 8 * 5, 32'hFFFF_FFFF);
    reg_write(SYNC + 32'h200 + 8 * 11, 32'hFFFF_FFFF);
    reg_write(SYNC + 32'h204 + 8 * 11, 32'hFFFF_FFFF);
    reg_write(SYNC + 32'h200 + 8 * 5, 32'hFFFF_FFFF);
    tick(2);
    if (irq_timer !== 16'h0) fail("irq_timer after restoring mtimecmp");
    // msip
    reg_write(SYNC + 32'h100 + 4 * 3, 32'h1);
    reg_write(SYNC + 32'h100 + 4 * 14, 32'hFFFF_FFFF, 4'hF, 3);
    tick(1);
    if (irq_software !== 16'h4008) fail($sformatf("irq_software %04h", irq_software));
    reg_write(SYNC + 32'h100 + 4 * 3, 32'h0);
    reg_write(SYNC + 32'h100 + 4 * 14, 32'h0);
    reg_read(SYNC + 32'h100 + 4 * 14, value);
    check32("MSIP[14]", value, 0);
    end_case("timer_msip");
  endtask

  // Event pulse seen at the outputs, with the cycle
  typedef struct {
    int cycle;
    logic [NH-1:0] mask;
  } pulse_t;
  pulse_t pulses[$];
  always @(negedge clk) begin
    if (rst_n && event_pulse != 0) begin
      pulse_t p;
      p.cycle = cyc;
      p.mask  = event_pulse;
      pulses.push_back(p);
    end
  end

  task automatic arrive(input int t, input int hart, input int barrier, output int grant);
    logic [31:0] value;
    logic err;
    tile_access(t, 6'(hart), OP_WRITE, SYNC + 32'h404 + 16 * barrier, 4'hF, 32'hDEAD_BEEF, value,
                err, grant);
  endtask

  task automatic expect_pulse(input string what, input int cycle, input logic [NH-1:0] mask);
    if (pulses.size() != 1) begin
      fail($sformatf("%s: %0d pulses, expected one", what, pulses.size()));
    end else begin
      if (pulses[0].cycle != cycle) begin
        fail($sformatf("%s: pulse at %0d, expected %0d", what, pulses[0].cycle, cycle));
      end
      if (pulses[0].mask !== mask) begin
        fail($sformatf("%s: pulse mask %04h, expected %04h", what, pulses[0].mask, mask));
      end
    end
    pulses.delete();
  endtask

  task automatic case_barriers();
    logic [31:0] value;
    int grant, last_grant;
    int grants[4];
    logic [1:0] resp;
    begin_case();
    // Four participants, one per tile; the last arrival releases all in a+1
    reg_write(SYNC + 32'h400, 32'h0000_8421);
    pulses.delete();
    arrive(0, 0, 0, grant);
    arrive(1, 5, 0, grant);
    reg_read(SYNC + 32'h408, value, 2);
    check32("BAR_STATUS[0] partial", value, 32'h0000_0021);
    arrive(2, 10, 0, grant);
    if (pulses.size() != 0) fail("pulse before the last arrival");
    arrive(3, 15, 0, last_grant);
    tick(2);
    expect_pulse("barrier 0", last_grant + 2, 16'h8421);
    reg_read(SYNC + 32'h408, value);
    check32("BAR_STATUS[0] after release", value, 32'h0001_0000);
    // Second generation, with a repeated arrival, a non-participant and the host
    arrive(0, 5, 0, grant);
    arrive(0, 5, 0, grant);
    arrive(1, 6, 0, grant);
    arrive(2, 16 + 10, 0, grant);
    host_reg_write(SYNC + 32'h404, 32'h1, 4'hF, resp);
    if (resp !== 2'b00) fail("host arrival BRESP");
    host_expect_one("host arrival");
    reg_read(SYNC + 32'h408, value);
    check32("BAR_STATUS[0] ignores others", value, 32'h0001_0020);
    arrive(0, 0, 0, grant);
    arrive(3, 15, 0, grant);
    arrive(2, 10, 0, last_grant);
    tick(2);
    expect_pulse("barrier 0 second generation", last_grant + 2, 16'h8421);
    reg_read(SYNC + 32'h408, value);
    check32("BAR_STATUS[0] generation 2", value, 32'h0002_0000);
    // Arrivals presented in the same cycle on all four links
    reg_write(SYNC + 32'h410, 32'h0000_1248);
    pulses.delete();
    fork
      arrive(0, 3, 1, grants[0]);
      arrive(1, 6, 1, grants[1]);
      arrive(2, 9, 1, grants[2]);
      arrive(3, 12, 1, grants[3]);
    join
    begin
      int first_grant;
      last_grant  = grants[0];
      first_grant = grants[0];
      for (int i = 1; i < 4; i++) begin
        if (grants[i] > last_grant) last_grant = grants[i];
        if (grants[i] < first_grant) first_grant = grants[i];
      end
      if (last_grant - first_grant != 3) fail("same-cycle arrivals not served in four cycles");
    end
    tick(2);
    expect_pulse("barrier 1 same-cycle arrivals", last_grant + 2, 16'h1248);
    // A mask write clears the arrived mask and keeps the generation
    arrive(0, 3, 1, grant);
    arrive(1, 6, 1, grant);
    reg_write(SYNC + 32'h410, 32'h0000_1240, 4'hF, 2);
    reg_read(SYNC + 32'h418, value);
    check32("BAR_STATUS[1] after mask write", value, 32'h0001_0000);
    arrive(1, 6, 1, grant);
    arrive(3, 12, 1, grant);
    arrive(2, 9, 1, last_grant);
    tick(2);
    expect_pulse("barrier 1 new mask", last_grant + 2, 16'h1240);
    // A one-hart barrier releases on its own arrival, and an empty mask never completes
    reg_write(SYNC + 32'h470, 32'h0000_0080);
    arrive(1, 7, 7, last_grant);
    tick(2);
    expect_pulse("barrier 7 single hart", last_grant + 2, 16'h0080);
    arrive(0, 0, 6, grant);
    tick(3);
    if (pulses.size() != 0) fail("empty barrier released");
    reg_read(SYNC + 32'h468, value);
    check32("BAR_STATUS[6] empty mask", value, 0);
    // Back-to-back generations: the next arrival right after a release
    reg_write(SYNC + 32'h420, 32'h0000_0003);
    pulses.delete();
    fork
      begin
        arrive(0, 0, 2, grants[0]);
        arrive(0, 0, 2, grants[2]);
      end
      begin
        arrive(0, 1, 2, grants[1]);
        arrive(0, 1, 2, grants[3]);
      end
    join
    tick(2);
    if (pulses.size() != 2) fail($sformatf("back-to-back generations: %0d pulses", pulses.size()));
    reg_read(SYNC + 32'h428, value);
    check32("BAR_STATUS[2] after two generations", value, 32'h0002_0000);
    pulses.delete();
    for (int b = 0; b < 8; b++) reg_write(SYNC + 32'h400 + 16 * b, 0);
    end_case("barriers");
  endtask

  task automatic case_event_send();
    int grant;
    logic [31:0] value;
    logic err;
    begin_case();
    pulses.delete();
    tile_access(2, 6'd9, OP_WRITE, SYNC + 32'h010, 4'hF, 32'hFFFF_A5C3, value, err, grant);
    tick(2);
    expect_pulse("EVENT_SEND", grant + 2, 16'hA5C3);
    tile_access(1, 6'd4, OP_WRITE, SYNC + 32'h010, 4'b0010, 32'h0000_FFFF, value, err, grant);
    tick(2);
    expect_pulse("EVENT_SEND byte 1", grant + 2, 16'hFF00);
    reg_read(SYNC + 32'h010, value);
    check32("EVENT_SEND reads 0", value, 0);
    end_case("event_send");
  endtask

  task automatic case_host_regs();
    logic [ 1:0] resp;
    logic [31:0] value;
    logic [31:0] reserved_offsets[] = '{32'h4000, 32'h4FFC, 32'h8000, 32'hFFFC};
    begin_case();
    host_reg_check("ID through the slave", 32'h000, ID_VALUE);
    host_reg_check("CONFIG through the slave", 32'h004, CONFIG_VALUE);
    host_reg_write(32'h048, 32'hCAFE_F00D, 4'hF, resp);
    if (resp !== 2'b00) fail("host write BRESP");
    host_expect_one("host write");
    host_reg_check("BOOT_ADDR[2] through the slave", 32'h048, 32'hCAFE_F00D);
    host_reg_write(32'h04C, 32'h0000_1200, 4'b0010, resp);
    host_expect_one("host write");
    host_reg_check("BOOT_ADDR[3] sub-word", 32'h04C, 32'h0000_1200);
    reg_read(32'h04C, value, 3);
    check32("BOOT_ADDR[3] from a tile", value, 32'h0000_1200);
    host_reg_check("MTIME_LO through the slave", SYNC, 0, 0);
    // DMA CTRL is write-only, and START with ABORT on an idle channel does nothing
    host_reg_check("DMA CTRL reads 0", DMA + 32'h04, 0);
    host_reg_write(DMA + 32'h04, 32'hFFFF_FFFF, 4'hF, resp);
    if (resp !== 2'b00) fail("DMA CTRL write BRESP");
    host_expect_one("host write");
    host_reg_check("DMA CTRL still reads 0", DMA + 32'h04, 0);
    // The debug module answers the host from 0x8_3000, and 0x8_4000 up is reserved
    host_reg_check("dmstatus through the slave", DBG + 32'h044, 0, 0);
    host_reg_read(DBG + 32'h044, value, resp);
    host_expect_one("dmstatus read");
    if (value[3:0] !== 4'd3 || value[7] !== 1'b1) begin
      fail($sformatf("dmstatus %08h: version or authenticated wrong", value));
    end
    host_reg_write(DBG + 32'h040, 32'h0000_0001, 4'hF, resp);
    if (resp !== 2'b00) fail("dmcontrol write BRESP");
    host_expect_one("dmcontrol write");
    host_reg_check("dmcontrol dmactive", DBG + 32'h040, 32'h0000_0001);
    host_reg_write(DBG + 32'h040, 32'h0000_0000, 4'hF, resp);
    host_expect_one("dmcontrol write");
    host_reg_check("dmcontrol after dmactive 0", DBG + 32'h040, 32'h0000_0000);
    host_reg_check("above the DMI registers", DBG + 32'h200, 32'h0000_0000);
    begin
      logic err;
      int grant;
      tile_access(2, 6'd8, OP_WRITE, DBG + 32'h040, 4'hF, 32'h0000_0001, value, err, grant);
      if (err !== 1'b1) fail("hart write of dmcontrol not answered with err");
      host_reg_check("dmcontrol after a hart write", DBG + 32'h040, 32'h0000_0000);
    end
    foreach (reserved_offsets[i]) begin
      host_reg_read(reserved_offsets[i], value, resp);
      if (resp !== 2'b11) begin
        fail($sformatf("0x%05h RRESP %0d, expected DECERR", REGS + reserved_offsets[i], resp));
      end
      host_reg_write(reserved_offsets[i], 32'hFFFF_FFFF, 4'hF, resp);
      if (resp !== 2'b11) begin
        fail($sformatf("0x%05h BRESP %0d, expected DECERR", REGS + reserved_offsets[i], resp));
      end
      if (host_reg_expect.size() != 0) fail("reserved offset reached the register block");
    end
    host_reg_write(32'h048, 32'h0, 4'hF, resp);
    host_expect_one("host write");
    host_reg_write(32'h04C, 32'h0, 4'hF, resp);
    host_expect_one("host write");
    end_case("host_registers");
  endtask

  task automatic tile_stream(input int t, input int n);
    for (int i = 0; i < n; i++) begin
      logic [31:0] value;
      logic err;
      int grant;
      tile_access(t, 6'(t * 4 + i % 4), (i % 3 == 0) ? OP_WRITE : OP_READ,
                  32'h040 + 4 * ((t * 4 + i) % 16), 4'($urandom), $urandom, value, err, grant);
    end
  endtask

  task automatic case_concurrent_regs();
    begin_case();
    // Tiles and the host at once: one access per cycle, every answer from the model
    fork
      tile_stream(0, 40);
      tile_stream(1, 40);
      tile_stream(2, 40);
      tile_stream(3, 40);
      for (int i = 0; i < 10; i++) begin
        host_reg_check("host read under tile traffic", 32'h040 + 4 * i, 0, 0);
      end
    join
    // Back-to-back requests on every link at once, with host reads
    fork
      for (int t = 0; t < NT; t++) begin
        for (int i = 0; i < 30; i++) begin
          tile_item_t item;
          item.id = next_id++;
          item.req = mk_req(
              (i % 2) ? OP_WRITE : OP_READ,
              reg_index(
                  32'h040 + 4 * ((t + i) % 16)
              ),
              4'hF,
              $urandom,
              1'b0,
              6'(t * 4),
              5'(item.id)
          );
          tile_q[t].push_back(item);
        end
      end
      for (int i = 0; i < 4; i++) host_reg_check("host read under link streams", 32'h000, ID_VALUE);
    join
    while (tile_q[0].size() + tile_q[1].size() + tile_q[2].size() + tile_q[3].size() != 0 ||
           tile_busy != 0)
      tick(1);
    tick(4);
    result_data.delete();
    result_err.delete();
    result_grant.delete();
    result_cycle.delete();
    $display("longest register link wait: %0d cycles", max_link_wait);
    for (int h = 0; h < NH; h++) reg_write(32'h040 + 4 * h, 0);
    end_case("concurrent_registers");
  endtask

  task automatic case_spm_basic();
    bit aborted;
    begin_case();
    // Fill, then partial writes with random strobes, then read back
    for (int a = 0; a < 4096; a += 128) spm_write(19'(a), 15, 3, 2'b01, 0, 4'(a >> 7), aborted);
    for (int i = 0; i < 40; i++) begin
      int len, size, a;
      size = $urandom_range(3);
      len = $urandom_range(15);
      a = $urandom_range(4096 - 8 * 16 - 8) & ~((1 << size) - 1);
      spm_write(19'(a), len, size, 2'b01, 1, 4'(i), aborted);
    end
    for (int a = 0; a < 4096; a += 128) spm_read_check(19'(a), 15, 3, 2'b01, 4'(a >> 7), aborted);
    // Mapping: words land at the specified {row, bank}
    for (int a = 0; a < 4096; a += 4) begin
      int index;
      logic [31:0] word;
      index = int'(spm_index(19'(a)));
      word  = {shadow[a+3], shadow[a+2], shadow[a+1], shadow[a]};
      if (!mem.exists(index) || mem[index] !== word) begin
        fail($sformatf("offset %05h not stored at index %05h", a, index));
        break;
      end
    end
    end_case("spm_basic");
  endtask

  task automatic case_spm_credits();
    bit aborted;
    int issued;
    begin_case();
    // FIXED bursts onto two banks that hold their lanes: the host must stop at the credit limit
    // FIXED bursts onto two banks that hold their lanes: the host stops at
    // its pending-response limit
    bank_stall[6] = 1;
    bank_stall[7] = 1;
    issued = lane_requests;
    fork
      spm_write(19'h0_0018, 15, 3, 2'b00, 0, 4'd3, aborted);
      begin
        tick(80);
        if (lane_buf[6].size() != RSP_DEPTH || lane_buf[7].size() != RSP_DEPTH) begin
          fail($sformatf("stalled lanes hold %0d and %0d", lane_buf[6].size(), lane_buf[7].size()));
        end
        bank_stall[6] = 0;
        bank_stall[7] = 0;
      end
    join
    if (lane_requests - issued != 32) fail($sformatf("%0d lane requests", lane_requests - issued));
    // Credits returned late: the host stops at four requests per bank
    credit_delay = 100;
    tick(10);
    for (int b = 0; b < NB; b++) lane_count[b] = 0;
    fork
      spm_write(19'h0_0020, 15, 3, 2'b00, 0, 4'd4, aborted);
      begin
        tick(80);
        if (lane_count[8] != LANE_DEPTH || lane_count[9] != LANE_DEPTH) begin
          fail($sformatf("without credits: %0d and %0d requests", lane_count[8], lane_count[9]));
        end
      end
    join
    if (lane_count[8] != 16 || lane_count[9] != 16) fail("credit-limited burst incomplete");
    credit_delay = 0;
    tick(120);
    spm_read_check(19'h0_0018, 0, 3, 2'b01, 4'd3, aborted);
    // Long random traffic with slow banks, slow host and stray responses
    accept_pct  = 25;
    max_latency = 20;
    rready_pct  = 50;
    bready_pct  = 50;
    foreign_pct = 5;
    for (int i = 0; i < 30; i++) begin
      int a;
      a = 32'h1_0000 + 128 * $urandom_range(63) + 8 * $urandom_range(3);
      if ($urandom_range(1)) spm_write(19'(a), $urandom_range(12), 3, 2'b01, 1, 4'(i), aborted);
      else spm_write(19'(a), $urandom_range(7), 3, 2'b00, 0, 4'(i), aborted);
      spm_read_check(19'(a), $urandom_range(12), 3, 2'b01, 4'(i), aborted);
    end
    accept_pct  = 60;
    max_latency = 8;
    rready_pct  = 100;
    bready_pct  = 100;
    foreign_pct = 0;
    end_case("spm_credits");
  endtask

  task automatic case_spm_errors();
    bit aborted;
    logic [63:0] data[];
    logic [1:0] resp[];
    begin_case();
    spm_write(19'h0_2000, 3, 3, 2'b01, 0, 4'd1, aborted);
    poisoned[int'(spm_index(19'h0_2008))] = 1;
    spm_read_check(19'h0_2000, 3, 3, 2'b01, 4'd1, aborted);
    poisoned.delete();
    // Region 0 over offsets 0x4000 to 0x6000 with a 256-byte pitch
    reg_write(32'h080, 32'h0000_4000);
    reg_write(32'h084, 32'h0000_6000);
    reg_write(32'h088, 32'h0000_0081);
    tick(3);
    for (int a = 32'h3F80; a < 32'h6080; a += 128)
      spm_write(19'(a), 15, 3, 2'b01, 0, 4'd2, aborted);
    for (int a = 32'h3F80; a < 32'h6080; a += 4) begin
      int index;
      logic [31:0] word;
      index = int'(spm_index(19'(a)));
      word  = {shadow[a+3], shadow[a+2], shadow[a+1], shadow[a]};
      if (!mem.exists(index) || mem[index] !== word) begin
        fail($sformatf("region offset %05h not stored at index %05h", a, index));
        break;
      end
    end
    for (int a = 32'h3F80; a < 32'h6080; a += 128)
      spm_read_check(19'(a), 15, 3, 2'b01, 4'd2, aborted);
    reg_write(32'h088, 32'h0);
    // Region with k outside 4..14 never matches
    reg_write(32'h088, 32'h0000_00F1);
    tick(3);
    spm_write(19'h0_4100, 0, 2, 2'b01, 0, 4'd2, aborted);
    if (mem[32'h0_1040] !== {shadow[32'h4103], shadow[32'h4102], shadow[32'h4101],
                             shadow[32'h4100]}) begin
      fail("region with k=15 changed the mapping");
    end
    reg_write(32'h088, 32'h0);
    reg_write(32'h080, 32'h0);
    reg_write(32'h084, 32'h0);
    end_case("spm_errors_regions");
  endtask

  // Scratchpad bursts on one AXI direction and register accesses on the other
  task automatic case_host_mixed();
    bit aborted;
    logic [1:0] resp;
    begin_case();
    accept_pct  = 40;
    max_latency = 12;
    for (int a = 32'h2_0000; a < 32'h2_0800; a += 128) begin
      spm_write(19'(a), 15, 3, 2'b01, 0, 4'd7, aborted);
    end
    fork
      for (int i = 0; i < 16; i++) spm_read_check(19'(32'h2_0000 + 128 * i), 15, 3, 2'b01, 4'd8, aborted);
      for (int i = 0; i < 60; i++) begin
        host_reg_write(32'h040 + 4 * (i % 16), $urandom, 4'hF, resp);
        if (resp !== 2'b00) fail("register write BRESP under scratchpad reads");
        host_expect_one("register write under scratchpad reads");
      end
    join
    fork
      for (int i = 0; i < 16; i++) begin
        spm_write(19'(32'h2_0000 + 128 * i), 15, 3, 2'b01, 1, 4'd9, aborted);
      end
      for (int i = 0; i < 60; i++) begin
        host_reg_check("register read under scratchpad writes", 32'h040 + 4 * (i % 16), 0, 0);
      end
    join
    for (int a = 32'h2_0000; a < 32'h2_0800; a += 128) spm_read_check(19'(a), 15, 3, 2'b01, 4'd7, aborted);
    accept_pct  = 60;
    max_latency = 8;
    for (int h = 0; h < NH; h++) reg_write(32'h040 + 4 * h, 0);
    end_case("host_mixed");
  endtask

  task automatic case_reset_traffic();
    bit aborted;
    logic [31:0] value;
    logic err;
    int grant;
    begin_case();
    reg_write(32'h008, 32'hFFFF);
    reg_write(SYNC + 32'h400, 32'h3);
    arrive(0, 0, 0, grant);
    accept_pct  = 20;
    max_latency = 30;
    fork
      begin
        bit write_aborted;
        spm_write(19'h0_1000, 15, 3, 2'b01, 0, 4'd5, write_aborted);
        if (!write_aborted) spm_read_check(19'h0_1000, 15, 3, 2'b01, 4'd6, aborted);
      end
      begin
        for (int i = 0; i < 20; i++) begin
          tile_access(i % NT, 6'(i), OP_WRITE, 32'h040 + 4 * (i % 16), 4'hF, $urandom, value, err,
                      grant);
          if (!rst_n) break;
        end
      end
      begin
        tick(35);
        @(negedge clk);
        rst_n = 0;
        @(negedge clk);
        // Hold requests at the ports in reset: nothing is accepted
        s_axi_arvalid = 1;
        s_axi_araddr  = WBASE + REGS;
        s_axi_arlen   = 0;
        s_axi_arsize  = 2;
        s_axi_arburst = 2'b01;
        for (int i = 0; i < 5; i++) begin
          #1;
          if (s_axi_arready || s_axi_awready || s_axi_wready) fail("slave ready in reset");
          if (s_axi_rvalid || s_axi_bvalid) fail("slave valid in reset");
          if (s_sysreg_req_ready != 0) fail("register link ready in reset");
          @(negedge clk);
        end
        s_axi_arvalid = 0;
      end
    join
    // Abandoned traffic is dropped on both sides
    for (int t = 0; t < NT; t++) tile_q[t].delete();
    tile_busy = 0;
    for (int i = 0; i <= NT; i++) exp_q[i].delete();
    acc_q.delete();
    host_reg_expect.delete();
    accept_pct  = 60;
    max_latency = 8;
    // First cycle after reset: a tile access and an AXI address in the same cycle
    @(negedge clk);
    rst_n = 1;
    s_axi_arvalid = 1;
    s_axi_araddr = WBASE + REGS + 32'h4;
    s_axi_arlen = 0;
    s_axi_arsize = 2;
    s_axi_arburst = 2'b01;
    s_axi_arid = 4'd9;
    s_sysreg_req_valid[1] = 1;
    begin
      tile_item_t item;
      item.id = next_id++;
      item.req = mk_req(OP_READ, reg_index(32'h008), 4'hF, 0, 1'b0, 6'd4, 5'd1);
      tile_cur[1] = item;
      tile_busy[1] = 1;
      s_sysreg_req[1*REQ_W+:REQ_W] = item.req;
      #1;
      if (!s_sysreg_req_ready[1]) fail("tile link not ready in the first cycle after reset");
      if (!s_axi_arready) fail("slave not ready for an address in the first cycle after reset");
      @(negedge clk);
      s_axi_arvalid = 0;
      while (!result_data.exists(item.id)) @(negedge clk);
      check32("FETCH_EN read in the first cycle after reset", result_data[item.id], 0);
      s_axi_rready = 1;
      while (!s_axi_rvalid) @(negedge clk);
      check32("CONFIG read in the first cycle after reset", s_axi_rdata[63:32], CONFIG_VALUE);
      if (s_axi_rid !== 4'd9 || s_axi_rresp !== 2'b00) fail("first read after reset: id or resp");
      @(negedge clk);
      s_axi_rready = 0;
      host_expect_one("first host read after reset");
    end
    check_reset_values("after mid-traffic reset");
    // The scratchpad path works again
    spm_write(19'h0_1000, 15, 3, 2'b01, 0, 4'd5, aborted);
    spm_read_check(19'h0_1000, 15, 3, 2'b01, 4'd6, aborted);
    end_case("reset_mid_traffic");
  endtask

  // MAIN
  initial begin
    errors = 0;
    model_reset();
    do_reset(5);
    tick(1);

    begin_case();
    check_reset_values("after power-up");
    end_case("reset_values");

    case_access_types();
    case_subword();
    case_w1c();
    case_ecc();
    case_injection();
    case_perf();
    if (PC < NC) case_perf_unbuilt();
    case_boot();
    case_timer();
    case_barriers();
    case_event_send();
    case_host_regs();
    case_concurrent_regs();
    case_spm_basic();
    case_spm_credits();
    case_spm_errors();
    case_host_mixed();
    case_reset_traffic();

    tick(20);
    begin_case();
    for (int t = 0; t <= NT; t++) begin
      if (exp_q[t].size() != 0)
        fail($sformatf("%0d responses missing on port %0d", exp_q[t].size(), t));
    end
    if (acc_q.size() != 0) fail("accesses never performed");
    for (int b = 0; b < NB; b++) begin
      if (lane_buf[b].size() != 0 || bank_rsp_q[b].size() != 0)
        fail($sformatf("bank %0d not drained", b));
    end
    end_case("drained");

    $display("output mismatches: %0d", output_mismatches);
    $display("sysnode: %0d passed, %0d failed", cases_passed, cases_failed);
    if (cases_failed != 0 || errors != 0) $fatal(1, "sysnode: %0d errors", errors);
    $finish;
  end

  initial begin
    #20ms;
    $display("sysnode: %0d passed, %0d failed", cases_passed, cases_failed + 1);
    $fatal(1, "sysnode: time-out");
  end

endmodule
