+incdir+rtl/include
+define+TB_PERF_HARTS=8
-y rtl/sys
-y rtl/xbar
-y rtl/lib
-y rtl/sim
rtl/sys/tri_sysnode.v
dv/checkers/tri_sync_checker.sv
dv/checkers/tri_ctrl_checker.sv
dv/unit/sysnode/tri_sysnode_checker.sv
dv/unit/sysnode/tb_sysnode.sv
dv/unit/sysnode_reduced/tb_sysnode_reduced.sv
