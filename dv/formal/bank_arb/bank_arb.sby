# Unbounded proof (abc pdr) of the bank arbiter at reduced size:
# 4 harts, 4 bulk heads with the system node lane at 1, AGE_LIMIT 6,
# BULK_AGE_LIMIT 2.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I. tri_xbar_bank_arb.v bank_arb_env.sv --top bank_arb_env
prep -top bank_arb_env

[files]
rtl/include/tri_defs.vh
rtl/xbar/tri_xbar_bank_arb.v
dv/formal/bank_arb/bank_arb_env.sv
