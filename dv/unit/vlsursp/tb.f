+incdir+rtl/include
rtl/vec/tri_vlsu_rsp.v
dv/checkers/tri_vlsu_rsp_checker.sv
dv/checkers/tri_vlsu_tag_checker.sv
dv/checkers/tri_vlsu_checker.sv
dv/unit/vlsursp/tb_vlsursp.sv
