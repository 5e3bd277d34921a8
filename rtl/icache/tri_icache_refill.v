// Refill slots of the instruction cache: one demand miss and one prefetch.
`include "tri_defs.vh"

module tri_icache_refill #(
    parameter LINE_ADDR_W = 27,
    parameter SET_W       = 6
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // allocation
    input  wire                         demand_alloc,
    input  wire [      LINE_ADDR_W-1:0] demand_line,
    input  wire                         prefetch_alloc,
    input  wire [      LINE_ADDR_W-1:0] prefetch_line,
    input  wire                         fence,
    // slot state, index 0 demand and 1 prefetch
    output wire [                  1:0] slot_busy,
    output wire [                  1:0] slot_live,
    output wire [    2*LINE_ADDR_W-1:0] slot_line,
    // line completing with the beat of this cycle
    output wire                         last_beat,
    output wire [            SET_W-1:0] last_beat_set,
    // completed line
    output wire                         fill_valid,
    output wire                         fill_slot,
    output wire                         fill_keep,
    output wire                         fill_err,
    output wire [      LINE_ADDR_W-1:0] fill_line,
    output wire [      `TRI_LINE_W-1:0] fill_data,
    // refill port
    output wire                         m_refill_req_valid,
    input  wire                         m_refill_req_ready,
    output wire [  `TRI_AXI_ADDR_W-1:0] m_refill_req_addr,
    input  wire                         m_refill_rsp_valid,
    input  wire [`TRI_AXI_M_DATA_W-1:0] m_refill_rsp_data,
    input  wire                         m_refill_rsp_last,
    input  wire                         m_refill_rsp_err
);

  localparam SLOTS = 2;
  localparam SLOT_DEMAND = 1'b0;
  localparam SLOT_PREFETCH = 1'b1;
  localparam OFFSET_W = `TRI_AXI_ADDR_W - LINE_ADDR_W;
  localparam BEAT_W = `TRI_AXI_M_DATA_W;
  localparam COUNT_W = 2;

  // SLOT STATE
  reg  [            SLOTS-1:0] busy_reg;
  reg  [            SLOTS-1:0] busy_next;
  reg  [            SLOTS-1:0] issued_reg;
  reg  [            SLOTS-1:0] issued_next;
  reg  [            SLOTS-1:0] noinstall_reg;  // data read before a FENCE.I
  reg  [            SLOTS-1:0] noinstall_next;
  reg  [SLOTS*LINE_ADDR_W-1:0] line_reg;
  reg  [SLOTS*LINE_ADDR_W-1:0] line_next;

  // REQUEST AND RESPONSE ORDER
  reg                          hold_reg;
  reg                          hold_slot_reg;
  reg  [          COUNT_W-1:0] order_count_reg;
  reg  [          COUNT_W-1:0] order_count_next;
  reg                          order_head_reg;
  reg                          order_head_next;

  // BEAT ASSEMBLY
  reg  [           BEAT_W-1:0] beat_low_reg;
  reg                          beat_err_reg;
  reg                          fill_valid_reg;
  reg                          fill_slot_reg;
  reg                          fill_err_reg;
  reg  [      LINE_ADDR_W-1:0] fill_line_reg;
  reg  [      `TRI_LINE_W-1:0] fill_data_reg;

  // REQUEST
  // The demand slot goes first unless a prefetch is already held on the
  // port, because an address must stay stable until it is accepted.
  wire [            SLOTS-1:0] pending = busy_reg & ~issued_reg;
  wire                         request_slot = hold_reg ? hold_slot_reg : ~pending[SLOT_DEMAND];
  wire                         request_accept = m_refill_req_valid & m_refill_req_ready;

  assign m_refill_req_valid = |pending;
  assign m_refill_req_addr  = {line_reg[request_slot*LINE_ADDR_W+:LINE_ADDR_W], {OFFSET_W{1'b0}}};

  // SLOT UPDATE
  wire beat_last = m_refill_rsp_valid & m_refill_rsp_last;
  wire [LINE_ADDR_W-1:0] head_line = line_reg[order_head_reg*LINE_ADDR_W+:LINE_ADDR_W];

  integer slot;
  always @* begin
    busy_next      = busy_reg;
    issued_next    = issued_reg;
    noinstall_next = noinstall_reg;
    line_next      = line_reg;

    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (request_accept && (request_slot == slot[0])) begin
        issued_next[slot] = 1'b1;
      end

      // A request still waiting for acceptance reads memory after the
      // fence, so only issued slots are marked.
      if (fence && issued_reg[slot]) begin
        noinstall_next[slot] = 1'b1;
      end

      if (fill_valid_reg && (fill_slot_reg == slot[0])) begin
        busy_next[slot]      = 1'b0;
        issued_next[slot]    = 1'b0;
        noinstall_next[slot] = 1'b0;
      end
    end

    if (demand_alloc) begin
      busy_next[SLOT_DEMAND]                = 1'b1;
      issued_next[SLOT_DEMAND]              = 1'b0;
      noinstall_next[SLOT_DEMAND]           = 1'b0;
      line_next[0*LINE_ADDR_W+:LINE_ADDR_W] = demand_line;
    end

    if (prefetch_alloc) begin
      busy_next[SLOT_PREFETCH]              = 1'b1;
      issued_next[SLOT_PREFETCH]            = 1'b0;
      noinstall_next[SLOT_PREFETCH]         = 1'b0;
      line_next[1*LINE_ADDR_W+:LINE_ADDR_W] = prefetch_line;
    end
  end

  // ORDER
  // Beats return in request order, so the head is the older issued slot.
  always @* begin
    order_count_next = order_count_reg;
    order_head_next  = order_head_reg;

    if (beat_last) begin
      order_head_next  = ~order_head_reg;
      order_count_next = order_count_next - 1'b1;
    end

    if (request_accept) begin
      if (order_count_next == {COUNT_W{1'b0}}) begin
        order_head_next = request_slot;
      end
      order_count_next = order_count_next + 1'b1;
    end
  end

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg        <= {SLOTS{1'b0}};
      issued_reg      <= {SLOTS{1'b0}};
      noinstall_reg   <= {SLOTS{1'b0}};
      hold_reg        <= 1'b0;
      hold_slot_reg   <= SLOT_DEMAND;
      order_count_reg <= {COUNT_W{1'b0}};
      order_head_reg  <= SLOT_DEMAND;
      beat_err_reg    <= 1'b0;
      fill_valid_reg  <= 1'b0;
      fill_slot_reg   <= SLOT_DEMAND;
      fill_err_reg    <= 1'b0;
    end else begin
      busy_reg        <= busy_next;
      issued_reg      <= issued_next;
      noinstall_reg   <= noinstall_next;
      hold_reg        <= m_refill_req_valid & ~m_refill_req_ready;
      hold_slot_reg   <= request_slot;
      order_count_reg <= order_count_next;
      order_head_reg  <= order_head_next;
      fill_valid_reg  <= beat_last;

      if (m_refill_rsp_valid && !m_refill_rsp_last) begin
        beat_err_reg <= m_refill_rsp_err;
      end

      if (beat_last) begin
        fill_slot_reg <= order_head_reg;
        fill_err_reg  <= beat_err_reg | m_refill_rsp_err;
      end
    end
  end

  // The line address is copied at the last beat, so the fill set reaches the
  // tag state from a register rather than through the slot multiplexer.
  // The slot keeps its line until the fill frees it, so the copy stays equal.
  always @(posedge clk) begin
    line_reg <= line_next;

    if (m_refill_rsp_valid && !m_refill_rsp_last) begin
      beat_low_reg <= m_refill_rsp_data;
    end

    if (beat_last) begin
      fill_line_reg <= head_line;
      fill_data_reg <= {m_refill_rsp_data, beat_low_reg};
    end
  end

  // OUTPUTS
  assign slot_busy     = busy_reg;
  assign slot_live     = busy_reg & ~noinstall_reg;
  assign slot_line     = line_reg;

  assign last_beat     = beat_last;
  assign last_beat_set = head_line[SET_W-1:0];

  assign fill_valid    = fill_valid_reg;
  assign fill_slot     = fill_slot_reg;
  assign fill_keep     = ~noinstall_reg[fill_slot_reg];
  assign fill_err      = fill_err_reg;
  assign fill_line     = fill_line_reg;
  assign fill_data     = fill_data_reg;

endmodule
