// Bound assertions on the trigger registers, tcontrol and the match outputs of tri_core_trig.
module tri_core_trig_checker #(
    parameter int TRIGGERS = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  debug_mode,
    input logic                  machine,
    input logic                  trap_to_machine,
    input logic                  mret,
    input logic                  data_load,
    input logic                  data_store,
    input logic                  match_valid,
    input logic                  match_action,
    input logic                  match_exec,
    input logic [  TRIGGERS-1:0] match_hit,
    input logic                  hit_valid,
    input logic [  TRIGGERS-1:0] hit_set,
    input logic                  tdata1_write,
    input logic                  tdata2_write,
    input logic                  tdata_writable,
    input logic [$clog2(TRIGGERS)-1:0] tselect_reg,
    input logic                  mte_reg,
    input logic                  mpte_reg,
    input logic [  TRIGGERS-1:0] enabled_reg,
    input logic [  TRIGGERS-1:0] dmode_reg,
    input logic [  TRIGGERS-1:0] hit_reg,
    input logic [  TRIGGERS-1:0] action_reg,
    input logic [  TRIGGERS-1:0] chain_reg,
    input logic [2*TRIGGERS-1:0] match_type_reg,
    input logic [  TRIGGERS-1:0] machine_enable_reg,
    input logic [  TRIGGERS-1:0] user_enable_reg,
    input logic [  TRIGGERS-1:0] execute_reg,
    input logic [  TRIGGERS-1:0] store_reg,
    input logic [  TRIGGERS-1:0] load_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Odd triggers end a chain and never start one
  logic [TRIGGERS-1:0] odd_mask;
  always_comb for (int i = 0; i < TRIGGERS; i++) odd_mask[i] = (i % 2 == 1);

  // A disabled trigger holds no field but dmode
  logic [TRIGGERS-1:0] disabled_with_fields;
  always_comb begin
    for (int i = 0; i < TRIGGERS; i++) begin
      disabled_with_fields[i] = !enabled_reg[i] &&
          (hit_reg[i] || action_reg[i] || chain_reg[i] || match_type_reg[2*i+:2] != 2'd0 ||
           machine_enable_reg[i] || user_enable_reg[i] || execute_reg[i] || store_reg[i] ||
           load_reg[i]);
    end
  end

  // REGISTERS
  a_tselect_in_range :
  assert property (tselect_reg < TRIGGERS);

  a_no_chain_from_odd :
  assert property ((chain_reg & odd_mask) == '0);

  a_disabled_is_empty :
  assert property (disabled_with_fields == '0);

  a_reset_state :
  assert property (disable iff (1'b0) !rst_n |=> enabled_reg == '0 && dmode_reg == '0 &&
                                                 tselect_reg == '0 && !mte_reg && !mpte_reg)
  ;

  // dmode 1 shields the trigger from M mode
  a_dmode_guard :
  assert property ((tdata1_write || tdata2_write) |-> tdata_writable);

  a_dmode_kept_outside_debug :
  assert property (!debug_mode |=> (dmode_reg & ~$past(dmode_reg)) == '0);

  // TCONTROL
  a_trap_saves_mte :
  assert property (trap_to_machine |=> !mte_reg && mpte_reg == $past(mte_reg));

  a_mret_restores_mte :
  assert property (mret && !trap_to_machine |=> mte_reg == mpte_reg && $stable(mpte_reg));

  // HIT BITS
  for (genvar i = 0; i < TRIGGERS; i++) begin : g_hit
    a_hit_set :
    assert property (hit_valid && hit_set[i] && enabled_reg[i] |=> hit_reg[i]);
  end

  // MATCH
  a_no_match_in_debug :
  assert property (debug_mode |-> !match_valid);

  a_match_names_triggers :
  assert property (match_valid |-> match_hit != '0);

  a_quiet_without_match :
  assert property (!match_valid |-> match_hit == '0 && !match_exec);

  a_data_match_needs_access :
  assert property (match_valid && !match_exec |-> data_load || data_store);

  a_hit_only_enabled :
  assert property ((match_hit & ~enabled_reg) == '0);

  // One chain or one trigger at a time
  for (genvar p = 0; p < TRIGGERS / 2; p++) begin : g_pair
    a_chain_names_pair :
    assert property (match_hit[2*p] && chain_reg[2*p] |-> match_hit[2*p+1]);

    a_pair_only_if_chained :
    assert property (match_hit[2*p] && match_hit[2*p+1] |-> chain_reg[2*p]);

    a_chain_takes_second_action :
    assert property (match_hit[2*p+1] |-> match_action == action_reg[2*p+1]);
  end

  a_one_chain :
  assert property ($countones(match_hit) <= 2);

  // Action 0 in M mode waits for mte
  a_mte_gates_breakpoint :
  assert property (match_valid && !match_action && machine |-> mte_reg);

  // COVER POINTS
  c_chain_fires :
  cover property (match_valid && $countones(match_hit) == 2);

  c_exec_match :
  cover property (match_valid && match_exec);

  c_data_match :
  cover property (match_valid && !match_exec);

  c_debug_action :
  cover property (match_valid && match_action);

  c_machine_breakpoint :
  cover property (match_valid && !match_action && machine);

  c_dmode_write_refused :
  cover property (!tdata_writable && !debug_mode);

endmodule

bind tri_core_trig tri_core_trig_checker #(
    .TRIGGERS(`TRI_NUM_TRIGGERS)
) u_tri_core_trig_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .debug_mode        (debug_mode),
    .machine           (machine),
    .trap_to_machine   (trap_to_machine),
    .mret              (mret),
    .data_load         (data_load),
    .data_store        (data_store),
    .match_valid       (match_valid),
    .match_action      (match_action),
    .match_exec        (match_exec),
    .match_hit         (match_hit),
    .hit_valid         (hit_valid),
    .hit_set           (hit_set),
    .tdata1_write      (tdata1_write),
    .tdata2_write      (tdata2_write),
    .tdata_writable    (tdata_writable),
    .tselect_reg       (tselect_reg),
    .mte_reg           (mte_reg),
    .mpte_reg          (mpte_reg),
    .enabled_reg       (enabled_reg),
    .dmode_reg         (dmode_reg),
    .hit_reg           (hit_reg),
    .action_reg        (action_reg),
    .chain_reg         (chain_reg),
    .match_type_reg    (match_type_reg),
    .machine_enable_reg(machine_enable_reg),
    .user_enable_reg   (user_enable_reg),
    .execute_reg       (execute_reg),
    .store_reg         (store_reg),
    .load_reg          (load_reg)
);
