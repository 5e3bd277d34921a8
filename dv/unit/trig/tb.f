+incdir+rtl/include
rtl/core/tri_core_trig.v
dv/checkers/tri_core_trig_checker.sv
dv/unit/trig/tb_trig.sv
