-CFLAGS -O0
+incdir+rtl/include
rtl/xbar/tri_multi_queue.v
rtl/net/tri_net_req_link.v
rtl/net/tri_net_rsp_link.v
rtl/net/tri_net_sys_port.v
rtl/net/tri_net_reg_link.v
rtl/net/tri_net.v
dv/unit/net/tb_net.sv
dv/checkers/tri_net_checker.sv
