# Worst setup and hold slack at each corner, with the worst paths.
source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [file normalize [info script]]] unplaced.tcl]

# syn/flow.mk names the summary (TIMING_NAME) and, for TIMING_CORNER, gives
# the flow that corner alone in CORNERS, so only its reports are printed.
set stage $::env(TIMING_STAGE)
set summary_file $::env(REPORTS_DIR)/$::env(TIMING_NAME).txt
set time_wc [expr {[lsearch -exact $::env(CORNERS) WC] >= 0}]
set time_bc [expr {[lsearch -exact $::env(CORNERS) BC] >= 0}]

if { $stage == "final" } {
  load_design 6_final.odb 6_final.sdc

  # TIMING_SDC_FILE times the routed design with other constraints, for example the
  # current constraint.sdc after a layout made with earlier ones
  if { [env_var_exists_and_non_empty TIMING_SDC_FILE] } {
    read_sdc $::env(TIMING_SDC_FILE)
  }
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]
} else {
  # TIMING_MODULE times one module of the synthesized netlist on its own,
  # with the block's constraints applied at the module's ports.
  if { [env_var_exists_and_non_empty TIMING_MODULE] } {
    set ::env(DESIGN_NAME) $::env(TIMING_MODULE)
    load_design 1_2_yosys.v 1_2_yosys.sdc
  } else {
    load_design 1_synth.odb 1_synth.sdc
  }

  constrain_unplaced
}

set summary [open $summary_file w]
puts $summary "block $::env(DESIGN_NAME) stage $stage"

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  set setup_slack [worst_slack -corner $corner -max]
  set hold_slack [worst_slack -corner $corner -min]
  set setup_tns [total_negative_slack -corner $corner -max]
  set hold_tns [total_negative_slack -corner $corner -min]
  set line [format "corner %s setup_ws %.1f setup_tns %.1f hold_ws %.1f hold_tns %.1f" \
    $corner $setup_slack $setup_tns $hold_slack $hold_tns]
  puts $line
  puts $summary $line
}

# CELLS AND AREA
# Fill, decap and tap cells carry no logic and are left out of both figures.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set std_cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if { $type == "CORE_SPACER" || $type == "CORE_WELLTAP" } {
    continue
  }
  if { $type == "BLOCK" } {
    incr macros
  } else {
    incr std_cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $summary "instances std_cells $std_cells macros $macros"
puts $summary [format "area_um2 %.1f" $area]

# ROUTING
if { $stage == "final" } {
  set die [$block getDieArea]
  puts $summary [format "die_um %.1f %.1f" [expr {double([$die dx]) / $dbu}] \
    [expr {double([$die dy]) / $dbu}]]
  set unrouted 0
  foreach net [$block getNets] {
    if { [$net getSigType] != "SIGNAL" || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
      continue
    }
    if { [$net getWire] == "NULL" } {
      incr unrouted
      puts "unrouted net [$net getName]"
    }
  }
  puts $summary "unrouted_nets $unrouted"
}
close $summary

# WORST PATHS
if { $time_wc } {
  puts "\n=== setup, corner WC, worst path"
  report_checks -path_delay max -corner WC -fields {slew cap fanout} -digits 1

  # TIMING_REG2REG=0 leaves this report out and says so. Its collections of
  # every register pin took OpenROAD past the 23 GB of the build machine on
  # the full cluster's netlist.
  puts "\n=== setup, corner WC, worst register to register path"
  if { [env_var_exists_and_non_empty TIMING_REG2REG] && $::env(TIMING_REG2REG) == 0 } {
    puts "not reported, TIMING_REG2REG=0"
  } elseif { [llength [all_registers]] > 0 } {
    report_checks -path_delay max -corner WC -from [all_registers -clock_pins] \
      -to [all_registers -data_pins] -fields {slew cap fanout} -digits 1
  } else {
    puts "no registers"
  }

  puts "\n=== setup, corner WC, worst endpoints"
  report_checks -path_delay max -corner WC -group_path_count 30 -endpoint_path_count 1 \
    -format end -digits 1
}

if { $time_bc } {
  puts "\n=== hold, corner BC, worst path"
  report_checks -path_delay min -corner BC -fields {slew cap fanout} -digits 1

  puts "\n=== hold, corner BC, worst endpoints"
  report_checks -path_delay min -corner BC -group_path_count 30 -endpoint_path_count 1 \
    -format end -digits 1
}

# PATHS FROM THE RAMS
set rams [get_cells -hierarchical -filter "ref_name =~ fakeram*"]
if { $time_wc && [llength $rams] > 0 } {
  puts "\n=== setup, corner WC, worst path from a RAM"
  report_checks -path_delay max -corner WC -from $rams -fields {slew cap fanout} -digits 1
  puts "\n=== setup, corner WC, worst path into a RAM"
  report_checks -path_delay max -corner WC -to $rams -fields {slew cap fanout} -digits 1
}

# EXTRA PATHS
# TIMING_FROM names register patterns (for example the AMO operand
# registers) whose worst path is reported as well.
if { $time_wc && [env_var_exists_and_non_empty TIMING_FROM] } {
  foreach pattern $::env(TIMING_FROM) {
    set cells [get_cells -hierarchical $pattern]
    if { [llength $cells] == 0 } {
      puts "\n=== no register matches $pattern"
      continue
    }
    puts "\n=== setup, corner WC, worst path from $pattern"
    report_checks -path_delay max -corner WC -from $cells -fields {slew cap fanout} -digits 1
  }
}
