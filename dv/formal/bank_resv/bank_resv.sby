# Unbounded proof (k-induction, depth 4) of the reservation table at full
# size (16 entries, 12-bit rows), with requests from two harts.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I. tri_bank_resv.v bank_resv_env.sv --top tri_bank_resv
prep -top tri_bank_resv

[files]
rtl/include/tri_defs.vh
rtl/mem/tri_bank_resv.v
dv/formal/bank_resv/bank_resv_env.sv
