+incdir+rtl/include
rtl/vec/tri_vec_fxp_lane.v
rtl/vec/tri_vec_fxp.v
dv/unit/vfxp/tb_vfxp.sv
