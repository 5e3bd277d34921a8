// Register port: round-robin over the tile register links and the host, one access per cycle.
`include "tri_defs.vh"

module tri_sysnode_regbus (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire [           `TRI_NUM_TILES-1:0] s_sysreg_req_valid,
    output wire [           `TRI_NUM_TILES-1:0] s_sysreg_req_ready,
    input  wire [`TRI_NUM_TILES*`TRI_REQ_W-1:0] s_sysreg_req,
    output wire [           `TRI_NUM_TILES-1:0] m_sysreg_rsp_valid,
    output wire [`TRI_NUM_TILES*`TRI_RSP_W-1:0] m_sysreg_rsp,
    input  wire                                 s_host_req_valid,
    output wire                                 s_host_req_ready,
    input  wire [               `TRI_REQ_W-1:0] s_host_req,
    output wire                                 m_host_rsp_valid,
    output wire [               `TRI_RSP_W-1:0] m_host_rsp,
    output wire                                 m_reg_ctrl_valid,
    output wire                                 m_reg_sync_valid,
    output wire                                 m_reg_dma_valid,
    output wire                                 m_reg_dbg_valid,
    output wire                                 m_reg_write,
    output wire [                          3:0] m_reg_be,
    output wire [                         31:0] m_reg_wdata,
    output wire [         `TRI_BLOCK_OFS_W-3:0] m_reg_addr,
    output wire [               `TRI_SRC_W-1:0] m_reg_src,
    input  wire [                         31:0] m_reg_ctrl_rdata,
    input  wire [                         31:0] m_reg_sync_rdata,
    input  wire [                         31:0] m_reg_dma_rdata,
    input  wire [                         31:0] m_reg_dbg_rdata
);

  localparam NUM_TILES = `TRI_NUM_TILES;
  localparam NUM_REQUESTERS = NUM_TILES + 1;
  localparam HOST = NUM_TILES;
  localparam SEL_W = 3;
  localparam REQ_W = `TRI_REQ_W;
  localparam RSP_W = `TRI_RSP_W;
  localparam BLOCK_W = `TRI_REGS_OFS_W - `TRI_BLOCK_OFS_W;
  localparam ADDR_W = `TRI_BLOCK_OFS_W - 2;

  // BLOCK NUMBERS (offset bits [15:12])
  localparam [`TRI_REGS_OFS_W-1:0] CTRL_OFFSET = `TRI_CTRL_OFFSET;
  localparam [`TRI_REGS_OFS_W-1:0] SYNC_OFFSET = `TRI_SYNC_OFFSET;
  localparam [`TRI_REGS_OFS_W-1:0] DMA_OFFSET = `TRI_DMA_OFFSET;
  localparam [`TRI_REGS_OFS_W-1:0] DBG_OFFSET = `TRI_DBG_OFFSET;
  localparam [BLOCK_W-1:0] BLOCK_CTRL = CTRL_OFFSET[`TRI_REGS_OFS_W-1:`TRI_BLOCK_OFS_W];
  localparam [BLOCK_W-1:0] BLOCK_SYNC = SYNC_OFFSET[`TRI_REGS_OFS_W-1:`TRI_BLOCK_OFS_W];
  localparam [BLOCK_W-1:0] BLOCK_DMA = DMA_OFFSET[`TRI_REGS_OFS_W-1:`TRI_BLOCK_OFS_W];
  localparam [BLOCK_W-1:0] BLOCK_DBG = DBG_OFFSET[`TRI_REGS_OFS_W-1:`TRI_BLOCK_OFS_W];

  // ARBITRATION
  wire [NUM_REQUESTERS-1:0] request = {s_host_req_valid, s_sysreg_req_valid};
  wire [NUM_REQUESTERS*REQ_W-1:0] request_word = {s_host_req, s_sysreg_req};

  reg [SEL_W-1:0] last_grant_reg;
  reg [NUM_REQUESTERS-1:0] grant;
  reg [SEL_W-1:0] grant_index;
  reg [SEL_W:0] candidate;
  integer k;
  always @(*) begin
    grant = {NUM_REQUESTERS{1'b0}};
    grant_index = {SEL_W{1'b0}};
    for (k = NUM_REQUESTERS; k >= 1; k = k - 1) begin
      candidate = {1'b0, last_grant_reg} + k[SEL_W:0];
      if (candidate >= NUM_REQUESTERS) begin
        candidate = candidate - NUM_REQUESTERS[SEL_W:0];
      end
      if (request[candidate[SEL_W-1:0]]) begin
        grant_index = candidate[SEL_W-1:0];
      end
    end
    grant[grant_index] = request[grant_index];
  end

  // No link accepts a request while the block is in reset
  wire any_grant = rst_n && (|grant);
  wire [REQ_W-1:0] granted_word = request_word[grant_index*REQ_W+:REQ_W];

  // ACCESS STAGE
  reg access_valid_reg;
  reg [SEL_W-1:0] access_dest_reg;
  reg [REQ_W-1:0] access_req_reg;

  wire [`TRI_OP_W-1:0] access_op = access_req_reg[`TRI_REQ_OP_LSB+:`TRI_OP_W];
  wire [`TRI_INDEX_W-1:0] access_index = access_req_reg[`TRI_REQ_INDEX_LSB+:`TRI_INDEX_W];
  wire [BLOCK_W-1:0] access_block = access_index[ADDR_W+:BLOCK_W];
  wire access_index_ok = (access_index[`TRI_INDEX_W-1:ADDR_W+BLOCK_W] == 0);
  wire access_is_read = (access_op == `TRI_OP_READ);
  wire access_is_write = (access_op == `TRI_OP_WRITE);
  wire access_from_host = (access_dest_reg == HOST[SEL_W-1:0]);

  // Reserved blocks and atomics answer with an error and change nothing. The
  // debug block is reserved for the harts.
  wire access_ok = access_index_ok && (access_is_read || access_is_write) &&
      (access_block == BLOCK_CTRL || access_block == BLOCK_SYNC || access_block == BLOCK_DMA ||
       (access_block == BLOCK_DBG && access_from_host));

  assign m_reg_ctrl_valid = access_valid_reg && access_ok && (access_block == BLOCK_CTRL);
  assign m_reg_sync_valid = access_valid_reg && access_ok && (access_block == BLOCK_SYNC);
  assign m_reg_dma_valid = access_valid_reg && access_ok && (access_block == BLOCK_DMA);
  assign m_reg_dbg_valid = access_valid_reg && access_ok && (access_block == BLOCK_DBG);
  assign m_reg_write = access_is_write;
  assign m_reg_be = access_req_reg[`TRI_REQ_BE_LSB+:4];
  assign m_reg_wdata = access_req_reg[`TRI_REQ_DATA_LSB+:32];
  assign m_reg_addr = access_index[ADDR_W-1:0];
  assign m_reg_src = access_req_reg[`TRI_REQ_SRC_LSB+:`TRI_SRC_W];

  reg [31:0] read_data;
  always @(*) begin
    read_data = 32'd0;
    if (access_ok && access_is_read) begin
      if (access_block == BLOCK_CTRL) begin
        read_data = m_reg_ctrl_rdata;
      end else if (access_block == BLOCK_SYNC) begin
        read_data = m_reg_sync_rdata;
      end else if (access_block == BLOCK_DMA) begin
        read_data = m_reg_dma_rdata;
      end else if (access_block == BLOCK_DBG) begin
        read_data = m_reg_dbg_rdata;
      end
    end
  end

  wire [RSP_W-1:0] access_rsp = {
    read_data,
    !access_ok,
    access_req_reg[`TRI_REQ_CLS_LSB],
    access_req_reg[`TRI_REQ_SRC_LSB+:`TRI_SRC_W],
    access_req_reg[`TRI_REQ_TAG_LSB+:`TRI_TAG_W]
  };

  // RESPONSE STAGE
  reg [NUM_REQUESTERS-1:0] rsp_valid_reg;
  reg [NUM_REQUESTERS-1:0] rsp_valid_next;
  reg [RSP_W-1:0] rsp_reg;

  always @(*) begin
    rsp_valid_next = {NUM_REQUESTERS{1'b0}};
    rsp_valid_next[access_dest_reg] = access_valid_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      last_grant_reg   <= HOST[SEL_W-1:0];
      access_valid_reg <= 1'b0;
      access_dest_reg  <= {SEL_W{1'b0}};
      access_req_reg   <= {REQ_W{1'b0}};
      rsp_valid_reg    <= {NUM_REQUESTERS{1'b0}};
      rsp_reg          <= {RSP_W{1'b0}};
    end else begin
      access_valid_reg <= any_grant;
      rsp_valid_reg    <= rsp_valid_next;
      if (any_grant) begin
        last_grant_reg  <= grant_index;
        access_dest_reg <= grant_index;
        access_req_reg  <= granted_word;
      end
      if (access_valid_reg) begin
        rsp_reg <= access_rsp;
      end
    end
  end

  assign s_sysreg_req_ready = grant[NUM_TILES-1:0] & {NUM_TILES{rst_n}};
  assign s_host_req_ready = grant[HOST] && rst_n;
  assign m_sysreg_rsp_valid = rsp_valid_reg[NUM_TILES-1:0];
  assign m_sysreg_rsp = {NUM_TILES{rsp_reg}};
  assign m_host_rsp_valid = rsp_valid_reg[HOST];
  assign m_host_rsp = rsp_reg;

endmodule
