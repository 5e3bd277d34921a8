// DMA staging buffer: reserved source beats in order, realigned into destination beats.
module tri_dma_stage #(
    parameter DEPTH = 64,
    parameter ADDR_W = 6
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         drain,
    input  wire         discard,  // drop the head of the quad FIFO

    // RESERVATION AND FILL
    input  wire         reserve,
    input  wire [  4:0] reserve_beats,
    output wire [ADDR_W:0] space,
    output wire         empty,
    input  wire         push,
    input  wire [127:0] push_data,
    input  wire [  1:0] push_err,

    // DESTINATION WALKER
    input  wire         dest_valid,
    input  wire         dest_first,
    input  wire         dest_last,
    input  wire [  3:0] dest_first_byte,
    input  wire [  3:0] dest_last_byte,
    input  wire [ 27:0] dest_beat,
    input  wire [  3:0] source_first_byte,
    input  wire [ 15:0] row_bytes_m1,
    input  wire [  2:0] dest_tag,  // direction and descriptor slot
    output wire         dest_step,

    // ERROR IN TRANSFER ORDER
    output wire         error_valid,
    output wire [  1:0] error_kind,

    // DESTINATION BEATS
    output wire         m_valid,
    input  wire         m_ready,
    output wire [127:0] m_data,
    output wire [ 15:0] m_strb,
    output wire [ 27:0] m_beat,
    output wire [  2:0] m_tag,
    output wire [  2:0] held_slots,  // slots with a built beat not yet taken
    output wire         held,
    output wire         filled  // every reserved beat readable
);

  localparam COUNT_W = ADDR_W + 1;
  localparam [COUNT_W-1:0] CAPACITY = DEPTH;
  localparam [1:0] ERR_NONE = 2'd0;
  // Three entries are the fewest that keep one beat per cycle with the
  // launch decided on registered counts
  localparam QUAD_DEPTH = 3;
  localparam [1:0] QUAD_LAST = QUAD_DEPTH - 1;
  localparam BEAT_W = 3 + 28 + 16 + 128;

  // FIFO STATE
  reg  [ ADDR_W-1:0] head_reg;
  reg  [ ADDR_W-1:0] tail_reg;
  reg  [COUNT_W-1:0] count_reg;  // beats readable from the macros
  reg                push_reg;  // beat written at the last edge, readable one cycle later
  reg  [COUNT_W-1:0] reserved_reg;  // beats present or on their way

  wire [        127:0] head_data;
  wire [          1:0] head_err;
  wire [        127:0] next_data;
  wire [          1:0] next_err;
  wire [ ADDR_W-1:0] head_next;

  // The entries are read at the head of the next cycle and come out
  // registered, so the realigner sees the head entry and the one after it.
  tri_dma_buffer #(
      .ADDR_W(ADDR_W)
  ) u_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear_err     (drain),
      .write_enable  (push),
      .write_addr    (tail_reg),
      .write_data    (push_data),
      .write_err     (push_err),
      .read_addr     (head_next),
      .read_data     (head_data),
      .read_err      (head_err),
      .read_data_next(next_data),
      .read_err_next (next_err)
  );

  // WINDOW SELECTION
  // When the source row starts later in its beat than the destination row,
  // the first destination beat takes only the head as its upper half.
  wire [ 3:0] shift = source_first_byte - dest_first_byte;
  wire        lead = dest_first && (source_first_byte < dest_first_byte);
  wire [16:0] row_span = {1'b0, row_bytes_m1} + {13'd0, source_first_byte};
  wire [12:0] row_source_beats = row_span[16:4] + 13'd1;

  reg  [12:0] source_left_reg;
  wire [12:0] source_left = dest_first ? row_source_beats : source_left_reg;
  // Equal offsets copy beat for beat, so the next beat is not waited for
  wire        need_two = !lead && (source_left > 13'd1) && (shift != 4'd0);
  wire        have = need_two ? (count_reg > {{(COUNT_W - 1) {1'b0}}, 1'b1}) :
                                (count_reg != {COUNT_W{1'b0}});

  wire [127:0] low_half = lead ? 128'd0 : head_data;
  wire [127:0] high_half = lead ? head_data : next_data;
  wire [  1:0] low_err = lead ? ERR_NONE : head_err;
  wire [  1:0] high_err = lead ? head_err : (need_two ? next_err : ERR_NONE);
  wire [  1:0] window_err = (low_err != ERR_NONE) ? low_err : high_err;

  // FUNNEL SHIFT
  wire [255:0] window = {high_half, low_half};
  wire [255:0] shifted = window >> {shift, 3'b000};

  // STROBES
  wire [ 3:0] strb_low = dest_first ? dest_first_byte : 4'd0;
  wire [ 3:0] strb_high = dest_last ? dest_last_byte : 4'hF;
  reg  [15:0] strb;
  integer p;
  always @(*) begin
    for (p = 0; p < 16; p = p + 1) begin
      strb[p] = (p[3:0] >= strb_low) && (p[3:0] <= strb_high);
    end
  end

  // ADVANCE
  reg          out_valid_reg;
  reg  [127:0] out_data_reg;
  reg  [ 15:0] out_strb_reg;
  reg  [ 27:0] out_beat_reg;
  reg  [  2:0] out_tag_reg;

  // QUAD FIFO STATE
  reg  [BEAT_W-1:0] quad_entry_reg[0:QUAD_DEPTH-1];
  reg  [       1:0] quad_head_reg;
  reg  [       1:0] quad_tail_reg;
  reg  [       1:0] quad_count_reg;

  // A beat is built only when the realignment register and the FIFO leave an
  // entry free by their registered state, so nothing that takes beats from
  // the FIFO reaches the macro read address.
  wire         out_free = ({1'b0, quad_count_reg} + {2'b00, out_valid_reg}) <
                          QUAD_DEPTH[2:0];
  wire         fire = !drain && dest_valid && have && out_free;
  wire         fire_error = fire && (window_err != ERR_NONE);
  wire         fire_good = fire && !fire_error;

  wire [  1:0] pop_row = dest_last ? source_left[1:0] : (lead ? 2'd0 : 2'd1);
  wire [  1:0] pop_drain = (count_reg > {{(COUNT_W - 1) {1'b0}}, 1'b1}) ? 2'd2 :
                           (count_reg != {COUNT_W{1'b0}}) ? 2'd1 : 2'd0;
  wire [  1:0] pop = drain ? pop_drain : (fire_good ? pop_row : 2'd0);

  wire [COUNT_W-1:0] pop_wide = {{(COUNT_W - 2) {1'b0}}, pop};
  wire [COUNT_W-1:0] push_wide = {{(COUNT_W - 1) {1'b0}}, push_reg};
  assign head_next = head_reg + pop_wide[ADDR_W-1:0];

  wire [COUNT_W-1:0] reserve_wide = reserve ? {{(COUNT_W - 5) {1'b0}}, reserve_beats} :
                                              {COUNT_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg        <= {ADDR_W{1'b0}};
      tail_reg        <= {ADDR_W{1'b0}};
      count_reg       <= {COUNT_W{1'b0}};
      push_reg        <= 1'b0;
      reserved_reg    <= {COUNT_W{1'b0}};
      source_left_reg <= 13'd0;
      out_valid_reg   <= 1'b0;
    end else begin
      head_reg     <= head_next;
      tail_reg     <= tail_reg + {{(ADDR_W - 1) {1'b0}}, push};
      push_reg     <= push;
      count_reg    <= count_reg + push_wide - pop_wide;
      reserved_reg <= reserved_reg + reserve_wide - pop_wide;
      if (fire_good) begin
        source_left_reg <= source_left - {11'd0, pop_row};
      end
      out_valid_reg <= fire_good;
    end
  end

  // QUAD FIFO
  // The realignment register moves on in the cycle after the beat is built.
  // A discard drops the head like a take.
  wire            quad_valid = (quad_count_reg != 2'd0);
  wire            quad_push = out_valid_reg;
  wire            quad_pop = quad_valid && (m_ready || discard);
  wire [BEAT_W-1:0] quad_head = quad_entry_reg[quad_head_reg];

  function automatic [1:0] quad_next;
    input [1:0] index;
    quad_next = (index == QUAD_LAST) ? 2'd0 : index + 2'd1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      quad_head_reg  <= 2'd0;
      quad_tail_reg  <= 2'd0;
      quad_count_reg <= 2'd0;
    end else begin
      quad_count_reg <= quad_count_reg + {1'b0, quad_push} - {1'b0, quad_pop};
      if (quad_push) begin
        quad_tail_reg <= quad_next(quad_tail_reg);
      end
      if (quad_pop) begin
        quad_head_reg <= quad_next(quad_head_reg);
      end
    end
  end

  always @(posedge clk) begin
    if (quad_push) begin
      quad_entry_reg[quad_tail_reg] <= {out_tag_reg, out_beat_reg, out_strb_reg, out_data_reg};
    end
  end

  // Slots of the beats built and not yet taken
  reg [2:0] held_mask;
  integer q;
  always @(*) begin
    held_mask = {3{1'b0}};
    if (out_valid_reg) begin
      held_mask[out_tag_reg[1:0]] = 1'b1;
    end
    for (q = 0; q < QUAD_DEPTH; q = q + 1) begin
      if ((q[1:0] - quad_head_reg + ((q[1:0] < quad_head_reg) ? QUAD_DEPTH[1:0] : 2'd0)) <
          quad_count_reg) begin
        held_mask[quad_entry_reg[q][BEAT_W-2:BEAT_W-3]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fire_good) begin
      out_data_reg <= shifted[127:0];
      out_strb_reg <= strb;
      out_beat_reg <= dest_beat;
      out_tag_reg  <= dest_tag;
    end
  end

  assign space       = CAPACITY - reserved_reg;
  assign empty       = (reserved_reg == {COUNT_W{1'b0}});
  assign dest_step   = fire_good;
  assign error_valid = fire_error;
  assign error_kind  = window_err;
  assign m_valid     = quad_valid;
  assign m_data      = quad_head[127:0];
  assign m_strb      = quad_head[143:128];
  assign m_beat      = quad_head[171:144];
  assign m_tag       = quad_head[174:172];
  assign held_slots  = held_mask;
  assign held        = out_valid_reg || quad_valid;
  assign filled      = (reserved_reg == count_reg);

  wire unused_bits = |{shifted[255:128], row_span[3:0]};

endmodule
