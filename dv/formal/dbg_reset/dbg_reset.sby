# Unbounded proof (abc pdr) of the debug reset at full size: tri_dbg and the four
# tri_tile_dbg instances, with the register port and the system bus free and a
# model of each of the 16 cores' requests, stop and stopped report.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I. tri_dbg_sba.v tri_dbg_cmd.v tri_dbg.v tri_tile_dbg.v dbg_reset_env.sv --top dbg_reset_env
prep -top dbg_reset_env
# out-of-range bits of indexed selects and registers without reset are free
setundef -undriven -anyseq
memory_map
opt -fast

[files]
rtl/include/tri_defs.vh
rtl/sys/tri_dbg_sba.v
rtl/sys/tri_dbg_cmd.v
rtl/sys/tri_dbg.v
rtl/top/tri_tile_dbg.v
dv/formal/dbg_reset/dbg_reset_env.sv
