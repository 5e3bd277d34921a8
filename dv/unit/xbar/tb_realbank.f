-CFLAGS -O0
+define+TB_REAL_BANK
+incdir+rtl/include
rtl/xbar/tri_addr_map.v
rtl/xbar/tri_xbar_core_map.v
rtl/xbar/tri_multi_queue.v
rtl/xbar/tri_xbar_srcq.v
rtl/xbar/tri_xbar_bank_arb.v
rtl/xbar/tri_xbar_rsp_steer.v
rtl/xbar/tri_tilexbar.v
rtl/net/tri_net_req_link.v
rtl/net/tri_net_rsp_link.v
rtl/net/tri_net_reg_link.v
rtl/net/tri_net_sys_port.v
rtl/net/tri_net.v
dv/unit/xbar/tb_xbar.sv
dv/checkers/tri_tilexbar_checker.sv
dv/checkers/tri_net_checker.sv
dv/checkers/tri_xbar_bank_arb_checker.sv
dv/checkers/tri_xbar_order_checker.sv
rtl/lib/tri_sram_2048x39.v
rtl/sim/fakeram7_2048x39.v
rtl/mem/tri_secded_enc.v
rtl/mem/tri_secded_dec.v
rtl/mem/tri_amo_alu.v
rtl/mem/tri_bank_wfifo.v
rtl/mem/tri_bank_resv.v
rtl/mem/tri_bank.v
dv/checkers/tri_bank_checker.sv
dv/checkers/tri_bank_wfifo_checker.sv
dv/checkers/tri_bank_resv_checker.sv
