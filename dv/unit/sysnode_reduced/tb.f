+define+TB_PERF_HARTS=8
-f dv/unit/sysnode/tb.f
dv/unit/sysnode_reduced/tb_sysnode_reduced.sv
