-f rtl/tri_cluster.f
-f rtl/sim_models.f
dv/checkers/tri_vec_checker.sv
dv/checkers/tri_vec_commit_mon.sv
dv/unit/vec/tb_vec_vlsu.sv
dv/unit/vec/tb_vec.sv
