# use_vs2_reg reaches tri_vec only through sb_rd_a, which tri_vec reads only in the
# scoreboard answer sb_ok, and the sequencer acts on that answer only while busy. The miter
# closes that loop with free owner bits, starts in reset and compares every other output.
[options]
mode prove

[engines]
abc pdr

[script]
read -formal -I@INC@ gold.v gate.v
read -formal -I@INC@ @RTL@/vec/tri_vec_alu_simd.v @RTL@/vec/tri_vec_alu_elem.v
read -formal -I@INC@ @RTL@/vec/tri_vec_fxp.v @RTL@/vec/tri_vec_fxp_lane.v
read -formal miter.sv
prep -top tri_mutant_miter
flatten
opt -full

[files]
gold.v
gate.v
miter.sv
