// Formal environment of tri_dma_stage: a staging entry is never given to a second beat while it holds one, and the quad FIFO never overflows.
module dma_stage_env #(
    parameter int DEPTH  = 64,
    parameter int ADDR_W = 6
) (
    input logic              clk,
    input logic              rst_n,
    input logic              reserve,
    input logic [       4:0] reserve_beats,
    input logic [  ADDR_W:0] space,
    input logic              push,
    input logic [ADDR_W-1:0] head_reg,
    input logic [ADDR_W-1:0] tail_reg,
    input logic [  ADDR_W:0] count_reg,
    input logic              push_reg,
    input logic [  ADDR_W:0] reserved_reg,
    input logic [       1:0] pop,
    input logic              fire_good,
    input logic              need_two,
    input logic              lead,
    input logic              drain,
    input logic              dest_valid,
    input logic              dest_first,
    input logic              dest_last,
    input logic [       3:0] dest_first_byte,
    input logic [       3:0] dest_last_byte,
    input logic [       3:0] source_first_byte,
    input logic [      15:0] row_bytes_m1,
    input logic              dest_step,
    input logic [      12:0] source_left_reg,
    input logic              out_valid_reg,
    input logic [       1:0] quad_count_reg,
    input logic [       1:0] quad_head_reg,
    input logic [       1:0] quad_tail_reg,
    input logic              quad_push,
    input logic              quad_pop
);

  // RESET FIRST
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb begin
    if (init_reg) assume (!rst_n);
  end

  // CHANNEL RULES
  // The channel reserves at most the free space, and a beat arrives only
  // into a reservation: beats reserved and not yet pushed.
  logic [ADDR_W+4:0] on_way_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) on_way_reg <= '0;
    else
      on_way_reg <= on_way_reg + (reserve ? (ADDR_W + 5)'(reserve_beats) : '0) - (ADDR_W + 5)'(push);
  end

  always_comb begin
    if (rst_n && reserve) assume (reserve_beats != 5'd0 && (ADDR_W + 1)'(reserve_beats) <= space);
    if (rst_n && push) assume (on_way_reg != '0);
  end

  // DESTINATION WALKER
  // One row's geometry stays fixed from its first destination beat to its
  // last, and the last beat is the one that holds the row's last byte.
  logic        in_row_reg;
  logic [ 3:0] row_dest_byte_reg;
  logic [ 3:0] row_source_byte_reg;
  logic [15:0] row_bytes_reg;
  logic [12:0] row_index_reg;

  wire  [16:0] dest_span = {1'b0, row_bytes_m1} + {13'd0, dest_first_byte};
  wire  [12:0] dest_index = in_row_reg ? row_index_reg : 13'd0;

  always_ff @(posedge clk) begin
    if (!rst_n || drain) begin
      in_row_reg <= 1'b0;
    end else if (dest_step) begin
      in_row_reg          <= !dest_last;
      row_dest_byte_reg   <= dest_first_byte;
      row_source_byte_reg <= source_first_byte;
      row_bytes_reg       <= row_bytes_m1;
      row_index_reg       <= dest_index + 13'd1;
    end
  end

  always_comb begin
    if (rst_n && dest_valid) begin
      assume (dest_first == !in_row_reg);
      if (in_row_reg)
        assume (dest_first_byte == row_dest_byte_reg && source_first_byte == row_source_byte_reg &&
                row_bytes_m1 == row_bytes_reg);
      assume (dest_last == (dest_index == dest_span[16:4]));
      assume (dest_last_byte == dest_span[3:0]);
    end
  end

  // REFERENCE
  // Entries holding a beat that has not been freed, and among them the
  // entries written before the last edge, which the macros can deliver.
  logic [ DEPTH-1:0] held_reg;
  logic [ DEPTH-1:0] readable_reg;
  logic              fresh_reg;
  logic [ADDR_W-1:0] fresh_index_reg;
  logic [ DEPTH-1:0] popped;
  logic [ADDR_W-1:0] second;

  assign second = head_reg + 1'b1;

  always_comb begin
    popped = '0;
    if (pop != 2'd0) popped[head_reg] = 1'b1;
    if (pop == 2'd2) popped[second] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_reg     <= '0;
      readable_reg <= '0;
      fresh_reg    <= 1'b0;
    end else begin
      held_reg <= (held_reg & ~popped) | (push ? (DEPTH'(1) << tail_reg) : '0);
      readable_reg <= (readable_reg & ~popped) | (fresh_reg ? (DEPTH'(1) << fresh_index_reg) : '0);
      fresh_reg <= push;
      fresh_index_reg <= tail_reg;
    end
  end

  // INDUCTION INVARIANTS
  // The macros hold the count readable entries from the head and then the
  // entry written at the last edge, and inside a row the realigner has
  // consumed one source beat per destination beat, less one when the row
  // leads.
  wire [      16:0] row_dest_span = {1'b0, row_bytes_reg} + {13'd0, row_dest_byte_reg};
  wire [      16:0] row_source_span = {1'b0, row_bytes_reg} + {13'd0, row_source_byte_reg};
  wire              row_lead = row_source_byte_reg < row_dest_byte_reg;
  wire [ADDR_W+1:0] held_count = (ADDR_W + 2)'(count_reg) + (ADDR_W + 2)'(push_reg);

  always_comb begin
    if (!init_reg && rst_n) begin
      assert (tail_reg == ADDR_W'(head_reg + count_reg[ADDR_W-1:0] + ADDR_W'(push_reg)));
      assert (push_reg == fresh_reg);
      if (push_reg) assert (fresh_index_reg == ADDR_W'(head_reg + count_reg[ADDR_W-1:0]));
      for (int e = 0; e < DEPTH; e++) begin
        assert (held_reg[e] == ((ADDR_W + 2)'(ADDR_W'(e - head_reg)) < held_count));
        assert (readable_reg[e] == ((ADDR_W + 1)'(ADDR_W'(e - head_reg)) < count_reg));
      end
      if (in_row_reg) begin
        assert (row_index_reg != 13'd0 && row_index_reg <= row_dest_span[16:4]);
        assert (source_left_reg == row_source_span[16:4] + 13'd1 - row_index_reg +
                (row_lead ? 13'd1 : 13'd0));
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (!init_reg && rst_n) begin
      // a beat never lands in an entry that still holds one
      if (push) assert (!held_reg[tail_reg]);
      // only entries holding a beat written before the last edge are read and freed
      if (pop != 2'd0) assert (readable_reg[head_reg]);
      if (pop == 2'd2) assert (readable_reg[second]);
      if (fire_good) assert (readable_reg[head_reg]);
      if (fire_good && need_two && !lead) assert (readable_reg[second]);
      // the realignment register and the quad FIFO never hold more than three beats
      assert (3'(quad_count_reg) + 3'(out_valid_reg) <= 3'd3);
      assert (quad_head_reg != 2'd3 && quad_tail_reg != 2'd3);
      assert (quad_tail_reg == ((3'(quad_head_reg) + 3'(quad_count_reg) >= 3'd3) ?
                                2'(quad_head_reg + quad_count_reg - 2'd3) :
                                2'(quad_head_reg + quad_count_reg)));
      if (quad_push && !quad_pop) assert (quad_count_reg != 2'd3);
      if (quad_pop) assert (quad_count_reg != 2'd0);
      // reservations never exceed the buffer
      assert (reserved_reg <= (ADDR_W + 1)'(DEPTH));
      assert ((ADDR_W + 2)'(reserved_reg) >= held_count);
      assert ((ADDR_W + 5)'(reserved_reg) == (ADDR_W + 5)'(held_count) + on_way_reg);
    end
  end

endmodule

bind tri_dma_stage dma_stage_env #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_dma_stage_env (
    .clk              (clk),
    .rst_n            (rst_n),
    .reserve          (reserve),
    .reserve_beats    (reserve_beats),
    .space            (space),
    .push             (push),
    .head_reg         (head_reg),
    .tail_reg         (tail_reg),
    .count_reg        (count_reg),
    .push_reg         (push_reg),
    .reserved_reg     (reserved_reg),
    .pop              (pop),
    .fire_good        (fire_good),
    .need_two         (need_two),
    .lead             (lead),
    .drain            (drain),
    .dest_valid       (dest_valid),
    .dest_first       (dest_first),
    .dest_last        (dest_last),
    .dest_first_byte  (dest_first_byte),
    .dest_last_byte   (dest_last_byte),
    .source_first_byte(source_first_byte),
    .row_bytes_m1     (row_bytes_m1),
    .dest_step        (dest_step),
    .source_left_reg  (source_left_reg),
    .out_valid_reg    (out_valid_reg),
    .quad_count_reg   (quad_count_reg),
    .quad_head_reg    (quad_head_reg),
    .quad_tail_reg    (quad_tail_reg),
    .quad_push        (quad_push),
    .quad_pop         (quad_pop)
);
