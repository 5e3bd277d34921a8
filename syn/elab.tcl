# Elaboration check: no latch, combinational loop, undriven or multiply driven net
yosys -import

set args [list -f rtl/tri_cluster.f -f rtl/sim_models.f +incdir+rtl/include --top tri_cluster --ignore-initial]
foreach param $::env(PARAMS) {
  lappend args -G $param
}
read_slang {*}$args

hierarchy -check -top tri_cluster
proc
flatten
opt_clean
check -assert -nolatches
stat -top tri_cluster
