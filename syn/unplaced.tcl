# Constraints added to constraint.sdc when a netlist is timed before placement.
proc constrain_unplaced { } {
  # Before placement the reset net is one unbuffered net with the fanout of
  # every control register, so only paths from the other data ports and the
  # registers are timed here. The routed run times the reset as well.
  set_false_path -from [get_ports rst_n]

  # In the cluster the reset leaves the synchronizer's last register and is
  # cut there in the same way.
  set reset_sync [get_cells -quiet u_rst_sync.stage_reg*]
  if { [llength $reset_sync] > 0 } {
    set_false_path -from $reset_sync
  }

  # No clock latency is set: the port delays of constraint.sdc are referred
  # to the clock at a reference register, so before the clock tree they are
  # referred to the same ideal edge as every register.
}
