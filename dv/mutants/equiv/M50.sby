# vd_reg reaches tri_vec only as rd_d_reg, the register file address of the old destination
# and the index of the scoreboard bit in sb_ok. The miter models both from free register and
# owner vectors, starts in reset and compares every other output.
[options]
mode prove

[engines]
abc pdr

[script]
read -formal -I@INC@ gold.v gate.v
read -formal -I@INC@ @RTL@/vec/tri_vec_mul.v @RTL@/vec/tri_vec_div.v
read -formal miter.sv
prep -top tri_mutant_miter
flatten
opt -full

[files]
gold.v
gate.v
miter.sv
