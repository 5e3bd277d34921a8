// DMA channel responses: per-bank FIFOs that rebuild read quads in issue order, and write acknowledge counts.
`include "tri_defs.vh"

module tri_dma_rsp #(
    parameter [`TRI_SRC_W-1:0] SOURCE = `TRI_SRC_DMA0
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 reads_expected,

    // ISSUED READS
    input  wire                                 issue,
    input  wire [                          2:0] issue_group,      // bank bits [4:2]
    input  wire [                          3:0] issue_lanes,      // lanes that carry a read
    input  wire [                          1:0] issue_swap,       // word k uses lane k ^ swap
    output wire [               `TRI_NUM_BANKS-1:0] bank_full,
    output wire                                 order_full,
    output wire                                 reads_idle,

    // BANK RESPONSES
    input  wire [           `TRI_NUM_BANKS-1:0] s_sys_rsp_valid,
    input  wire [`TRI_NUM_BANKS*`TRI_RSP_W-1:0] s_sys_rsp,

    // REBUILT QUADS
    output wire                                 m_quad_valid,
    output wire [                        127:0] m_quad_data,
    output wire                                 m_quad_err,

    // WRITE ACKNOWLEDGES
    output wire [                          5:0] ack_count,
    output wire                                 ack_err,
    output wire                                 ack_idle
);

  localparam NUM_BANKS = `TRI_NUM_BANKS;
  localparam RSP_W = `TRI_RSP_W;
  localparam FIFO_DEPTH = 4;
  localparam COUNT_W = 3;
  localparam [COUNT_W-1:0] PENDING_MAX = FIFO_DEPTH;
  localparam ORDER_DEPTH = 32;
  localparam ORDER_W = 5;
  localparam ORDER_ENTRY_W = 9;

  // RESPONSE SELECTION
  reg [NUM_BANKS-1:0] rsp_mine;
  integer b;
  always @(*) begin
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      rsp_mine[b] = s_sys_rsp_valid[b] &&
          (s_sys_rsp[b*RSP_W+`TRI_RSP_SRC_LSB+:`TRI_SRC_W] == SOURCE);
    end
  end

  wire [NUM_BANKS-1:0] read_push = rsp_mine & {NUM_BANKS{reads_expected}};
  wire [NUM_BANKS-1:0] ack_mask = rsp_mine & {NUM_BANKS{!reads_expected}};

  // ORDER FIFO
  reg  [ORDER_ENTRY_W-1:0] order_reg       [0:ORDER_DEPTH-1];
  reg  [      ORDER_W-1:0] order_head_reg;
  reg  [      ORDER_W-1:0] order_tail_reg;
  reg  [        ORDER_W:0] order_count_reg;

  wire [ORDER_ENTRY_W-1:0] order_head = order_reg[order_head_reg];
  wire [              2:0] head_group = order_head[8:6];
  wire [              3:0] head_lanes = order_head[5:2];
  wire [              1:0] head_swap = order_head[1:0];
  wire                     order_valid = (order_count_reg != {(ORDER_W + 1) {1'b0}});

  // BANK FIFOS
  wire [NUM_BANKS-1:0] fifo_nonempty;
  wire [NUM_BANKS*33-1:0] fifo_head;
  reg  [NUM_BANKS-1:0] fifo_pop;
  reg  [NUM_BANKS-1:0] pending_add;

  genvar g;
  generate
    for (g = 0; g < NUM_BANKS; g = g + 1) begin : gen_bank
      reg  [         32:0] entry_reg   [0:FIFO_DEPTH-1];
      reg  [          1:0] write_ptr_reg;
      reg  [          1:0] read_ptr_reg;
      reg  [  COUNT_W-1:0] count_reg;
      reg  [  COUNT_W-1:0] pending_reg;

      wire [COUNT_W-1:0] push_wide = {{(COUNT_W - 1) {1'b0}}, read_push[g]};
      wire [COUNT_W-1:0] pop_wide = {{(COUNT_W - 1) {1'b0}}, fifo_pop[g]};
      wire [COUNT_W-1:0] add_wide = {{(COUNT_W - 1) {1'b0}}, pending_add[g]};

      always @(posedge clk) begin
        if (!rst_n) begin
          write_ptr_reg <= 2'd0;
          read_ptr_reg  <= 2'd0;
          count_reg     <= {COUNT_W{1'b0}};
          pending_reg   <= {COUNT_W{1'b0}};
        end else begin
          write_ptr_reg <= write_ptr_reg + {1'b0, read_push[g]};
          read_ptr_reg  <= read_ptr_reg + {1'b0, fifo_pop[g]};
          count_reg     <= count_reg + push_wide - pop_wide;
          pending_reg   <= pending_reg + add_wide - pop_wide;
        end
      end

      always @(posedge clk) begin
        if (read_push[g]) begin
          entry_reg[write_ptr_reg] <= {
            s_sys_rsp[g*RSP_W+`TRI_RSP_ERR_LSB], s_sys_rsp[g*RSP_W+`TRI_RSP_DATA_LSB+:32]
          };
        end
      end

      assign fifo_nonempty[g] = (count_reg != {COUNT_W{1'b0}});
      assign fifo_head[g*33+:33] = entry_reg[read_ptr_reg];
      assign bank_full[g] = (pending_reg == PENDING_MAX);
    end
  endgenerate

  // QUAD REBUILD
  wire [  3:0] group_nonempty = fifo_nonempty[head_group*4+:4];
  wire [131:0] group_head = fifo_head[head_group*132+:132];
  wire         head_ready = order_valid && ((group_nonempty & head_lanes) == head_lanes);

  reg  [127:0] quad_data;
  reg          quad_err;
  reg  [  1:0] lane;
  integer k;
  always @(*) begin
    quad_err = 1'b0;
    quad_data = 128'd0;
    for (k = 0; k < 4; k = k + 1) begin
      lane = k[1:0] ^ head_swap;
      if (head_lanes[lane]) begin
        quad_data[k*32+:32] = group_head[lane*33+:32];
        quad_err = quad_err | group_head[lane*33+32];
      end
    end
  end

  always @(*) begin
    fifo_pop = {NUM_BANKS{1'b0}};
    if (head_ready) begin
      fifo_pop[head_group*4+:4] = head_lanes;
    end
    pending_add = {NUM_BANKS{1'b0}};
    if (issue) begin
      pending_add[issue_group*4+:4] = issue_lanes;
    end
  end

  reg         out_valid_reg;
  reg [127:0] out_data_reg;
  reg         out_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      order_head_reg  <= {ORDER_W{1'b0}};
      order_tail_reg  <= {ORDER_W{1'b0}};
      order_count_reg <= {(ORDER_W + 1) {1'b0}};
      out_valid_reg   <= 1'b0;
    end else begin
      order_count_reg <= order_count_reg + {{ORDER_W{1'b0}}, issue} - {{ORDER_W{1'b0}}, head_ready};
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
      order_reg[order_tail_reg] <= {issue_group, issue_lanes, issue_swap};
    end
    if (head_ready) begin
      out_data_reg <= quad_data;
      out_err_reg  <= quad_err;
    end
  end

  assign order_full   = (order_count_reg == ORDER_DEPTH[ORDER_W:0]);
  assign reads_idle   = !order_valid && !out_valid_reg;
  assign m_quad_valid = out_valid_reg;
  assign m_quad_data  = out_data_reg;
  assign m_quad_err   = out_err_reg;

  // ACKNOWLEDGE COUNT
  // Up to 32 acknowledges arrive per cycle, so they are registered and counted in the next cycle.
  reg [NUM_BANKS-1:0] ack_mask_reg;
  reg                 ack_err_reg;
  reg [          5:0] ack_count_reg;
  reg                 ack_err_out_reg;
  reg [          5:0] ack_sum;
  reg                 ack_err_any;

  always @(*) begin
    ack_sum = 6'd0;
    ack_err_any = 1'b0;
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      ack_sum = ack_sum + {5'd0, ack_mask_reg[b]};
      ack_err_any = ack_err_any | (ack_mask[b] && s_sys_rsp[b*RSP_W+`TRI_RSP_ERR_LSB]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_mask_reg    <= {NUM_BANKS{1'b0}};
      ack_err_reg     <= 1'b0;
      ack_count_reg   <= 6'd0;
      ack_err_out_reg <= 1'b0;
    end else begin
      ack_mask_reg    <= ack_mask;
      ack_err_reg     <= ack_err_any;
      ack_count_reg   <= ack_sum;
      ack_err_out_reg <= ack_err_reg;
    end
  end

  assign ack_count = ack_count_reg;
  assign ack_err   = ack_err_out_reg;
  assign ack_idle  = (ack_mask_reg == {NUM_BANKS{1'b0}}) && (ack_count_reg == 6'd0);

endmodule
