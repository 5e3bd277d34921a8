+incdir+rtl/include
rtl/vec/tri_vec_div.v
dv/unit/vdiv/tb_vdiv.sv
