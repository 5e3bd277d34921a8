// Bound assertions on the error status, counters and injection control of tri_ctrl.
module tri_ctrl_checker #(
    parameter int COUNTERS = 128
) (
    input logic        clk,
    input logic        rst_n,
    input logic        write_err_status,
    input logic        write_ce_count,
    input logic        write_ue_count,
    input logic        write_perf,
    input logic [ 6:0] perf_counter,
    input logic [ 2:0] err_status_reg,
    input logic [ 2:0] err_irq_en_reg,
    input logic [31:0] ce_count_reg,
    input logic [31:0] ue_count_reg,
    input logic [63:0] perf_count_reg  [COUNTERS],
    input logic [31:0] ecc_inject_arm,
    input logic        inj_arm_reg,
    input logic        irq_host_err
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // OUTPUTS
  a_irq_host_err :
  assert property (irq_host_err == (rst_n && (|(err_status_reg & err_irq_en_reg))));

  a_arm_one_bank :
  assert property ($onehot0(ecc_inject_arm) && ((ecc_inject_arm != 0) == inj_arm_reg));

  // Status bits clear only through a write
  logic [2:0] status_prev;
  always_ff @(posedge clk) status_prev <= err_status_reg;

  a_status_sticky :
  assert property (!write_err_status |=> (err_status_reg & status_prev) == status_prev);

  // Counters never go down unless written
  a_ce_monotonic :
  assert property (!write_ce_count |=> ce_count_reg >= $past(ce_count_reg));

  a_ue_monotonic :
  assert property (!write_ue_count |=> ue_count_reg >= $past(ue_count_reg));

  genvar c;
  generate
    for (c = 0; c < COUNTERS; c++) begin : gen_counter
      wire [63:0] count = perf_count_reg[c];
      logic [63:0] count_prev;
      logic written;

      // Explicit previous values, because $past inside this loop is not
      // kept per instance by every simulator
      always_ff @(posedge clk) begin
        count_prev <= count;
        written <= write_perf && perf_counter == c;
      end

      a_perf_step :
      assert property (##1 !written |-> count - count_prev <= 64'd1);
    end
  endgenerate

endmodule

bind tri_ctrl tri_ctrl_checker #(
    .COUNTERS(PERF_COUNTERS)
) u_tri_ctrl_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .write_err_status(write_err_status),
    .write_ce_count  (write_ce_count),
    .write_ue_count  (write_ue_count),
    .write_perf      (write_perf),
    .perf_counter    (perf_counter),
    .err_status_reg  (err_status_reg),
    .err_irq_en_reg  (err_irq_en_reg),
    .ce_count_reg    (ce_count_reg),
    .ue_count_reg    (ue_count_reg),
    .perf_count_reg  (perf_count_reg),
    .ecc_inject_arm  (ecc_inject_arm),
    .inj_arm_reg     (inj_arm_reg),
    .irq_host_err    (irq_host_err)
);

// COVER POINTS
module tri_ctrl_cover (
    input logic clk,
    input logic rst_n,
    input logic irq_host_err,
    input logic write_err_status
);

  c_ctrl_host_err_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq_host_err);

  c_ctrl_err_status_clear :
  cover property (@(posedge clk) disable iff (!rst_n) write_err_status && irq_host_err);

endmodule

bind tri_ctrl tri_ctrl_cover u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .irq_host_err    (irq_host_err),
    .write_err_status(write_err_status)
);
