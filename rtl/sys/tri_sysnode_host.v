// Host word requests and DMA quads onto the quad lanes, host register requests to the register port.
`include "tri_defs.vh"

module tri_sysnode_host #(
    parameter RSP_DEPTH = 2
) (
    input  wire                                                 clk,
    input  wire                                                 rst_n,
    input  wire                                                 s_host_req_valid,
    output wire                                                 s_host_req_ready,
    input  wire [                        `TRI_WINDOW_OFS_W-1:0] s_host_req_addr,
    input  wire                                                 s_host_req_write,
    input  wire [                                          3:0] s_host_req_be,
    input  wire [                                         31:0] s_host_req_wdata,
    input  wire [                               `TRI_TAG_W-1:0] s_host_req_tag,
    input  wire [           `TRI_NUM_REGIONS*`TRI_REGION_W-1:0] region_cfg,
    output wire [           `TRI_NUM_TILES*`TRI_LINK_LANES-1:0] m_sys_req_valid,
    output wire [`TRI_NUM_TILES*`TRI_LINK_LANES*`TRI_REQ_W-1:0] m_sys_req,
    input  wire [                           `TRI_NUM_BANKS-1:0] s_sys_credit,
    input  wire [                           `TRI_NUM_BANKS-1:0] rsp_drained,
    output wire                                                 m_reg_req_valid,
    input  wire                                                 m_reg_req_ready,
    output wire [                               `TRI_REQ_W-1:0] m_reg_req,
    input  wire                                                 s_dma_quad_valid,
    output wire                                                 s_dma_quad_ready,
    input  wire [                              `TRI_TILE_W-1:0] s_dma_quad_tile,
    input  wire [                          `TRI_LINK_LANES-1:0] s_dma_quad_lane_valid,
    input  wire [             `TRI_LINK_LANES*`TRI_REQ_W-1:0] s_dma_quad_req
);

  localparam NUM_BANKS = `TRI_NUM_BANKS;
  localparam NUM_LANES = `TRI_NUM_TILES * `TRI_LINK_LANES;
  localparam REQ_W = `TRI_REQ_W;
  localparam ENTRY_W = REQ_W + 1;
  localparam LANE_DEPTH = `TRI_QUAD_LANE_DEPTH;
  localparam CREDIT_W = $clog2(LANE_DEPTH + 1);
  localparam [CREDIT_W-1:0] CREDIT_INIT = LANE_DEPTH;
  localparam BANK_LSB = `TRI_REQ_BANK_LSB;
  localparam PENDING_W = 3;
  localparam [PENDING_W-1:0] PENDING_MAX = RSP_DEPTH;

  // ADDRESS MAPPING
  // Offsets from 0x8_0000 are registers, the slave filters everything above 0x8_3FFF
  wire unused_is_spm;
  wire host_is_reg;
  wire unused_is_reserved;
  wire [`TRI_BANK_W-1:0] unused_bank;
  wire [`TRI_ROW_W-1:0] unused_row;
  wire [`TRI_INDEX_W-1:0] host_index;
  wire unused_region_match;
  wire [1:0] unused_region_index;
  wire [1:0] unused_byte_offset = s_host_req_addr[1:0];

  tri_addr_map u_addr_map (
      .word_offset (s_host_req_addr[`TRI_WINDOW_OFS_W-1:2]),
      .region_cfg  (region_cfg),
      .is_spm      (unused_is_spm),
      .is_reg      (host_is_reg),
      .is_reserved (unused_is_reserved),
      .bank        (unused_bank),
      .row         (unused_row),
      .index       (host_index),
      .region_match(unused_region_match),
      .region_index(unused_region_index)
  );

  wire [REQ_W-1:0] host_req = {
    s_host_req_write ? `TRI_OP_WRITE : `TRI_OP_READ,
    host_index,
    s_host_req_be,
    s_host_req_wdata,
    `TRI_CLS_BULK,
    `TRI_SRC_HOST,
    s_host_req_tag
  };

  // REQUEST BUFFER
  // Two entries, so the ready output comes from a flop and the buffer still
  // takes one request per cycle.
  reg [ENTRY_W-1:0] entry_reg[0:1];
  reg [1:0] count_reg;
  reg head_reg;
  reg tail_reg;

  wire buffer_push = s_host_req_valid && s_host_req_ready;
  wire [ENTRY_W-1:0] head_entry = entry_reg[head_reg];
  wire head_valid = (count_reg != 2'd0);
  wire head_is_reg = head_entry[REQ_W];
  wire [REQ_W-1:0] head_req = head_entry[REQ_W-1:0];
  wire [`TRI_BANK_W-1:0] head_bank = head_req[BANK_LSB+:`TRI_BANK_W];

  // CREDITS AND PENDING RESPONSES
  // A credit is a free entry in the bank's lane buffer in the tile. The
  // pending count covers requests whose response has not yet left the
  // response FIFO of that bank, and it bounds those FIFOs.
  reg [CREDIT_W-1:0] credit_reg[0:NUM_BANKS-1];
  reg [CREDIT_W-1:0] credit_next[0:NUM_BANKS-1];
  reg [PENDING_W-1:0] pending_reg[0:NUM_BANKS-1];
  reg [PENDING_W-1:0] pending_next[0:NUM_BANKS-1];

  wire head_has_credit = (credit_reg[head_bank] != {CREDIT_W{1'b0}});
  wire head_has_slot = (pending_reg[head_bank] != PENDING_MAX);
  wire issue = head_valid && !head_is_reg && head_has_credit && head_has_slot;
  wire reg_grant = m_reg_req_valid && m_reg_req_ready;
  wire buffer_pop = issue || reg_grant;

  // DMA LANE REGISTERS
  // Two words per lane position, each with its tile. The older word leaves
  // when its bank has a credit and the host does not take its lane in this
  // cycle, so the host keeps a shared lane and both never take one bank's
  // credit. Every DMA word for a bank passes the registers of that bank's
  // lane position in order, which keeps the order of each channel's words
  // per bank.
  localparam HOLD_DEPTH = 2;

  wire [`TRI_TILE_W+1:0] issue_lane = {head_bank[`TRI_BANK_W-1:`TRI_LOCAL_BANK_W], head_bank[1:0]};
  reg  [              1:0] hold_count_reg[0:`TRI_LINK_LANES-1];
  reg  [`TRI_LINK_LANES-1:0] hold_head_reg;
  reg  [      `TRI_TILE_W-1:0] hold_tile_reg[0:HOLD_DEPTH*`TRI_LINK_LANES-1];
  reg  [            REQ_W-1:0] hold_req_reg[0:HOLD_DEPTH*`TRI_LINK_LANES-1];
  wire [`TRI_LINK_LANES-1:0] hold_valid;
  wire [`TRI_LINK_LANES-1:0] hold_full;
  wire [`TRI_LINK_LANES-1:0] hold_tail;
  wire [      `TRI_TILE_W-1:0] hold_tile[0:`TRI_LINK_LANES-1];
  wire [            REQ_W-1:0] hold_req[0:`TRI_LINK_LANES-1];
  wire [      `TRI_BANK_W-1:0] hold_bank[0:`TRI_LINK_LANES-1];
  reg  [`TRI_LINK_LANES-1:0] hold_send;
  reg  [      NUM_BANKS-1:0] dma_take;
  wire                       dma_accept;

  genvar lane;
  generate
    for (lane = 0; lane < `TRI_LINK_LANES; lane = lane + 1) begin : gen_dma_lane
      assign hold_valid[lane] = (hold_count_reg[lane] != 2'd0);
      assign hold_full[lane] = (hold_count_reg[lane] == HOLD_DEPTH[1:0]);
      assign hold_tail[lane] = hold_head_reg[lane] ^ (hold_count_reg[lane] == 2'd1);
      assign hold_tile[lane] = hold_tile_reg[lane*HOLD_DEPTH+hold_head_reg[lane]];
      assign hold_req[lane] = hold_req_reg[lane*HOLD_DEPTH+hold_head_reg[lane]];
      assign hold_bank[lane] = hold_req[lane][BANK_LSB+:`TRI_BANK_W];
    end
  endgenerate

  integer l;
  always @(*) begin
    dma_take = {NUM_BANKS{1'b0}};
    for (l = 0; l < `TRI_LINK_LANES; l = l + 1) begin
      hold_send[l] = hold_valid[l] &&
                     (credit_reg[hold_bank[l]] != {CREDIT_W{1'b0}}) &&
                     !(issue && (issue_lane == {hold_tile[l], l[1:0]}));
      if (hold_send[l]) begin
        dma_take[hold_bank[l]] = 1'b1;
      end
    end
  end

  // A quad is taken when every lane position it needs has an entry free by
  // the end of this cycle
  assign dma_accept = rst_n && s_dma_quad_valid &&
                      ((s_dma_quad_lane_valid & hold_full & ~hold_send) == {`TRI_LINK_LANES{1'b0}});
  assign s_dma_quad_ready = dma_accept;

  integer b;
  always @(*) begin
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      credit_next[b]  = credit_reg[b] + {{(CREDIT_W - 1) {1'b0}}, s_sys_credit[b]} -
                        {{(CREDIT_W - 1) {1'b0}}, dma_take[b]};
      pending_next[b] = pending_reg[b] - {{(PENDING_W - 1) {1'b0}}, rsp_drained[b]};
      if (issue && head_bank == b[`TRI_BANK_W-1:0]) begin
        credit_next[b]  = credit_next[b] - 1'b1;
        pending_next[b] = pending_next[b] + 1'b1;
      end
    end
  end

  // LANE OUTPUT
  // Lane {tile, bank[1:0]} carries the request. The host payload register
  // feeds every lane, and lane l of every tile can carry DMA lane l instead.
  reg [NUM_LANES-1:0] lane_valid_reg;
  reg [NUM_LANES-1:0] lane_valid_next;
  reg [NUM_LANES-1:0] lane_dma_reg;
  reg [NUM_LANES-1:0] lane_dma_next;
  reg [REQ_W-1:0] lane_req_reg;
  reg [`TRI_LINK_LANES*REQ_W-1:0] dma_req_reg;

  integer m;
  always @(*) begin
    lane_valid_next = {NUM_LANES{1'b0}};
    lane_dma_next = {NUM_LANES{1'b0}};
    lane_valid_next[issue_lane] = issue;
    for (m = 0; m < `TRI_LINK_LANES; m = m + 1) begin
      if (hold_send[m]) begin
        lane_dma_next[hold_tile[m]*`TRI_LINK_LANES+m] = 1'b1;
      end
    end
    lane_valid_next = lane_valid_next | lane_dma_next;
  end

  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg      <= 2'd0;
      head_reg       <= 1'b0;
      tail_reg       <= 1'b0;
      lane_valid_reg <= {NUM_LANES{1'b0}};
      lane_dma_reg   <= {NUM_LANES{1'b0}};
      lane_req_reg   <= {REQ_W{1'b0}};
      dma_req_reg    <= {`TRI_LINK_LANES * REQ_W{1'b0}};
      hold_head_reg  <= {`TRI_LINK_LANES{1'b0}};
      entry_reg[0]   <= {ENTRY_W{1'b0}};
      entry_reg[1]   <= {ENTRY_W{1'b0}};
      for (i = 0; i < NUM_BANKS; i = i + 1) begin
        credit_reg[i]  <= CREDIT_INIT;
        pending_reg[i] <= {PENDING_W{1'b0}};
      end
      for (i = 0; i < `TRI_LINK_LANES; i = i + 1) begin
        hold_count_reg[i] <= 2'd0;
      end
    end else begin
      count_reg <= count_reg + {1'b0, buffer_push} - {1'b0, buffer_pop};
      if (buffer_push) begin
        entry_reg[tail_reg] <= {host_is_reg, host_req};
        tail_reg <= !tail_reg;
      end
      if (buffer_pop) begin
        head_reg <= !head_reg;
      end
      lane_valid_reg <= lane_valid_next;
      lane_dma_reg   <= lane_dma_next;
      if (issue) begin
        lane_req_reg <= head_req;
      end
      for (i = 0; i < `TRI_LINK_LANES; i = i + 1) begin
        hold_count_reg[i] <= hold_count_reg[i] +
                             {1'b0, dma_accept && s_dma_quad_lane_valid[i]} -
                             {1'b0, hold_send[i]};
        if (hold_send[i]) begin
          dma_req_reg[i*REQ_W+:REQ_W] <= hold_req[i];
          hold_head_reg[i] <= !hold_head_reg[i];
        end
      end
      for (i = 0; i < NUM_BANKS; i = i + 1) begin
        credit_reg[i]  <= credit_next[i];
        pending_reg[i] <= pending_next[i];
      end
    end
  end

  // Lane register payloads are written only under their valid bit
  always @(posedge clk) begin
    for (i = 0; i < `TRI_LINK_LANES; i = i + 1) begin
      if (dma_accept && s_dma_quad_lane_valid[i]) begin
        hold_tile_reg[i*HOLD_DEPTH+hold_tail[i]] <= s_dma_quad_tile;
        hold_req_reg[i*HOLD_DEPTH+hold_tail[i]]  <= s_dma_quad_req[i*REQ_W+:REQ_W];
      end
    end
  end

  assign s_host_req_ready = rst_n && (count_reg != 2'd2);
  assign m_sys_req_valid = lane_valid_reg;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : gen_lane_out
      assign m_sys_req[lane*REQ_W+:REQ_W] = lane_dma_reg[lane] ?
          dma_req_reg[(lane%`TRI_LINK_LANES)*REQ_W+:REQ_W] : lane_req_reg;
    end
  endgenerate
  assign m_reg_req_valid = head_valid && head_is_reg;
  assign m_reg_req = head_req;

endmodule
