# The copy loop runs once past the last register, where every copy is out of range and
# the writes are dropped. Only the loop variable differs, so it is not matched.
[gold]
read_verilog -sv -I@INC@ gold.v
prep -top @TOP@

[gate]
read_verilog -sv -I@INC@ gate.v
prep -top @TOP@

[match @TOP@]
gold-nomatch g
gate-nomatch g

[strategy sat]
use sat
depth 1
