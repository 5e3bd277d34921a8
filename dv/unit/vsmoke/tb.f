+incdir+rtl/include
rtl/vec/tri_vec.v
rtl/vec/tri_vec_issue.v
rtl/vec/tri_vec_trace.v
rtl/vec/tri_vec_alu_elem.v
rtl/vec/tri_vec_alu_seq.v
rtl/vec/tri_vec_alu_simd.v
rtl/vec/tri_vec_decode.v
rtl/vec/tri_vec_md_seq.v
rtl/vec/tri_vec_regfile.v
rtl/vec/tri_vec_mul.v
rtl/vec/tri_vec_div.v
rtl/vec/tri_vec_fxp.v
rtl/vec/tri_vec_fxp_lane.v
rtl/vec/tri_vec_perm.v
rtl/vec/tri_vec_perm_gather.v
rtl/vec/tri_vec_perm_mask.v
rtl/vec/tri_vec_perm_red.v
dv/checkers/tri_vec_checker.sv
dv/unit/vsmoke/tb_vsmoke.sv
