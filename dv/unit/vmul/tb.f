+incdir+rtl/include
rtl/vec/tri_vec_mul.v
dv/unit/vmul/tb_vmul.sv
