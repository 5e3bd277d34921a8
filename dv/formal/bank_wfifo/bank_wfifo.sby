# Unbounded proof (k-induction, depth 4) of the write FIFO at full size
# (4 entries, 12-bit rows, 32-bit data), on two watched words.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I. tri_bank_wfifo.v bank_wfifo_env.sv --top tri_bank_wfifo
prep -top tri_bank_wfifo

[files]
rtl/include/tri_defs.vh
rtl/mem/tri_bank_wfifo.v
dv/formal/bank_wfifo/bank_wfifo_env.sv
