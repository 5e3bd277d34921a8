+incdir+rtl/include
rtl/top/tri_tile_dbg.v
dv/unit/dbg/tb_tile_dbg.sv
dv/checkers/tri_tile_dbg_checker.sv
