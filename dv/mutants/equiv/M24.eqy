# The replicated reset value is zero at either width and is extended to the
# same register, so the reset value is unchanged.
[gold]
read_verilog -sv -I@INC@ gold.v
prep -top @TOP@

[gate]
read_verilog -sv -I@INC@ gate.v
prep -top @TOP@

[strategy simple]
use sat
depth 5
