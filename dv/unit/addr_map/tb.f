+incdir+rtl/include
rtl/xbar/tri_addr_map.v
dv/unit/addr_map/tb_addr_map.sv
