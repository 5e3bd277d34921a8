# A packed step of a load always starts at its first byte, so the mutated byte count differs
# only for store steps, whose response entries never read it. The miter of the whole unit
# starts in reset and compares every output in every cycle.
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
