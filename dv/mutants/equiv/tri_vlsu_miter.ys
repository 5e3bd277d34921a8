# Flat original and mutated tri_vlsu side by side in the vector load-store unit miter
# Registers without reset and undefined constants start at zero in both copies.
read -formal -Irtl/include rtl/vec/tri_vlsu.v rtl/vec/tri_vlsu_decode.v rtl/vec/tri_vlsu_operand.v
read -formal -Irtl/include rtl/vec/tri_vlsu_agen.v rtl/vec/tri_vlsu_check.v rtl/vec/tri_vlsu_rsp.v
read -formal -Irtl/include rtl/vec/tri_vlsu_precheck.v rtl/vec/tri_vlsu_walk.v
read -formal -Irtl/include rtl/vec/tri_vlsu_probe.v rtl/vec/tri_vlsu_probe_slice.v
read -formal -Irtl/include rtl/xbar/tri_xbar_core_map.v rtl/xbar/tri_addr_map.v rtl/core/tri_pmp.v
design -save original
read_verilog -formal -sv -overwrite -Irtl/include mutated.v
hierarchy -top tri_vlsu
proc
flatten
rename tri_vlsu tri_vlsu_gate
design -stash gate
design -load original
hierarchy -top tri_vlsu
proc
flatten
design -copy-from gate tri_vlsu_gate
read -formal -Irtl/include tri_vlsu_miter.sv
prep -top tri_mutant_miter
flatten
setundef -zero -init
opt -full
techmap
opt -fast
setundef -zero
