+incdir+dv/unit/core
-f rtl/tri_cluster.f
-f rtl/sim_models.f
dv/checkers/tri_commit_mon.sv
dv/unit/core/tb_core.sv
dv/checkers/tri_core_checker.sv
dv/checkers/tri_core_debug_checker.sv
dv/checkers/tri_core_vec_checker.sv
dv/checkers/tri_vec_checker.sv
dv/checkers/tri_vec_div_checker.sv
dv/checkers/tri_vec_fxp_checker.sv
dv/checkers/tri_vec_mul_checker.sv
dv/checkers/tri_vec_perm_checker.sv
dv/checkers/tri_vec_perm_mask_checker.sv
dv/checkers/tri_vec_commit_mon.sv
