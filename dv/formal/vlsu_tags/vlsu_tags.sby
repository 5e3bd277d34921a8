# Unbounded proof (k-induction, depth 2) of tag ownership in the load-store unit's
# response side, at full size (16 tags, 24 response lanes).
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I. tri_vlsu_rsp.v vlsu_tags_env.sv --top tri_vlsu_rsp
prep -top tri_vlsu_rsp
# out-of-range bits of indexed selects become free values
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/tri_defs.vh
rtl/include/tri_vec_defs.vh
rtl/vec/tri_vlsu_rsp.v
dv/formal/vlsu_tags/vlsu_tags_env.sv
