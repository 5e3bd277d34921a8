# Unbounded proof (k-induction, depth 4) of the debug module at full size (16 harts,
# four tiles), with the register port, the debug link and the system bus free.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 18

[engines]
smtbmc yices

[script]
read_slang -I. tri_dbg_sba.v tri_dbg_cmd.v tri_dbg.v dbg_cmd_env.sv --top tri_dbg
prep -top tri_dbg
# out-of-range bits of indexed selects become free values
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/tri_defs.vh
rtl/sys/tri_dbg_sba.v
rtl/sys/tri_dbg_cmd.v
rtl/sys/tri_dbg.v
dv/formal/dbg_cmd/dbg_cmd_env.sv
