# Elaboration check: no latch, combinational loop, undriven or multiply driven net
yosys -import

# The RAM macros stay black boxes, as in synthesis
set args [list -f rtl/tri_cluster.f -f rtl/sim_models.f +incdir+rtl/include --top tri_cluster \
  --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeram7_256x256 \
  --blackboxed-module fakeregfile_64x64]
foreach param $::env(PARAMS) {
  lappend args -G $param
}
read_slang {*}$args

hierarchy -check -top tri_cluster
yosys proc
flatten
opt_clean
check -assert -nolatches
stat -top tri_cluster
