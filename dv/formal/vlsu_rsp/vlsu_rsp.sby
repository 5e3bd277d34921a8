[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 22
cover: mode cover
cover: depth 24
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -I. tri_vlsu_rsp.v tri_vlsu_rsp_checker.sv vlsu_rsp_env.sv --top tri_vlsu_rsp
hierarchy -top tri_vlsu_rsp
# the checker's input rules are the environment here
chformal -assert2assume tri_vlsu_rsp/*a_alloc_when_ready tri_vlsu_rsp/*a_alloc_bytes
chformal -assert2assume tri_vlsu_rsp/*a_response_in_flight tri_vlsu_rsp/*a_response_once
prep -top tri_vlsu_rsp

[files]
rtl/include/tri_defs.vh
rtl/include/tri_vec_defs.vh
rtl/vec/tri_vlsu_rsp.v
dv/checkers/tri_vlsu_rsp_checker.sv
dv/formal/vlsu_rsp/vlsu_rsp_env.sv
