# done_exception_reg is loaded with every program end, and tri_dbg reads it only with
# done_valid: its exception flag needs an end outside the debug reset, and the other end it
# knows, a stopped hart, comes only while the debug reset keeps stop_request up. The miter
# starts in reset and compares every output, each payload with its valid bit.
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
