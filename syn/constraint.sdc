current_design $::env(DESIGN_NAME)

# CLOCK
# ASAP7 times are in picoseconds.
set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]

# PORT DELAYS
# A neighbouring block uses 20% of the cycle on each side of a port. For hold
# the sending and receiving blocks are taken to have a clock tree like this
# one's, reaching their registers at least 130 ps after the clock port, with
# 20 ps of clock-to-output or hold time on top. Without that, every input
# bit would need a chain of hold buffers as long as this block's own tree.
set io_max_delay [expr {0.2 * $clk_period}]
set input_min_delay 150
set output_min_delay -150

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max_delay -clock clk $data_inputs
set_input_delay -min $input_min_delay -clock clk $data_inputs
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $output_min_delay -clock clk [all_outputs]
