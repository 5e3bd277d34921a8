rtl/sim/fakeram7_256x256.v
rtl/lib/tri_sram_256x256.v
rtl/icache/tri_icache_tags.v
rtl/icache/tri_icache_refill.v
rtl/icache/tri_icache.v
dv/checkers/tri_icache_checker.sv
dv/unit/icache/tb_icache.sv
