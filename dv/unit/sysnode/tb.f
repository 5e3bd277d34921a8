+incdir+rtl/include
-y rtl/sys
-y rtl/xbar
rtl/sys/tri_sysnode.v
dv/checkers/tri_sync_checker.sv
dv/checkers/tri_ctrl_checker.sv
dv/unit/sysnode/tri_sysnode_checker.sv
dv/unit/sysnode/tb_sysnode.sv
