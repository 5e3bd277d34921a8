// Tile instruction cache shared by the four fetch ports of a tile.
`include "tri_defs.vh"

module tri_icache #(
    parameter [31:0] WINDOW_BASE = `TRI_WINDOW_BASE_DEFAULT
) (
    input  wire                                           clk,
    input  wire                                           rst_n,
    // fetch ports
    input  wire [                `TRI_CORES_PER_TILE-1:0] s_fetch_req_valid,
    output wire [                `TRI_CORES_PER_TILE-1:0] s_fetch_req_ready,
    input  wire [`TRI_CORES_PER_TILE*`TRI_AXI_ADDR_W-1:0] s_fetch_req_addr,
    output wire [                `TRI_CORES_PER_TILE-1:0] s_fetch_rsp_valid,
    output wire [    `TRI_CORES_PER_TILE*`TRI_LINE_W-1:0] s_fetch_rsp_data,
    output wire [                `TRI_CORES_PER_TILE-1:0] s_fetch_rsp_err,
    input  wire [                `TRI_CORES_PER_TILE-1:0] fence_i,
    output wire [                `TRI_CORES_PER_TILE-1:0] fetch_miss,
    // refill port
    output wire                                           m_refill_req_valid,
    input  wire                                           m_refill_req_ready,
    output wire [                    `TRI_AXI_ADDR_W-1:0] m_refill_req_addr,
    input  wire                                           m_refill_rsp_valid,
    input  wire [                  `TRI_AXI_M_DATA_W-1:0] m_refill_rsp_data,
    input  wire                                           m_refill_rsp_last,
    input  wire                                           m_refill_rsp_err
);

  localparam PORTS = `TRI_CORES_PER_TILE;
  localparam PORT_W = 2;
  localparam ADDR_W = `TRI_AXI_ADDR_W;
  localparam LINE_W = `TRI_LINE_W;
  localparam OFFSET_W = 5;  // 32-byte lines
  localparam SET_W = 6;
  localparam WAY_W = 2;
  localparam LINE_ADDR_W = ADDR_W - OFFSET_W;
  localparam TAG_W = LINE_ADDR_W - SET_W;
  localparam WINDOW_W = ADDR_W - `TRI_WINDOW_OFS_W;
  localparam RAM_ADDR_W = SET_W + WAY_W;
  localparam SLOT_DEMAND = 1'b0;
  localparam SLOT_PREFETCH = 1'b1;

  localparam [WINDOW_W-1:0] WINDOW_PAGE = WINDOW_BASE[ADDR_W-1-:WINDOW_W];

  // PORT STATE
  reg     [            PORTS-1:0] waiting_reg;  // attached to a refill slot
  reg     [            PORTS-1:0] waiting_next;
  reg     [            PORTS-1:0] wait_slot_reg;
  reg     [            PORTS-1:0] wait_slot_next;
  reg     [            PORTS-1:0] parked_reg;  // missed, replays when the demand slot frees
  reg     [            PORTS-1:0] parked_next;
  reg     [PORTS*LINE_ADDR_W-1:0] port_line_reg;
  reg     [PORTS*LINE_ADDR_W-1:0] port_line_next;
  reg     [            PORTS-1:0] ram_rsp_reg;
  reg     [            PORTS-1:0] ram_rsp_next;
  reg     [            PORTS-1:0] fault_rsp_reg;
  reg     [            PORTS-1:0] fault_rsp_next;
  reg     [            PORTS-1:0] miss_reg;
  reg     [            PORTS-1:0] miss_next;
  reg     [           PORT_W-1:0] rr_reg;
  reg     [           PORT_W-1:0] replay_rr_reg;

  // NEXT-LINE CANDIDATE
  reg                             next_line_valid_reg;
  reg     [      LINE_ADDR_W-1:0] next_line_reg;

  // REFILL SLOTS
  wire    [                  1:0] slot_busy;
  wire    [                  1:0] slot_live;
  wire    [    2*LINE_ADDR_W-1:0] slot_line;
  wire                            fill_valid;
  wire                            fill_slot;
  wire                            fill_keep;
  wire                            fill_err;
  wire    [      LINE_ADDR_W-1:0] fill_line;
  wire    [           LINE_W-1:0] fill_data;
  wire                            last_beat;
  wire    [            SET_W-1:0] last_beat_set;

  wire    [      LINE_ADDR_W-1:0] demand_slot_line = slot_line[0*LINE_ADDR_W+:LINE_ADDR_W];
  wire    [      LINE_ADDR_W-1:0] prefetch_slot_line = slot_line[1*LINE_ADDR_W+:LINE_ADDR_W];
  wire                            fence_any = |fence_i;

  // ARBITRATION
  // Replays of parked ports go ahead of new requests and take turns on a
  // pointer of their own, so a parked port waits for the miss in flight and
  // at most three others. The array is left idle in a fill cycle, so a
  // lookup never meets a slot that frees at the end of the same cycle.
  wire    [            PORTS-1:0] eligible_new = s_fetch_req_valid & ~waiting_reg & ~parked_reg;
  wire    [            PORTS-1:0] eligible_replay = parked_reg & {PORTS{~slot_busy[SLOT_DEMAND]}};
  wire                            replay_turn = |eligible_replay;
  wire    [            PORTS-1:0] eligible = replay_turn ? eligible_replay : eligible_new;
  wire    [           PORT_W-1:0] pointer = replay_turn ? replay_rr_reg : rr_reg;
  reg     [            PORTS-1:0] grant;
  reg     [           PORT_W-1:0] grant_port;
  reg     [           PORT_W-1:0] search_port;
  reg                             grant_found;
  wire                            lookup_valid;

  integer                         offset;
  always @* begin
    grant       = {PORTS{1'b0}};
    grant_port  = pointer;
    search_port = pointer;
    grant_found = 1'b0;

    for (offset = 0; offset < PORTS; offset = offset + 1) begin
      search_port = pointer + offset[PORT_W-1:0];
      if (!grant_found && eligible[search_port]) begin
        grant_found = 1'b1;
        grant_port  = search_port;
      end
    end

    grant[grant_port] = grant_found;
  end

  assign lookup_valid = grant_found & rst_n & ~fill_valid;
  assign s_fetch_req_ready = grant & ~parked_reg & {PORTS{lookup_valid}};

  // LOOKUP
  wire [LINE_ADDR_W-1:0] request_line = s_fetch_req_addr[grant_port*ADDR_W+OFFSET_W+:LINE_ADDR_W];
  wire [LINE_ADDR_W-1:0] lookup_line = replay_turn ?
      port_line_reg[grant_port*LINE_ADDR_W+:LINE_ADDR_W] : request_line;
  wire [SET_W-1:0] lookup_set = lookup_line[SET_W-1:0];
  wire [TAG_W-1:0] lookup_tag = lookup_line[LINE_ADDR_W-1:SET_W];
  wire lookup_hit;
  wire [WAY_W-1:0] lookup_way;

  wire match_demand = slot_live[SLOT_DEMAND] & (demand_slot_line == lookup_line);
  wire match_prefetch = slot_live[SLOT_PREFETCH] & (prefetch_slot_line == lookup_line);

  wire lookup_fault = lookup_line[LINE_ADDR_W-1-:WINDOW_W] == WINDOW_PAGE;
  wire lookup_read = ~lookup_fault & lookup_hit;
  wire lookup_miss = ~lookup_fault & ~lookup_hit;
  wire lookup_attach = lookup_miss & (match_demand | match_prefetch);
  wire lookup_allocate = lookup_miss & ~lookup_attach & ~slot_busy[SLOT_DEMAND];
  wire lookup_park = lookup_miss & ~lookup_attach & slot_busy[SLOT_DEMAND];
  wire attach_slot = match_demand ? SLOT_DEMAND : SLOT_PREFETCH;

  wire demand_alloc = lookup_valid & lookup_allocate;

  // NEXT-LINE PREFETCH
  // Every lookup outside the window proposes the following line, which is
  // probed on the second tag port in the next cycle.
  wire [SET_W-1:0] probe_set = next_line_reg[SET_W-1:0];
  wire [TAG_W-1:0] probe_tag = next_line_reg[LINE_ADDR_W-1:SET_W];
  wire probe_hit;
  wire probe_fault = next_line_reg[LINE_ADDR_W-1-:WINDOW_W] == WINDOW_PAGE;
  wire probe_in_flight = (slot_live[SLOT_DEMAND] & (demand_slot_line == next_line_reg)) |
      (slot_live[SLOT_PREFETCH] & (prefetch_slot_line == next_line_reg)) |
      (demand_alloc & (lookup_line == next_line_reg));
  wire prefetch_alloc = next_line_valid_reg & ~probe_fault & ~probe_hit & ~probe_in_flight &
      ~slot_busy[SLOT_PREFETCH];

  // FILL
  // A fill that was marked by FENCE.I neither installs nor answers, and its
  // waiting ports replay. The RAM write of a fill is not gated by a fence in
  // the same cycle, because the flush clears every valid bit at that edge.
  wire fill_deliver = fill_valid & fill_keep;
  wire install_write = fill_deliver & ~fill_err;
  wire [WAY_W-1:0] install_way;

  // PORT UPDATE
  integer port;
  always @* begin
    waiting_next   = waiting_reg;
    wait_slot_next = wait_slot_reg;
    parked_next    = parked_reg;
    port_line_next = port_line_reg;
    ram_rsp_next   = {PORTS{1'b0}};
    fault_rsp_next = {PORTS{1'b0}};
    miss_next      = {PORTS{1'b0}};

    for (port = 0; port < PORTS; port = port + 1) begin
      if (fill_valid && waiting_reg[port] && (wait_slot_reg[port] == fill_slot)) begin
        waiting_next[port] = 1'b0;
        parked_next[port]  = ~fill_keep;
      end

      if (lookup_valid && grant[port]) begin
        ram_rsp_next[port]   = lookup_read;
        fault_rsp_next[port] = lookup_fault;
        waiting_next[port]   = lookup_attach | lookup_allocate;
        wait_slot_next[port] = lookup_attach ? attach_slot : SLOT_DEMAND;
        parked_next[port]    = lookup_park;
        miss_next[port]      = lookup_miss & ~parked_reg[port];
        if (lookup_miss) begin
          port_line_next[port*LINE_ADDR_W+:LINE_ADDR_W] = lookup_line;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg         <= {PORTS{1'b0}};
      wait_slot_reg       <= {PORTS{1'b0}};
      parked_reg          <= {PORTS{1'b0}};
      ram_rsp_reg         <= {PORTS{1'b0}};
      fault_rsp_reg       <= {PORTS{1'b0}};
      miss_reg            <= {PORTS{1'b0}};
      rr_reg              <= {PORT_W{1'b0}};
      replay_rr_reg       <= {PORT_W{1'b0}};
      next_line_valid_reg <= 1'b0;
    end else begin
      waiting_reg         <= waiting_next;
      wait_slot_reg       <= wait_slot_next;
      parked_reg          <= parked_next;
      ram_rsp_reg         <= ram_rsp_next;
      fault_rsp_reg       <= fault_rsp_next;
      miss_reg            <= miss_next;
      next_line_valid_reg <= lookup_valid & ~lookup_fault & ~(&lookup_line);

      if (lookup_valid && replay_turn) begin
        replay_rr_reg <= grant_port + 1'b1;
      end
      if (lookup_valid && !replay_turn) begin
        rr_reg <= grant_port + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    port_line_reg <= port_line_next;
    next_line_reg <= lookup_line + 1'b1;
  end

  // TAGS
  tri_icache_tags #(
      .SET_W(SET_W),
      .TAG_W(TAG_W),
      .WAY_W(WAY_W)
  ) u_tags (
      .clk           (clk),
      .rst_n         (rst_n),
      .lookup_set    (lookup_set),
      .lookup_tag    (lookup_tag),
      .lookup_hit    (lookup_hit),
      .lookup_way    (lookup_way),
      .touch_valid   (lookup_valid & lookup_read),
      .probe_set     (probe_set),
      .probe_tag     (probe_tag),
      .probe_hit     (probe_hit),
      .victim_capture(last_beat),
      .victim_set    (last_beat_set),
      .install_valid (install_write),
      .install_set   (fill_line[SET_W-1:0]),
      .install_tag   (fill_line[LINE_ADDR_W-1:SET_W]),
      .install_way   (install_way),
      .flush         (fence_any)
  );

  // REFILL
  tri_icache_refill #(
      .LINE_ADDR_W(LINE_ADDR_W),
      .SET_W      (SET_W)
  ) u_refill (
      .clk               (clk),
      .rst_n             (rst_n),
      .demand_alloc      (demand_alloc),
      .demand_line       (lookup_line),
      .prefetch_alloc    (prefetch_alloc),
      .prefetch_line     (next_line_reg),
      .fence             (fence_any),
      .slot_busy         (slot_busy),
      .slot_live         (slot_live),
      .slot_line         (slot_line),
      .last_beat         (last_beat),
      .last_beat_set     (last_beat_set),
      .fill_valid        (fill_valid),
      .fill_slot         (fill_slot),
      .fill_keep         (fill_keep),
      .fill_err          (fill_err),
      .fill_line         (fill_line),
      .fill_data         (fill_data),
      .m_refill_req_valid(m_refill_req_valid),
      .m_refill_req_ready(m_refill_req_ready),
      .m_refill_req_addr (m_refill_req_addr),
      .m_refill_rsp_valid(m_refill_rsp_valid),
      .m_refill_rsp_data (m_refill_rsp_data),
      .m_refill_rsp_last (m_refill_rsp_last),
      .m_refill_rsp_err  (m_refill_rsp_err)
  );

  // DATA ARRAY
  wire ram_ce = install_write | (lookup_valid & lookup_read);
  wire [RAM_ADDR_W-1:0] ram_addr = install_write ? {fill_line[SET_W-1:0], install_way} :
      {lookup_set, lookup_way};
  wire [LINE_W-1:0] ram_rd_data;

  tri_sram_256x256 u_data (
      .clk    (clk),
      .ce_in  (ram_ce),
      .we_in  (install_write),
      .addr_in(ram_addr),
      .wd_in  (fill_data),
      .rd_out (ram_rd_data)
  );

  // RESPONSES
  // Every port sees the same RAM output and fill line, and its own valid
  // and error bits pick the one meant for it.
  wire [PORTS-1:0] fill_match;

  genvar rsp_port;
  generate
    for (rsp_port = 0; rsp_port < PORTS; rsp_port = rsp_port + 1) begin : g_rsp
      assign fill_match[rsp_port] = fill_deliver & waiting_reg[rsp_port] &
          (wait_slot_reg[rsp_port] == fill_slot);
      assign s_fetch_rsp_valid[rsp_port] = ram_rsp_reg[rsp_port] | fault_rsp_reg[rsp_port] |
          fill_match[rsp_port];
      assign s_fetch_rsp_err[rsp_port] = fault_rsp_reg[rsp_port] |
          (fill_match[rsp_port] & fill_err);
      assign s_fetch_rsp_data[rsp_port*LINE_W+:LINE_W] = ram_rsp_reg[rsp_port] ? ram_rd_data :
          fill_data;
    end
  endgenerate

  assign fetch_miss = miss_reg;

  // Offset bits of the fetch addresses are not used
  wire [PORTS*OFFSET_W-1:0] unused_offset;

  genvar ofs_port;
  generate
    for (ofs_port = 0; ofs_port < PORTS; ofs_port = ofs_port + 1) begin : g_unused
      assign unused_offset[ofs_port*OFFSET_W+:OFFSET_W] =
          s_fetch_req_addr[ofs_port*ADDR_W+:OFFSET_W];
    end
  endgenerate

endmodule
