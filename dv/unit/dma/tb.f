+incdir+rtl/include
+incdir+dv/tb
-y rtl/sys
-y rtl/xbar
-y rtl/lib
-y rtl/sim
dv/tb/tri_tb_pkg.sv
dv/tb/tri_axi_if.sv
dv/tb/tri_axi_mem.sv
rtl/sys/tri_dma.v
dv/checkers/tri_dma_checker.sv
dv/checkers/tri_dma_entry_checker.sv
dv/unit/dma/tb_dma.sv
