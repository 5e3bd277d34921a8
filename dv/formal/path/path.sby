[tasks]
pdr
nobulk
bmc

[options]
pdr: mode prove
nobulk: mode prove
bmc: mode bmc
bmc: depth 16

[engines]
pdr: abc scorr; dc2; pdr
nobulk: abc scorr; dc2; pdr
bmc: abc bmc3

[script]
pdr: read_slang -I. tri_multi_queue.v tri_xbar_srcq.v tri_xbar_bank_arb.v tri_xbar_rsp_steer.v tri_tilexbar.v tri_net_req_link.v tri_net_rsp_link.v tri_sram_2048x39.v tri_amo_alu.v tri_secded_enc.v tri_secded_dec.v tri_bank_wfifo.v tri_bank_resv.v tri_bank.v path_env.sv --top path_env
bmc: read_slang -I. tri_multi_queue.v tri_xbar_srcq.v tri_xbar_bank_arb.v tri_xbar_rsp_steer.v tri_tilexbar.v tri_net_req_link.v tri_net_rsp_link.v tri_sram_2048x39.v tri_amo_alu.v tri_secded_enc.v tri_secded_dec.v tri_bank_wfifo.v tri_bank_resv.v tri_bank.v path_env.sv --top path_env
nobulk: read_slang -I. tri_multi_queue.v tri_xbar_srcq.v tri_xbar_bank_arb.v tri_xbar_rsp_steer.v tri_tilexbar.v tri_net_req_link.v tri_net_rsp_link.v tri_sram_2048x39.v tri_amo_alu.v tri_secded_enc.v tri_secded_dec.v tri_bank_wfifo.v tri_bank_resv.v tri_bank.v path_env.sv --top path_env -G BULK=0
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
