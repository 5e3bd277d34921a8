// Element walker of the vector load-store unit, which steps through the elements of one access.
`include "tri_vec_defs.vh"

module tri_vlsu_walk (
    input  wire                         clk,
    input  wire                         rst_n,
    // instruction, held while it runs
    input  wire                         launch,
    input  wire                         launch_direct,
    input  wire                         launch_pending,
    input  wire [                 31:0] launch_addr,
    input  wire [    `TRI_VEC_VL_W-1:0] launch_elem,
    input  wire                         kill,
    input  wire [                 31:0] base,
    input  wire [                 31:0] element_stride,
    input  wire [    `TRI_VEC_VL_W-1:0] vstart,
    input  wire [    `TRI_VEC_VL_W-1:0] evl,
    input  wire                         store,
    input  wire                         masked,
    input  wire                         indexed,
    input  wire                         packing,
    input  wire [                  2:0] fields,
    input  wire [                  1:0] eew_log,
    input  wire [                  1:0] index_eew_log,
    input  wire [                  1:0] field_regs_log,
    // start address from the setup, for vstart above 0
    input  wire                         setup_ready,
    input  wire [                 31:0] setup_addr,
    // operand copies
    input  wire [        `TRI_VLEN-1:0] mask,
    input  wire                         mask_valid,
    input  wire [`TRI_VLSU_GROUP_W-1:0] index_copy,
    input  wire [                  7:0] index_valid,
    input  wire [                  7:0] data_valid,
    // step
    input  wire                         step_allowed,
    input  wire                         issue_ready,
    output wire                         step_fire,
    output wire                         step_valid,
    output wire [                 31:0] step_addr,
    output wire [                 31:0] step_first_addr,
    output wire [    `TRI_VEC_VL_W-1:0] step_first_elem,
    output wire [                  2:0] step_reg,
    output wire [                  3:0] step_reg_offset,
    output wire [                  3:0] step_rotate,
    output wire [                  2:0] step_bytes,
    output wire [                  3:0] step_be,
    output wire                         step_reg_last,
    output wire                         seq_done,
    output wire                         seq_last
);

  localparam integer VLEN = `TRI_VLEN;
  localparam integer VLW = `TRI_VEC_VL_W;

  // SEQUENCER STATE
  reg pending_reg;
  reg s_valid_reg;
  reg [VLW-1:0] s_elem_reg;
  reg [2:0] s_field_reg;
  reg [31:0] s_addr_reg;
  reg [31:0] s_elem_addr_reg;

  // INDEX LOOKUP
  // The address of the element after the current one (or of vstart before the first step) is
  // added from the index copy, so an indexed element costs no extra cycle.
  wire [VLW-1:0] target_elem = pending_reg ? vstart : s_elem_reg + {{(VLW - 1) {1'b0}}, 1'b1};
  wire [8:0] index_pos = {1'b0, target_elem} << index_eew_log;
  wire [2:0] index_reg = index_pos[6:4];
  wire [VLEN-1:0] index_word = index_copy[index_reg*VLEN+:VLEN];
  wire [VLEN-1:0] index_shift = index_word >> {index_pos[3:0], 3'b000};
  wire [     31:0] index_value = (index_eew_log == 2'd0) ? {24'd0, index_shift[7:0]} :
                                 (index_eew_log == 2'd1) ? {16'd0, index_shift[15:0]} :
                                 index_shift[31:0];
  wire [31:0] index_addr = base + index_value;
  wire index_ready = index_valid[index_reg];

  // MASK WINDOW
  wire [8:0] elem_pos = {1'b0, s_elem_reg} << eew_log;
  wire [3:0] reg_offset = elem_pos[3:0];
  wire [VLEN+3:0] mask_wide = {4'b0000, mask};
  wire [3:0] window = masked ? mask_wide[s_elem_reg+:4] : 4'b1111;
  wire [8:0] evl_left = {1'b0, evl} - {1'b0, s_elem_reg};

  // PACKED STEP
  // A packed step covers the elements from the current one to the end of the word, the end of
  // the register or evl. A load stops at the first element whose mask differs, so that it
  // writes one contiguous run of bytes, and a store sends every active byte of the word.
  wire [2:0] word_room = (3'd4 - {1'b0, s_addr_reg[1:0]}) >> eew_log;
  wire [4:0] reg_room = (5'd16 - {1'b0, reg_offset}) >> eew_log;
  reg [2:0] room;
  reg [2:0] run;
  reg [3:0] room_bits;
  integer e;

  always @(*) begin
    room = word_room;
    if (reg_room < {2'b00, room}) begin
      room = reg_room[2:0];
    end
    if (evl_left < {6'd0, room}) begin
      room = evl_left[2:0];
    end
    room_bits = 4'b0000;
    for (e = 0; e < 4; e = e + 1) begin
      if (e < room) begin
        room_bits[e] = 1'b1;
      end
    end
    run = 3'd1;
    for (e = 1; e < 4; e = e + 1) begin
      if ((e < room) && (run == e[2:0]) && (window[e] == window[0])) begin
        run = run + 3'd1;
      end
    end
  end

  wire [2:0] packed_count = store ? room : run;
  wire [3:0] packed_active = store ? (window & room_bits) :
                             (window[0] ? (room_bits & ~(4'b1111 << run)) : 4'b0000);

  // ELEMENT STEP
  wire elem_active = window[0];
  wire [2:0] field_base = s_field_reg << field_regs_log;
  wire field_last = (s_field_reg == fields) || ~elem_active;

  // STEP FIELDS
  reg [3:0] active_bits;
  reg [3:0] byte_bits;
  reg [1:0] first_index;

  always @(*) begin
    active_bits = packing ? packed_active : {3'b000, elem_active};
    case (eew_log)
      2'd0:    byte_bits = active_bits;
      2'd1:    byte_bits = {{2{active_bits[1]}}, {2{active_bits[0]}}};
      default: byte_bits = {4{active_bits[0]}};
    endcase
    first_index = 2'd0;
    for (e = 3; e >= 0; e = e - 1) begin
      if (active_bits[e]) begin
        first_index = e[1:0];
      end
    end
  end

  wire [2:0] elem_count = packing ? packed_count : 3'd1;
  wire [4:0] count_bytes = {2'b00, elem_count} << eew_log;
  wire [3:0] first_byte = {2'b00, first_index} << eew_log;
  wire has_request = |active_bits;
  wire [2:0] rel_reg = packing ? elem_pos[6:4] : field_base + elem_pos[6:4];
  wire [4:0] reg_end = {1'b0, reg_offset} + count_bytes;

  // NEXT STEP
  wire next_elem = packing || field_last;
  wire [VLW-1:0] elem_after = s_elem_reg + {{(VLW - 3) {1'b0}}, elem_count};
  wire last_step = next_elem && (elem_after >= evl);
  wire data_ready = ~store || ~has_request || data_valid[rel_reg];
  wire next_ready = ~indexed || ~next_elem || last_step || index_ready;
  wire mask_ready = ~masked || mask_valid;

  wire fire = s_valid_reg && ~kill && step_allowed && mask_ready && next_ready &&
      (~has_request || (issue_ready && data_ready));

  wire [31:0] field_addr = s_addr_reg + {29'd0, count_bytes[2:0]};
  wire [31:0] stride_addr = s_elem_addr_reg + element_stride;
  wire [31:0] packed_addr = s_addr_reg + {27'd0, count_bytes};
  wire [31:0] following_addr = packing ? packed_addr : ~field_last ? field_addr :
                               indexed ? index_addr : stride_addr;

  // A plain access starting at element 0 loads its first step when the instruction is accepted.
  // The first step of an indexed access waits for its index, and one starting past element 0
  // waits for the start address of the setup.
  wire load_first = pending_reg && ~kill && (indexed ? index_ready : setup_ready);
  wire [31:0] first_addr = indexed ? index_addr : setup_addr;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg     <= 1'b0;
      s_valid_reg     <= 1'b0;
      s_elem_reg      <= {VLW{1'b0}};
      s_field_reg     <= 3'd0;
      s_addr_reg      <= 32'd0;
      s_elem_addr_reg <= 32'd0;
    end else if (launch) begin
      pending_reg     <= launch_pending;
      s_valid_reg     <= launch_direct;
      s_elem_reg      <= launch_elem;
      s_field_reg     <= 3'd0;
      s_addr_reg      <= launch_addr;
      s_elem_addr_reg <= launch_addr;
    end else if (kill) begin
      pending_reg <= 1'b0;
      s_valid_reg <= 1'b0;
    end else if (load_first) begin
      pending_reg     <= 1'b0;
      s_valid_reg     <= 1'b1;
      s_elem_reg      <= vstart;
      s_field_reg     <= 3'd0;
      s_addr_reg      <= first_addr;
      s_elem_addr_reg <= first_addr;
    end else if (fire) begin
      if (last_step) begin
        s_valid_reg <= 1'b0;
      end else if (next_elem) begin
        s_elem_reg      <= elem_after;
        s_field_reg     <= 3'd0;
        s_addr_reg      <= following_addr;
        s_elem_addr_reg <= following_addr;
      end else begin
        s_field_reg <= s_field_reg + 3'd1;
        s_addr_reg  <= following_addr;
      end
    end
  end

  // OUTPUTS
  assign step_fire       = fire;
  assign step_valid      = fire && has_request;
  assign step_addr       = s_addr_reg;
  assign step_first_addr = {s_addr_reg[31:2], s_addr_reg[1:0] + first_byte[1:0]};
  assign step_first_elem = s_elem_reg + {{(VLW - 2) {1'b0}}, first_index};
  assign step_reg        = rel_reg;
  assign step_reg_offset = reg_offset + first_byte;
  assign step_rotate     = reg_offset - {2'b00, s_addr_reg[1:0]};
  assign step_bytes      = packing ? (count_bytes[2:0] - first_byte[2:0]) : (3'd1 << eew_log);
  assign step_be         = byte_bits << s_addr_reg[1:0];
  assign step_reg_last   = (reg_end == 5'd16) || (elem_after >= evl);
  assign seq_done        = ~pending_reg && ~s_valid_reg;
  assign seq_last        = fire && last_step;

  /* verilator lint_off UNUSEDSIGNAL */  // positions stay below 128 bytes
  wire unused_walk = ^{elem_pos[8:7], index_pos[8:7], evl_left[8:3], reg_room[4:3],
                       index_shift[VLEN-1:32], count_bytes[4:3], first_byte[3]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
