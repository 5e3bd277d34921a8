# negate_b_reg is loaded from stage A in every cycle in which a group moves on, and its value
# reaches an output only with m_valid. The miter starts in reset and compares the results
# whenever m_valid is high.
[options]
mode prove

[engines]
abc pdr

[script]
read -formal -I@INC@ gold.v gate.v
read -formal miter.sv
prep -top tri_mutant_miter
flatten
opt -full

[files]
gold.v
gate.v
miter.sv
