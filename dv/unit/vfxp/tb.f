+incdir+rtl/include
rtl/vec/tri_vec_fxp_lane.v
rtl/vec/tri_vec_fxp.v
dv/checkers/tri_vec_fxp_checker.sv
dv/unit/vfxp/tb_vfxp.sv
