# vd_reg feeds only the register number of a step entering the check stage. Every step
# belongs to a started instruction and the start loads vd_reg, so its reset value is never
# seen. The miter of the whole unit starts in reset and compares every output in every cycle.
[options]
mode prove

[engines]
abc scorr; pdr

[script]
script tri_vlsu_miter.ys

[files]
mutated.v
rtl @RTL@
tri_vlsu_miter.ys @PROOFS@/tri_vlsu_miter.ys
tri_vlsu_miter.sv @PROOFS@/tri_vlsu_miter.sv
