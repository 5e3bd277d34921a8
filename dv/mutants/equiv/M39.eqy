# The wider sign replication is cut back to the 32-bit operand on assignment,
# so the extended dividend is unchanged.
[gold]
read_verilog -sv -I@INC@ gold.v
prep -top @TOP@

[gate]
read_verilog -sv -I@INC@ gate.v
prep -top @TOP@

[strategy simple]
use sat
depth 5
