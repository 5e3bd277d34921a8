# The loop runs once past the last core, whose port index wraps onto a port
# already visited with the same outcome. Only the loop variable differs.
[gold]
read_verilog -sv -I@INC@ gold.v
prep -top @TOP@

[gate]
read_verilog -sv -I@INC@ gate.v
prep -top @TOP@

[match @TOP@]
gold-nomatch j
gate-nomatch j

[strategy sby]
use sby
depth 5
engine smtbmc
