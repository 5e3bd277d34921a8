// Formal environment of tri_vlsu_rsp: reset first, and covers of a full unit.
module tri_vlsu_rsp_env (
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] count_reg,
    input logic       m_wr_valid,
    input logic       s_wr_grant,
    input logic       alloc_ready
);

  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb begin
    if (init_reg) assume (!rst_n);
  end

  // REACHABILITY
  logic full_seen_reg = 1'b0;

  always_ff @(posedge clk) begin
    if (rst_n && count_reg == 5'd16) full_seen_reg <= 1'b1;
  end

  c_full :
  cover property (@(posedge clk) rst_n && count_reg == 5'd16);

  c_write_after_full :
  cover property (@(posedge clk) rst_n && full_seen_reg && m_wr_valid && s_wr_grant);

  c_ready_after_full :
  cover property (@(posedge clk) rst_n && full_seen_reg && alloc_ready);

endmodule

bind tri_vlsu_rsp tri_vlsu_rsp_env u_tri_vlsu_rsp_env (
    .clk        (clk),
    .rst_n      (rst_n),
    .count_reg  (count_reg),
    .m_wr_valid (m_wr_valid),
    .s_wr_grant (s_wr_grant),
    .alloc_ready(alloc_ready)
);
