// Compare of a probe word against one index register of a held indexed access.
`include "tri_vec_defs.vh"

module tri_vlsu_probe_slice (
    input  wire                         clk,
    input  wire                         load,
    input  wire [                 29:0] probe_word,
    input  wire [                  2:0] count,
    // held access
    input  wire [                 31:0] base,
    input  wire [`TRI_VLSU_GROUP_W-1:0] index_copy,
    input  wire [                  1:0] index_eew_log,
    input  wire [                  1:0] eew_log,
    input  wire [                  2:0] fields,
    input  wire [    `TRI_VEC_VL_W-1:0] vstart,
    input  wire [    `TRI_VEC_VL_W-1:0] evl,
    input  wire                         masked,
    input  wire [        `TRI_VLEN-1:0] mask,
    output wire                         hit
);

  localparam integer VLEN = `TRI_VLEN;
  localparam integer VLW = `TRI_VEC_VL_W;
  localparam integer Bytes = `TRI_VEC_BYTES;

  // The key is the probe word's last byte less the base, taken while the probe is idle. It
  // carries no reset, because it is loaded before every scan.
  reg [31:0] key_reg;

  always @(posedge clk) begin
    if (load) begin
      key_reg <= {probe_word, 2'b11} - base;
    end
  end

  // ELEMENT MATCH
  // An element of len bytes at address a touches word w when 4w + 3 - a lies in [0, len + 2],
  // so one subtraction per element covers the wrap and the fields of a segment.
  wire [VLEN-1:0] slice = index_copy[count*VLEN+:VLEN];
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
      element = {1'b0, count, j[3:0]};
      hit8[j] = element_live(element) && touches({24'd0, slice[j*8+:8]});
    end
    for (j = 0; j < Bytes / 2; j = j + 1) begin
      element  = {2'b00, count, j[2:0]};
      hit16[j] = element_live(element) && touches({16'd0, slice[j*16+:16]});
    end
    for (j = 0; j < Bytes / 4; j = j + 1) begin
      element  = {3'b000, count, j[1:0]};
      hit32[j] = element_live(element) && touches(slice[j*32+:32]);
    end
  end

  assign hit = (index_eew_log == 2'd0) ? |hit8 : (index_eew_log == 2'd1) ? |hit16 : |hit32;

endmodule
