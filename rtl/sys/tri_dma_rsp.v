// DMA channel responses: read words collected by tag into quads in issue order, and write acknowledge counts.
`include "tri_defs.vh"

module tri_dma_rsp #(
    parameter [`TRI_SRC_W-1:0] SOURCE = `TRI_SRC_DMA0
) (
    input wire clk,
    input wire rst_n,

    // ISSUED READS
    input  wire       issue,
    input  wire [2:0] issue_group,  // bank bits [4:2], the read tag
    input  wire [3:0] issue_lanes,  // lanes that carry a read
    input  wire [1:0] issue_swap,   // word k uses lane k ^ swap
    input  wire       issue_desc,   // descriptor quad
    output wire [7:0] group_busy,
    output wire       reads_idle,

    // BANK RESPONSES
    input wire [           `TRI_NUM_BANKS-1:0] s_sys_rsp_valid,
    input wire [`TRI_NUM_BANKS*`TRI_RSP_W-1:0] s_sys_rsp,

    // REBUILT QUADS
    output wire         m_quad_valid,
    output wire [127:0] m_quad_data,
    output wire         m_quad_err,
    output wire         m_quad_desc,

    // WRITE ACKNOWLEDGES
    output wire [17:0] ack_count,   // per descriptor slot
    output wire [ 2:0] ack_err,
    output wire        status_ack,
    output wire        ack_idle
);

  localparam NUM_BANKS = `TRI_NUM_BANKS;
  localparam NUM_GROUPS = 8;
  localparam RSP_W = `TRI_RSP_W;
  localparam ORDER_W = 3;
  localparam ORDER_ENTRY_W = 10;
  localparam WORD_W = 33;  // error flag and data

  // RESPONSE SELECTION
  // Read tags are the bank group of the quad, with the top two bits clear.
  reg [NUM_BANKS-1:0] rsp_mine;
  reg [NUM_BANKS-1:0] rsp_read;
  integer b;
  always @(*) begin
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      rsp_mine[b] = s_sys_rsp_valid[b] &&
          (s_sys_rsp[b*RSP_W+`TRI_RSP_SRC_LSB+:`TRI_SRC_W] == SOURCE);
      rsp_read[b] = (s_sys_rsp[b*RSP_W+`TRI_RSP_TAG_LSB+3+:2] == 2'b00);
    end
  end

  wire [NUM_BANKS-1:0] read_push = rsp_mine & rsp_read;
  wire [NUM_BANKS-1:0] ack_mask = rsp_mine & ~rsp_read;

  // ORDER FIFO
  // At most one read per group is in flight, so eight entries never fill up.
  reg [ORDER_ENTRY_W-1:0] order_reg[0:NUM_GROUPS-1];
  reg [ORDER_W-1:0] order_head_reg;
  reg [ORDER_W-1:0] order_tail_reg;
  reg [NUM_GROUPS-1:0] busy_reg;

  wire [ORDER_ENTRY_W-1:0] order_head = order_reg[order_head_reg];
  wire head_desc = order_head[9];
  wire [2:0] head_group = order_head[8:6];
  wire [3:0] head_lanes = order_head[5:2];
  wire [1:0] head_swap = order_head[1:0];
  wire order_valid = busy_reg[head_group];

  // WORD BUFFER
  // One word per bank with a valid bit. A bank's word belongs to the single
  // read in flight to its group, so responses are written where they land.
  reg [WORD_W-1:0] word_reg[0:NUM_BANKS-1];
  reg [NUM_BANKS-1:0] valid_reg;
  wire [3:0] head_valid = valid_reg[head_group*4+:4];
  wire head_ready = order_valid && ((head_valid & head_lanes) == head_lanes);

  always @(posedge clk) begin
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      if (read_push[b]) begin
        word_reg[b] <= {
          s_sys_rsp[b*RSP_W+`TRI_RSP_ERR_LSB], s_sys_rsp[b*RSP_W+`TRI_RSP_DATA_LSB+:32]
        };
      end
    end
  end

  reg [NUM_BANKS-1:0] pop_mask;
  always @(*) begin
    pop_mask = {NUM_BANKS{1'b0}};
    if (head_ready) begin
      pop_mask[head_group*4+:4] = 4'hF;
    end
  end

  // QUAD REBUILD
  reg     [     127:0] quad_data;
  reg                  quad_err;
  reg     [       1:0] lane;
  reg     [WORD_W-1:0] lane_word;
  integer              k;
  always @(*) begin
    quad_err  = 1'b0;
    quad_data = 128'd0;
    for (k = 0; k < 4; k = k + 1) begin
      lane = k[1:0] ^ head_swap;
      lane_word = word_reg[{head_group, lane}];
      if (head_lanes[lane]) begin
        quad_data[k*32+:32] = lane_word[31:0];
        quad_err = quad_err | lane_word[32];
      end
    end
  end

  reg                  out_valid_reg;
  reg [         127:0] out_data_reg;
  reg                  out_err_reg;
  reg                  out_desc_reg;

  reg [NUM_GROUPS-1:0] issue_mask;
  reg [NUM_GROUPS-1:0] done_mask;
  always @(*) begin
    issue_mask = {NUM_GROUPS{1'b0}};
    done_mask  = {NUM_GROUPS{1'b0}};
    if (issue) begin
      issue_mask[issue_group] = 1'b1;
    end
    if (head_ready) begin
      done_mask[head_group] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      order_head_reg <= {ORDER_W{1'b0}};
      order_tail_reg <= {ORDER_W{1'b0}};
      busy_reg       <= {NUM_GROUPS{1'b0}};
      valid_reg      <= {NUM_BANKS{1'b0}};
      out_valid_reg  <= 1'b0;
    end else begin
      busy_reg  <= (busy_reg & ~done_mask) | issue_mask;
      valid_reg <= (valid_reg & ~pop_mask) | read_push;
      if (issue) begin
        order_tail_reg <= order_tail_reg + 1'b1;
      end
      if (head_ready) begin
        order_head_reg <= order_head_reg + 1'b1;
      end
      out_valid_reg <= head_ready;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      order_reg[order_tail_reg] <= {issue_desc, issue_group, issue_lanes, issue_swap};
    end
    if (head_ready) begin
      out_data_reg <= quad_data;
      out_err_reg  <= quad_err;
      out_desc_reg <= head_desc;
    end
  end

  assign group_busy   = busy_reg;
  assign reads_idle   = (busy_reg == {NUM_GROUPS{1'b0}}) && !out_valid_reg;
  assign m_quad_valid = out_valid_reg;
  assign m_quad_data  = out_data_reg;
  assign m_quad_err   = out_err_reg;
  assign m_quad_desc  = out_desc_reg;

  // ACKNOWLEDGE COUNTS
  // A data write is tagged with its descriptor slot, the status write with
  // its own kind. Up to 32 acknowledges arrive per cycle, so they are
  // registered and counted per slot in the next cycle.
  localparam NUM_SLOTS = 3;

  reg [NUM_BANKS-1:0] slot_mask      [0:NUM_SLOTS-1];
  reg [NUM_BANKS-1:0] slot_mask_reg  [0:NUM_SLOTS-1];
  reg [NUM_SLOTS-1:0] slot_err;
  reg [NUM_SLOTS-1:0] slot_err_reg;
  reg [NUM_SLOTS-1:0] slot_err_out_reg;
  reg [          5:0] slot_sum       [0:NUM_SLOTS-1];
  reg [          5:0] slot_count_reg [0:NUM_SLOTS-1];
  reg                 status_seen;
  reg                 status_seen_reg;
  reg                 status_ack_reg;
  integer s;

  always @(*) begin
    status_seen = 1'b0;
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin
      slot_mask[s] = {NUM_BANKS{1'b0}};
      slot_err[s]  = 1'b0;
      slot_sum[s]  = 6'd0;
    end
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      if (ack_mask[b]) begin
        if (s_sys_rsp[b*RSP_W+`TRI_RSP_TAG_LSB+3+:2] == 2'b10) begin
          status_seen = 1'b1;
        end else begin
          for (s = 0; s < NUM_SLOTS; s = s + 1) begin
            if (s_sys_rsp[b*RSP_W+`TRI_RSP_TAG_LSB+:2] == s[1:0]) begin
              slot_mask[s][b] = 1'b1;
              slot_err[s] = slot_err[s] | s_sys_rsp[b*RSP_W+`TRI_RSP_ERR_LSB];
            end
          end
        end
      end
    end
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        slot_sum[s] = slot_sum[s] + {5'd0, slot_mask_reg[s][b]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < NUM_SLOTS; s = s + 1) begin
        slot_mask_reg[s]  <= {NUM_BANKS{1'b0}};
        slot_count_reg[s] <= 6'd0;
      end
      slot_err_reg     <= {NUM_SLOTS{1'b0}};
      slot_err_out_reg <= {NUM_SLOTS{1'b0}};
      status_seen_reg  <= 1'b0;
      status_ack_reg   <= 1'b0;
    end else begin
      for (s = 0; s < NUM_SLOTS; s = s + 1) begin
        slot_mask_reg[s]  <= slot_mask[s];
        slot_count_reg[s] <= slot_sum[s];
      end
      slot_err_reg     <= slot_err;
      slot_err_out_reg <= slot_err_reg;
      status_seen_reg  <= status_seen;
      status_ack_reg   <= status_seen_reg;
    end
  end

  genvar n;
  generate
    for (n = 0; n < NUM_SLOTS; n = n + 1) begin : gen_ack
      assign ack_count[n*6+:6] = slot_count_reg[n];
    end
  endgenerate

  assign ack_err = slot_err_out_reg;
  assign status_ack = status_ack_reg;
  assign ack_idle = (slot_mask_reg[0] == {NUM_BANKS{1'b0}}) &&
                    (slot_mask_reg[1] == {NUM_BANKS{1'b0}}) &&
                    (slot_mask_reg[2] == {NUM_BANKS{1'b0}}) &&
                    (slot_count_reg[0] == 6'd0) && (slot_count_reg[1] == 6'd0) &&
                    (slot_count_reg[2] == 6'd0) && !status_seen_reg;

  wire unused_head = |order_head;

endmodule
