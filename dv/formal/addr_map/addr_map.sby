[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I. addr_map_props.sv tri_addr_map.v --top addr_map_props
prep -top addr_map_props

[files]
rtl/include/tri_defs.vh
rtl/xbar/tri_addr_map.v
dv/formal/addr_map/addr_map_props.sv
