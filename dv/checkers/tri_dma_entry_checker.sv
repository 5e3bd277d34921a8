// Bound assertions for tri_dma_stage: a staging entry is never given to a second beat while it holds one.
module tri_dma_entry_checker #(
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
    input logic              lead
);

  // FORMAL PROPERTIES
  // The same properties are proved in dv/formal/dma_stage, where the two
  // channel rules below are the assumptions.
  logic [ADDR_W+4:0] on_way_reg;
  logic [ DEPTH-1:0] held_reg;
  logic [ DEPTH-1:0] readable_reg;
  logic              fresh_reg;
  logic [ADDR_W-1:0] fresh_index_reg;
  logic [ DEPTH-1:0] popped;
  logic [ADDR_W-1:0] second;
  logic [ADDR_W+1:0] held_count;

  assign second     = head_reg + 1'b1;
  assign held_count = (ADDR_W + 2)'(count_reg) + (ADDR_W + 2)'(push_reg);

  always_comb begin
    popped = '0;
    if (pop != 2'd0) popped[head_reg] = 1'b1;
    if (pop == 2'd2) popped[second] = 1'b1;
  end

  // An entry becomes readable one edge after its write, when the macros can
  // deliver it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      on_way_reg   <= '0;
      held_reg     <= '0;
      readable_reg <= '0;
      fresh_reg    <= 1'b0;
    end else begin
      on_way_reg <= on_way_reg + (reserve ? (ADDR_W + 5)'(reserve_beats) : '0) -
          (ADDR_W + 5)'(push);
      held_reg <= (held_reg & ~popped) | (push ? (DEPTH'(1) << tail_reg) : '0);
      readable_reg <= (readable_reg & ~popped) | (fresh_reg ? (DEPTH'(1) << fresh_index_reg) : '0);
      fresh_reg <= push;
      fresh_index_reg <= tail_reg;
    end
  end

  // channel rules
  a_reserve_within_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve |-> reserve_beats != 5'd0 && (ADDR_W + 1)'(reserve_beats) <= space);

  a_push_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> on_way_reg != '0);

  // entry ownership
  a_push_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !held_reg[tail_reg]);

  a_pop_readable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pop == 2'd0 || readable_reg[head_reg]) && (pop != 2'd2 || readable_reg[second]));

  a_read_readable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_good |-> readable_reg[head_reg] && (!need_two || lead || readable_reg[second]));

  a_reserved_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserved_reg <= (ADDR_W + 1)'(DEPTH) && (ADDR_W + 2)'(reserved_reg) >= held_count);

  a_reserved_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ADDR_W + 5)'(reserved_reg) == (ADDR_W + 5)'(held_count) + on_way_reg);

endmodule

bind tri_dma_stage tri_dma_entry_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_tri_dma_entry_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .reserve      (reserve),
    .reserve_beats(reserve_beats),
    .space        (space),
    .push         (push),
    .head_reg     (head_reg),
    .tail_reg     (tail_reg),
    .count_reg    (count_reg),
    .push_reg     (push_reg),
    .reserved_reg (reserved_reg),
    .pop          (pop),
    .fire_good    (fire_good),
    .need_two     (need_two),
    .lead         (lead)
);
