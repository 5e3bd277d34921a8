# Unbounded proof (abc pdr after scorr) of per-source, per-bank order and one
# response per request for hart 0 (local) and hart 4 (remote, through the
# tile 1 request link and the tile 0 to tile 1 response link), at the full
# size of the crossbar, with one real bank and a model of a second one.
# Bulk traffic is tied off (BULK 0): with a bulk source on the link the
# proof did not finish in 30 minutes.
[options]
mode prove

[engines]
abc scorr; dc2; pdr

[script]
read_slang -I. tri_multi_queue.v tri_xbar_srcq.v tri_xbar_bank_arb.v tri_xbar_rsp_steer.v tri_tilexbar.v tri_net_req_link.v tri_net_rsp_link.v tri_sram_2048x39.v tri_amo_alu.v tri_secded_enc.v tri_secded_dec.v tri_bank_wfifo.v tri_bank_resv.v tri_bank.v path_env.sv --top path_env -G BULK=0
prep -top path_env
# the RAM stub's read data is undriven, so free
setundef -undriven -anyseq
flatten
# out-of-range bits of indexed selects become free values
techmap
opt -fast
setundef -anyseq
# registers without reset start at zero
setundef -zero -init
opt -fast

[files]
rtl/include/tri_defs.vh
rtl/xbar/tri_multi_queue.v
rtl/xbar/tri_xbar_srcq.v
rtl/xbar/tri_xbar_bank_arb.v
rtl/xbar/tri_xbar_rsp_steer.v
rtl/xbar/tri_tilexbar.v
rtl/net/tri_net_req_link.v
rtl/net/tri_net_rsp_link.v
dv/formal/path/tri_sram_2048x39.v
rtl/mem/tri_amo_alu.v
rtl/mem/tri_secded_enc.v
rtl/mem/tri_secded_dec.v
rtl/mem/tri_bank_wfifo.v
rtl/mem/tri_bank_resv.v
rtl/mem/tri_bank.v
dv/formal/path/path_env.sv
