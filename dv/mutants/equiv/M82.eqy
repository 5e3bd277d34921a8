# The fan-out loop runs once past the last core, and its assignments to bit 4 of the
# three per-core outputs lie outside the ports, so they are dropped and no output changes.
[gold]
read_verilog -sv -I@INC@ gold.v
prep -top @TOP@

[gate]
read_verilog -sv -I@INC@ gate.v
prep -top @TOP@

[strategy sby]
use sby
depth 5
engine smtbmc
