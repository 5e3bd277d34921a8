// Copies the register file contents of the unit under test into the testbench.
module tb_vec_rf_tap (
    input logic [32*128-1:0] state
);

  always_comb tb_vec.rf_state = state;

endmodule

bind tri_vec_regfile tb_vec_rf_tap u_rf_tap (.state(state));
