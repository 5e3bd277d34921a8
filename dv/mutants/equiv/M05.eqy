# The loop runs once past the last entry, which reads no slot and writes no
# order bit. Only the loop variables differ, so they are not matched.
[gold]
read_verilog -sv -I@INC@ gold.v
prep -top @TOP@

[gate]
read_verilog -sv -I@INC@ gate.v
prep -top @TOP@

[match @TOP@]
gold-nomatch i
gold-nomatch j
gate-nomatch i
gate-nomatch j

[strategy sby]
use sby
depth 5
engine smtbmc
