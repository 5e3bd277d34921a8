-CFLAGS -O0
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
dv/unit/xbar/tb_bank_model.sv
dv/unit/xbar/tb_xbar.sv
dv/checkers/tri_tilexbar_checker.sv
dv/checkers/tri_net_checker.sv
dv/checkers/tri_xbar_bank_arb_checker.sv
dv/checkers/tri_xbar_order_checker.sv
