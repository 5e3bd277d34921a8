+incdir+rtl/include
+incdir+dv/unit/dbg
rtl/sys/tri_dbg_sba.v
rtl/sys/tri_dbg_cmd.v
rtl/sys/tri_dbg.v
dv/unit/dbg/tb_dbg.sv
dv/checkers/tri_dbg_checker.sv
dv/checkers/tri_dbg_props.sv
