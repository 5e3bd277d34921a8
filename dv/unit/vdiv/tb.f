+incdir+rtl/include
rtl/vec/tri_vec_div.v
dv/checkers/tri_vec_div_checker.sv
dv/unit/vdiv/tb_vdiv.sv
