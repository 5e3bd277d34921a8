-f rtl/core/tri_core.f
dv/checkers/tri_commit_mon.sv
dv/unit/core/tb_core.sv
dv/checkers/tri_core_checker.sv
dv/checkers/tri_vec_commit_mon.sv
