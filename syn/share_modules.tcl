# Sourced by the flow's canonicalize step (SYNTH_CANONICALIZE_TCL) for the
# tile and the cluster. The frontend gives every instance a module of its own;
# syn/share_modules.py keeps one module for the identical ones, so that
# hierarchical synthesis maps each distinct module once. The report
# synth_shared_modules.txt lists the copies found and kept per source module.
set share_dir [file dirname [file normalize [info script]]]
set unshared $::env(RESULTS_DIR)/1_0_unshared.rtlil
set shared $::env(RESULTS_DIR)/1_0_shared.rtlil
write_rtlil $unshared
# The tile holds little logic of its own and would be flattened into the
# cluster. It is kept, so that a tile can be timed and simulated as a netlist.
# The flow's size rule (keep_hierarchy -min_cost) does not look inside a
# module that is already kept, and would flatten the whole tile into one
# module that Yosys cannot map in hours, so the tile's units are kept too.
set keep_args {}
foreach module {tri_tile tri_core tri_vec tri_vlsu tri_icache tri_bank tri_tilexbar} {
  lappend keep_args --keep $module
}
exec $::env(PYTHON_EXE) $share_dir/share_modules.py $unshared $shared \
  --report $::env(REPORTS_DIR)/synth_shared_modules.txt {*}$keep_args >@ stdout 2>@ stderr
design -reset
read_rtlil $shared
hierarchy -check -top $::env(DESIGN_NAME)
file delete $unshared $shared

# Each module named in SYNTH_FLATTEN_MODULES (syn/config.mk) becomes one level
# of the netlist, with its submodules flattened into it, as when it is
# synthesized on its own.
foreach module [env_var_or_empty SYNTH_FLATTEN_MODULES] {
  select -assert-mod-count 1 $module
  flatten $module
}
hierarchy -check -top $::env(DESIGN_NAME)
