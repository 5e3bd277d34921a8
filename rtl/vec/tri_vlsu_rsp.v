// Response side of the vector load-store unit: reorders tagged responses into register writes.
`include "tri_defs.vh"
`include "tri_vec_defs.vh"

module tri_vlsu_rsp (
    input wire clk,
    input wire rst_n,

    // TAG ALLOCATION
    output wire                        alloc_ready,
    output wire [ `TRI_VLSU_TAG_W-1:0] alloc_tag,
    input  wire                        alloc_valid,
    input  wire                        alloc_load,
    input  wire [  `TRI_VEC_REG_W-1:0] alloc_reg,
    input  wire [                 3:0] alloc_reg_offset,
    input  wire [                 1:0] alloc_word_offset,
    input  wire [                 2:0] alloc_bytes,
    input  wire                        alloc_reg_last,
    input  wire [`TRI_VLSU_SLOT_W-1:0] alloc_slot,
    input  wire [                29:0] alloc_addr,

    // RESPONSES
    input wire [           `TRI_VLSU_RSP_LANES-1:0] s_mem_rsp_valid,
    input wire [`TRI_VLSU_RSP_LANES*`TRI_RSP_W-1:0] s_mem_rsp,

    // REGISTER WRITES
    output wire                        m_wr_valid,
    input  wire                        s_wr_grant,
    output wire [  `TRI_VEC_REG_W-1:0] m_wr_reg,
    output wire [       `TRI_VLEN-1:0] m_wr_data,
    output wire [  `TRI_VEC_BYTES-1:0] m_wr_be,
    output wire                        m_wr_last,
    output wire [`TRI_VLSU_SLOT_W-1:0] m_wr_slot,

    // STATUS
    output wire                        store_free_valid,
    output wire [`TRI_VLSU_SLOT_W-1:0] store_free_slot,
    output wire                        empty,
    output wire                        buserr_valid,
    output wire [                31:0] buserr_addr,

    // PROBE
    input  wire [29:0] probe_word,
    input  wire        probe_store,
    output wire        probe_match
);

  localparam TagW = `TRI_VLSU_TAG_W;
  localparam Tags = 1 << TagW;
  localparam Lanes = `TRI_VLSU_RSP_LANES;
  localparam RspW = `TRI_RSP_W;
  localparam DataW = `TRI_DATA_W;
  localparam RegW = `TRI_VEC_REG_W;
  localparam VecBytes = `TRI_VEC_BYTES;
  localparam CountW = TagW + 1;
  localparam [CountW-1:0] CountFull = Tags;
  localparam AddrW = 30;
  localparam SlotW = `TRI_VLSU_SLOT_W;

  // Lane payload: {err, data, tag}
  localparam LaneW = 1 + DataW + TagW;

  // Entry placement: {addr, slot, reg_last, bytes, word_offset, reg_offset, reg, load}
  localparam PlaceW = AddrW + SlotW + 1 + 3 + 2 + 4 + RegW + 1;
  localparam PlaceLoad = 0;
  localparam PlaceReg = 1;
  localparam PlaceRegOffset = PlaceReg + RegW;
  localparam PlaceWordOffset = PlaceRegOffset + 4;
  localparam PlaceBytes = PlaceWordOffset + 2;
  localparam PlaceLast = PlaceBytes + 3;
  localparam PlaceSlot = PlaceLast + 1;
  localparam PlaceAddr = PlaceSlot + SlotW;

  // Entry result: {err, data}
  localparam ResultW = 1 + DataW;

  genvar g;
  genvar l;

  // LANE REGISTERS
  // Responses are registered before they are matched with the entries, so
  // the capture below starts from flops rather than from the crossbar's
  // source compare, which is shared by the four units of a tile.
  reg [Lanes-1:0] lane_valid_reg;
  reg [Lanes*LaneW-1:0] lane_payload_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_valid_reg <= {Lanes{1'b0}};
    end else begin
      lane_valid_reg <= s_mem_rsp_valid;
    end
  end

  generate
    for (l = 0; l < Lanes; l = l + 1) begin : g_lane
      wire [RspW-1:0] rsp = s_mem_rsp[l*RspW+:RspW];

      always @(posedge clk) begin
        if (s_mem_rsp_valid[l]) begin
          lane_payload_reg[l*LaneW+:LaneW] <= {
            rsp[`TRI_RSP_ERR_LSB], rsp[`TRI_RSP_DATA_LSB+:DataW], rsp[`TRI_RSP_TAG_LSB+:TagW]
          };
        end
      end

      wire unused_rsp = &{1'b0, rsp[`TRI_RSP_TAG_LSB+TagW+:`TRI_TAG_W-TagW],
                          rsp[`TRI_RSP_SRC_LSB+:`TRI_SRC_W], rsp[`TRI_RSP_CLS_LSB]};
    end
  endgenerate

  // POINTERS AND COUNT
  reg  [        TagW-1:0] alloc_ptr_reg;
  reg  [        TagW-1:0] head_ptr_reg;
  reg  [      CountW-1:0] count_reg;
  reg                     alloc_ready_reg;
  reg                     empty_reg;

  wire                    alloc_fire = alloc_valid && alloc_ready_reg;

  // ENTRIES
  wire [        Tags-1:0] done;
  wire [        Tags-1:0] match;
  wire [ Tags*PlaceW-1:0] place;
  wire [Tags*ResultW-1:0] result;
  wire                    retire;

  generate
    for (g = 0; g < Tags; g = g + 1) begin : g_entry
      localparam [TagW-1:0] Tag = g;

      reg                   done_reg;
      reg                   used_reg;
      reg     [ PlaceW-1:0] place_reg;
      reg     [ResultW-1:0] result_reg;

      // capture
      reg     [  Lanes-1:0] hit;
      reg     [ResultW-1:0] captured;
      integer               i;
      always @(*) begin
        captured = {ResultW{1'b0}};
        for (i = 0; i < Lanes; i = i + 1) begin
          hit[i]   = lane_valid_reg[i] && (lane_payload_reg[i*LaneW+:TagW] == Tag);
          captured = captured | ({ResultW{hit[i]}} & lane_payload_reg[i*LaneW+TagW+:ResultW]);
        end
      end

      wire capture = |hit;
      wire allocate = alloc_fire && (alloc_ptr_reg == Tag);
      wire release_entry = retire && (head_ptr_reg == Tag);

      always @(posedge clk) begin
        if (!rst_n) begin
          done_reg <= 1'b0;
        end else if (capture) begin
          done_reg <= 1'b1;
        end else if (release_entry) begin
          done_reg <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          used_reg <= 1'b0;
        end else if (allocate) begin
          used_reg <= 1'b1;
        end else if (release_entry) begin
          used_reg <= 1'b0;
        end
      end

      // An entry waiting for its response still has to be performed at its bank.
      assign match[g] = used_reg && !done_reg && (place_reg[PlaceAddr+:AddrW] == probe_word) &&
          (probe_store || !place_reg[PlaceLoad]);

      always @(posedge clk) begin
        if (allocate) begin
          place_reg <= {
            alloc_addr,
            alloc_slot,
            alloc_reg_last,
            alloc_bytes,
            alloc_word_offset,
            alloc_reg_offset,
            alloc_reg,
            alloc_load
          };
        end
        if (capture) begin
          result_reg <= captured;
        end
      end

      assign done[g] = done_reg;
      assign place[g*PlaceW+:PlaceW] = place_reg;
      assign result[g*ResultW+:ResultW] = result_reg;
    end
  endgenerate

  // HEAD ENTRY
  wire [PlaceW-1:0] head_place = place[head_ptr_reg*PlaceW+:PlaceW];
  wire [ResultW-1:0] head_result = result[head_ptr_reg*ResultW+:ResultW];
  wire head_done = done[head_ptr_reg];
  wire head_load = head_place[PlaceLoad];
  wire [RegW-1:0] head_reg = head_place[PlaceReg+:RegW];
  wire [3:0] head_reg_offset = head_place[PlaceRegOffset+:4];
  wire [1:0] head_word_offset = head_place[PlaceWordOffset+:2];
  wire [2:0] head_bytes = head_place[PlaceBytes+:3];
  wire head_last = head_place[PlaceLast];
  wire [SlotW-1:0] head_slot = head_place[PlaceSlot+:SlotW];
  wire [AddrW-1:0] head_addr = head_place[PlaceAddr+:AddrW];
  wire [DataW-1:0] head_data = head_result[DataW-1:0];
  wire head_err = head_result[DataW];

  // RETIREMENT
  // A load leaves through the write register, a store only frees its tag.
  reg wr_valid_reg;

  wire wr_free = !wr_valid_reg || s_wr_grant;
  assign retire = head_done && (!head_load || wr_free);
  wire write_load = retire && head_load;
  wire wr_valid_next = write_load || (wr_valid_reg && !s_wr_grant);

  // placement: register byte j takes word byte (j - reg_offset + word_offset) mod 4
  wire [1:0] rotate = head_word_offset - head_reg_offset[1:0];
  wire [2*DataW-1:0] doubled = {head_data, head_data};
  wire [DataW-1:0] rotated = doubled[{1'b0, rotate, 3'b000}+:DataW];

  wire [3:0] word_be = {head_bytes[2], head_bytes >= 3'd3, head_bytes >= 3'd2, 1'b1};
  wire [VecBytes-1:0] reg_be = {{(VecBytes - 4) {1'b0}}, word_be} << head_reg_offset;

  reg [RegW-1:0] wr_reg_reg;
  reg [`TRI_VLEN-1:0] wr_data_reg;
  reg [VecBytes-1:0] wr_be_reg;
  reg wr_last_reg;
  reg [SlotW-1:0] wr_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg <= 1'b0;
    end else begin
      wr_valid_reg <= wr_valid_next;
    end
  end

  always @(posedge clk) begin
    if (write_load) begin
      wr_reg_reg  <= head_reg;
      wr_data_reg <= {(`TRI_VLEN / DataW) {rotated}};
      wr_be_reg   <= reg_be;
      wr_last_reg <= head_last;
      wr_slot_reg <= head_slot;
    end
  end

  // BUS ERRORS
  reg buserr_valid_reg;
  reg [31:0] buserr_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      buserr_valid_reg <= 1'b0;
    end else begin
      buserr_valid_reg <= retire && head_err;
    end
  end

  always @(posedge clk) begin
    if (retire && head_err) begin
      buserr_addr_reg <= {head_addr, 2'b00};
    end
  end

  // POINTER UPDATE
  wire [CountW-1:0] count_next = count_reg + {{(CountW - 1) {1'b0}}, alloc_fire} -
      {{(CountW - 1) {1'b0}}, retire};

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr_reg   <= {TagW{1'b0}};
      head_ptr_reg    <= {TagW{1'b0}};
      count_reg       <= {CountW{1'b0}};
      alloc_ready_reg <= 1'b0;
      empty_reg       <= 1'b1;
    end else begin
      alloc_ptr_reg   <= alloc_ptr_reg + {{(TagW - 1) {1'b0}}, alloc_fire};
      head_ptr_reg    <= head_ptr_reg + {{(TagW - 1) {1'b0}}, retire};
      count_reg       <= count_next;
      alloc_ready_reg <= (count_next != CountFull);
      empty_reg       <= (count_next == {CountW{1'b0}}) && !wr_valid_next;
    end
  end

  // OUTPUTS
  assign alloc_ready      = alloc_ready_reg;
  assign alloc_tag        = alloc_ptr_reg;
  assign m_wr_valid       = wr_valid_reg;
  assign m_wr_reg         = wr_reg_reg;
  assign m_wr_data        = wr_data_reg;
  assign m_wr_be          = wr_be_reg;
  assign m_wr_last        = wr_last_reg;
  assign m_wr_slot        = wr_slot_reg;
  assign store_free_valid = retire && !head_load;
  assign store_free_slot  = head_slot;
  assign probe_match      = |match;
  assign empty            = empty_reg;
  assign buserr_valid     = buserr_valid_reg;
  assign buserr_addr      = buserr_addr_reg;

endmodule
