// Bound assertions on the timer, event pulses and barriers of tri_sync.
module tri_sync_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_reg_valid,
    input logic        s_reg_write,
    input logic        hit_mtime_lo,
    input logic        hit_mtime_hi,
    input logic [63:0] mtime_reg,
    input logic [63:0] mtimecmp_reg   [16],
    input logic [15:0] irq_timer_reg,
    input logic [15:0] event_pulse_reg,
    input logic [15:0] bar_mask_reg   [ 8],
    input logic [15:0] bar_arrived_reg[ 8],
    input logic [15:0] bar_gen_reg    [ 8]
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire mtime_written = s_reg_valid && s_reg_write && (hit_mtime_lo || hit_mtime_hi);

  // TIMER
  a_mtime_counts :
  assert property (!mtime_written |=> mtime_reg == $past(mtime_reg) + 64'd1);

  genvar h;
  generate
    for (h = 0; h < 16; h++) begin : gen_hart
      wire  [63:0] compare = mtimecmp_reg[h];
      logic        expired_prev;

      always_ff @(posedge clk) expired_prev <= (mtime_reg >= compare);

      a_timer_level :
      assert property (##1 irq_timer_reg[h] == expired_prev);
    end
  endgenerate

  // BARRIERS
  genvar b;
  generate
    for (b = 0; b < 8; b++) begin : gen_barrier
      wire  [15:0] mask = bar_mask_reg[b];
      wire  [15:0] arrived = bar_arrived_reg[b];
      wire  [15:0] generation = bar_gen_reg[b];
      logic [15:0] mask_prev;
      logic [15:0] generation_prev;

      // Explicit previous values, because $past inside this loop is not
      // kept per instance by every simulator
      always_ff @(posedge clk) begin
        mask_prev <= mask;
        generation_prev <= generation;
      end

      a_arrived_in_mask :
      assert property ((arrived & ~mask) == 16'd0);

      // A complete barrier never stays visible: it releases in the cycle it completes
      a_never_complete :
      assert property (!(mask != 16'd0 && arrived == mask));

      a_release_pulses :
      assert property (##1 generation != generation_prev |-> (event_pulse_reg & mask_prev) == mask_prev);

      a_generation_step :
      assert property (##1 generation == generation_prev || generation == generation_prev + 16'd1);
    end
  endgenerate

endmodule

bind tri_sync tri_sync_checker u_tri_sync_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_reg_valid    (s_reg_valid),
    .s_reg_write    (s_reg_write),
    .hit_mtime_lo   (hit_mtime_lo),
    .hit_mtime_hi   (hit_mtime_hi),
    .mtime_reg      (mtime_reg),
    .mtimecmp_reg   (mtimecmp_reg),
    .irq_timer_reg  (irq_timer_reg),
    .event_pulse_reg(event_pulse_reg),
    .bar_mask_reg   (bar_mask_reg),
    .bar_arrived_reg(bar_arrived_reg),
    .bar_gen_reg    (bar_gen_reg)
);

// COVER POINTS
module tri_sync_cover (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] event_pulse,
    input logic [15:0] irq_timer
);

  c_sync_release_all :
  cover property (@(posedge clk) disable iff (!rst_n) event_pulse == 16'hffff);

  c_sync_timer_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq_timer != 16'd0);

endmodule

bind tri_sync tri_sync_cover u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .event_pulse(event_pulse_reg),
    .irq_timer  (irq_timer_reg)
);
