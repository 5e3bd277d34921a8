+incdir+rtl/include
rtl/vec/tri_vec_mul.v
dv/checkers/tri_vec_mul_checker.sv
dv/unit/vmul/tb_vmul.sv
