# prv_machine_reg is loaded at every entry into debug mode, and it is read only through dcsr,
# which exists only in debug mode, and as mode_machine with mode_write, which only a resume
# raises. The miter starts in reset, keeps debug CSR accesses to debug mode as decode does and
# compares every output whenever the core reads it.
[options]
mode prove

[engines]
abc pdr

[script]
read -formal -I@INC@ gold.v gate.v
read -formal -I@INC@ miter.sv
prep -top tri_mutant_miter
flatten
opt -full

[files]
gold.v
gate.v
miter.sv
