rtl/vec/tri_vec_perm_gather.v
rtl/vec/tri_vec_perm_red.v
rtl/vec/tri_vec_perm_mask.v
rtl/vec/tri_vec_perm.v
dv/checkers/tri_vec_perm_checker.sv
dv/checkers/tri_vec_perm_mask_checker.sv
dv/unit/vperm/tb_vperm.sv
