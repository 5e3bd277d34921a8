# Unbounded proof (k-induction, depth 2) of staging entry ownership at reduced size
# (16 entries instead of 128). The register-file macros return free data.
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang tri_rf_64x64.v tri_dma_buffer.v tri_dma_stage.v dma_stage_env.sv --top tri_dma_stage -G DEPTH=16 -G ADDR_W=4
prep -top tri_dma_stage
# out-of-range bits of indexed selects and the macro model's read data
# (the frontend drops its anyseq attribute) become free values
techmap
opt -fast
setundef -undriven -anyseq

[files]
dv/formal/dma_stage/tri_rf_64x64.v
rtl/sys/tri_dma_buffer.v
rtl/sys/tri_dma_stage.v
dv/formal/dma_stage/dma_stage_env.sv
