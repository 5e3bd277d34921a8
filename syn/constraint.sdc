current_design $::env(DESIGN_NAME)

# CLOCK
# ASAP7 times are in picoseconds.
set clk_period 3000
set clk_port [get_ports -quiet clk]
if { [llength $clk_port] } {
  create_clock -name clk -period $clk_period $clk_port
} else {
  create_clock -name clk -period $clk_period
}

# PORT DELAYS
# A neighbouring block uses 20% of the cycle on each side of a port.
#
# On a chip the clock reaches the registers of neighbouring blocks at the
# same time, within the skew of the top-level tree, and that time is each
# block's own tree latency, which differs by corner (a two-level tree here
# reaches its registers after about 75 ps at BC and 165 ps at WC). So every
# port delay is referred to the clock at one register of this block, its
# reference register, rather than to the clock port. Before the clock tree
# that register sees the ideal clock, and after it the propagated clock of
# its leaf.
#
# For hold, a block's outputs change no earlier than port_min_delay after
# the clock at its reference register, and its inputs are taken to change
# no earlier than the same time. 40 ps covers a flip-flop's hold time in this
# library (at most 23.5 ps at WC) with room for the skew between two leaves,
# and is about the fastest flip-flop's clock-to-output time at BC (32 ps)
# plus an output buffer, so neither side needs many hold buffers.
set io_max_delay   [expr {0.2 * $clk_period}]
set port_min_delay 40

# A block without a register (tri_port_gate, tri_xbar_core_map) has no clock
# tree, so its port delays refer to the ideal clock, and every path runs from
# an input to an output within 1800 ps.
set ref_names {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend ref_names [get_full_name $pin]
}
set ref_args {}
if { [llength $ref_names] } {
  set ref_args [list -reference_pin [get_pins [lindex [lsort $ref_names] 0]]]
} elseif { [llength $clk_port] } {
  error "constraint.sdc: $::env(DESIGN_NAME) has a clock port but no register to refer its port delays to"
}

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max_delay -clock clk {*}$ref_args $data_inputs
set_input_delay -min $port_min_delay -clock clk {*}$ref_args $data_inputs
set_output_delay -max $io_max_delay -clock clk {*}$ref_args [all_outputs]
set_output_delay -min [expr {-$port_min_delay}] -clock clk {*}$ref_args [all_outputs]
