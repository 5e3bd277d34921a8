# Unbounded proof (abc pdr) on the whole core, with every input free, in the default
# build (vector decode, vector memory tracking and PMP present) and in the minimal
# build. The multiplier, the divider's result and the two products of the vector
# memory span are cut to free values: they carry data only, and the SMT covers stall
# on them.
[tasks]
prove
minimal
cover

[options]
prove: mode prove
minimal: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
minimal: abc pdr
cover: btor btormc

[script]
~minimal: read_slang -I. tri_core_rvc.v tri_core_fetch.v tri_core_decode.v tri_core_regfile.v tri_core_alu.v tri_core_mul.v tri_core_div.v tri_core_lsu.v tri_core_csr.v tri_core_vcfg.v tri_core_vdec.v tri_core_vmem.v tri_core_vcheck.v tri_core_hazard.v tri_core_vdisp.v tri_core_trig.v tri_core_debug.v tri_pmp.v tri_core.v dbg_halt_env.sv --top tri_core
minimal: read_slang -I. tri_core_rvc.v tri_core_fetch.v tri_core_decode.v tri_core_regfile.v tri_core_alu.v tri_core_mul.v tri_core_div.v tri_core_lsu.v tri_core_csr.v tri_core_vcfg.v tri_core_vdec.v tri_core_vmem.v tri_core_vcheck.v tri_core_hazard.v tri_core_vdisp.v tri_core_trig.v tri_core_debug.v tri_pmp.v tri_core.v dbg_halt_env.sv --top tri_core -G ENABLE_VECTOR=0 -G ENABLE_VLSU=0 -G ENABLE_PMP=0
prep -top tri_core
cutpoint w:u_mul.result w:u_div.result
~minimal: cutpoint w:d_stride_span w:d_vmem_elements
memory_map
# registers without reset, the register file's x0 row and out-of-range bits of indexed
# selects are free
setundef -undriven -anyseq
opt -fast

[files]
rtl/include/tri_defs.vh
rtl/include/tri_vec_defs.vh
rtl/core/tri_core_rvc.v
rtl/core/tri_core_fetch.v
rtl/core/tri_core_decode.v
rtl/core/tri_core_regfile.v
rtl/core/tri_core_alu.v
rtl/core/tri_core_mul.v
rtl/core/tri_core_div.v
rtl/core/tri_core_lsu.v
rtl/core/tri_core_csr.v
rtl/core/tri_core_vcfg.v
rtl/core/tri_core_vdec.v
rtl/core/tri_core_vmem.v
rtl/core/tri_core_vcheck.v
rtl/core/tri_core_hazard.v
rtl/core/tri_core_vdisp.v
rtl/core/tri_core_trig.v
rtl/core/tri_core_debug.v
rtl/core/tri_pmp.v
rtl/core/tri_core.v
dv/formal/dbg_halt/dbg_halt_env.sv
