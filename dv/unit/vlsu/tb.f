-CFLAGS -O0
+incdir+rtl/include
+incdir+dv/unit/vlsu
-y rtl/vec
-y rtl/xbar
-y rtl/core
-y rtl/lib
dv/unit/vlsu/tb_vlsu.sv
dv/checkers/tri_vlsu_checker.sv
dv/checkers/tri_vlsu_rsp_checker.sv
dv/checkers/tri_vlsu_tag_checker.sv
