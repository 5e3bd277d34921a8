# The loop runs once past the last request bit, which reads nothing and
# changes no output. Only the loop variable differs, so it is not matched.
[gold]
read_verilog -sv -I@INC@ gold.v
prep -top @TOP@

[gate]
read_verilog -sv -I@INC@ gate.v
prep -top @TOP@

[match @TOP@]
gold-nomatch i
gate-nomatch i

[strategy sby]
use sby
depth 5
engine smtbmc
