# Unbounded proof (abc pdr) of the reservation table at full size (16 entries,
# 12-bit rows), with requests from two harts.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I. tri_bank_resv.v bank_resv_env.sv --top bank_resv_env
prep -top bank_resv_env
# The indexed row write maps to shifts whose out-of-range bits are x. The
# index never leaves the table, and those bits become free values.
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/tri_defs.vh
rtl/mem/tri_bank_resv.v
dv/formal/bank_resv/bank_resv_env.sv
