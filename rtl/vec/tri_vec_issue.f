+incdir+rtl/include
rtl/vec/tri_vec_issue.v
rtl/vec/tri_vec_decode.v
