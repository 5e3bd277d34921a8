// Overlap probe of a scalar word against the accesses in flight and the held indexed access.
`include "tri_vec_defs.vh"

module tri_vlsu_probe (
    input  wire                         clk,
    input  wire                         rst_n,
    // indexed access held by the unit
    input  wire                         hold,
    input  wire                         hold_store,
    input  wire                         finishing,
    input  wire [                 31:0] base,
    input  wire [`TRI_VLSU_GROUP_W-1:0] index_copy,
    input  wire [                  3:0] index_regs,
    input  wire [                  1:0] index_eew_log,
    input  wire [                  1:0] eew_log,
    input  wire [                  2:0] fields,
    input  wire [    `TRI_VEC_VL_W-1:0] vstart,
    input  wire [    `TRI_VEC_VL_W-1:0] evl,
    input  wire                         masked,
    input  wire [        `TRI_VLEN-1:0] mask,
    // requests in flight that match the probe word
    input  wire                         flight_hit,
    output wire                         busy,
    // probe from the core
    input  wire                         s_probe_valid,
    input  wire [                 29:0] s_probe_word,
    input  wire                         s_probe_store,
    output wire                         m_probe_done,
    output wire                         m_probe_hit
);

  localparam integer VLEN = `TRI_VLEN;
  localparam integer VLW = `TRI_VEC_VL_W;
  localparam integer Bytes = `TRI_VEC_BYTES;

  // STATES
  localparam [1:0] StateIdle = 2'd0;
  localparam [1:0] StateScan = 2'd1;
  localparam [1:0] StateRest = 2'd2;

  reg  [     1:0] state_reg;
  reg  [     2:0] count_reg;
  reg  [    31:0] key_reg;
  reg             hit_reg;
  reg             flight_reg;
  reg             done_reg;

  // ELEMENT MATCH
  // An element of len bytes at address a touches word w when 4w + 3 - a lies in [0, len + 2],
  // so one subtraction per element covers the wrap and the fields of a segment.
  wire [VLEN-1:0] slice = index_copy[count_reg*VLEN+:VLEN];
  wire [     5:0] span = {2'b00, {1'b0, fields} + 4'd1} << eew_log;
  wire [     5:0] limit = span + 6'd3;

  function automatic element_live(input [VLW-1:0] position);
    begin
      element_live = (position >= vstart) && (position < evl) && (~masked || mask[position[6:0]]);
    end
  endfunction

  function automatic touches(input [31:0] index);
    reg [31:0] distance;
    begin
      distance = key_reg - index;
      touches  = (distance[31:6] == 26'd0) && (distance[5:0] < limit);
    end
  endfunction

  reg     [  Bytes-1:0] hit8;
  reg     [Bytes/2-1:0] hit16;
  reg     [Bytes/4-1:0] hit32;
  reg     [    VLW-1:0] element;
  integer               j;

  always @(*) begin
    for (j = 0; j < Bytes; j = j + 1) begin
      element = {1'b0, count_reg, j[3:0]};
      hit8[j] = element_live(element) && touches({24'd0, slice[j*8+:8]});
    end
    for (j = 0; j < Bytes / 2; j = j + 1) begin
      element  = {2'b00, count_reg, j[2:0]};
      hit16[j] = element_live(element) && touches({16'd0, slice[j*16+:16]});
    end
    for (j = 0; j < Bytes / 4; j = j + 1) begin
      element  = {3'b000, count_reg, j[1:0]};
      hit32[j] = element_live(element) && touches(slice[j*32+:32]);
    end
  end

  wire slice_hit = (index_eew_log == 2'd0) ? |hit8 : (index_eew_log == 2'd1) ? |hit16 : |hit32;
  wire relevant = hold && (s_probe_store || hold_store);
  wire last_slice = ({1'b0, count_reg} + 4'd1 >= index_regs);

  // SCAN
  // One index register is compared per cycle. The rest state skips one cycle after an answer,
  // while the core drops the request it has just had answered. A scan stops without an answer
  // when the probe is withdrawn or the access finishes, because done releases the waiting
  // access, and a probe still held after that is answered as a miss from the idle state. For
  // the same reason no probe is taken or answered in the cycle the unit reports done.
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= StateIdle;
      count_reg <= 3'd0;
      key_reg <= 32'd0;
      hit_reg <= 1'b0;
      flight_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (state_reg)
        StateIdle: begin
          count_reg <= 3'd0;
          key_reg <= {s_probe_word, 2'b11} - base;
          flight_reg <= flight_hit;
          if (s_probe_valid && !finishing) begin
            if (relevant) begin
              state_reg <= StateScan;
            end else begin
              state_reg <= StateRest;
              done_reg  <= 1'b1;
              hit_reg   <= flight_hit;
            end
          end
        end
        StateScan: begin
          count_reg <= count_reg + 3'd1;
          if (!s_probe_valid || !hold || finishing) begin
            state_reg <= StateIdle;
          end else if (slice_hit || last_slice) begin
            state_reg <= StateRest;
            done_reg  <= 1'b1;
            hit_reg   <= slice_hit || flight_reg;
          end
        end
        default: begin
          state_reg <= StateIdle;
        end
      endcase
    end
  end

  assign busy         = (state_reg != StateIdle);
  assign m_probe_done = done_reg;
  assign m_probe_hit  = hit_reg;

endmodule
