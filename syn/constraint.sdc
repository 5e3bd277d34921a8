current_design $::env(DESIGN_NAME)

# CLOCK
# ASAP7 times are in picoseconds.
set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]

# PORT DELAYS
# A neighbouring block uses 20% of the cycle on each side of a port. The
# minimum input delay stands for a fast clock-to-output of the sending flop,
# and the negative minimum output delay for 20 ps of hold at the receiver.
set io_max_delay [expr {0.2 * $clk_period}]
set input_min_delay 20
set output_min_delay -20

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max_delay -clock clk $data_inputs
set_input_delay -min $input_min_delay -clock clk $data_inputs
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $output_min_delay -clock clk [all_outputs]
