# Worst setup path at WC of each path group of a synthesized block.
source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [file normalize [info script]]] unplaced.tcl]

load_design 1_synth.odb 1_synth.sdc
constrain_unplaced

# GROUPS
# A group is a label and its -from, -through and -to patterns. A pattern
# starting with "port:" names ports, "net:" the loads of nets, "ram" the RAM
# macros, "registers" the clock pins of every register, and any other
# pattern the registers whose full name matches. An empty list leaves the
# option out.
set groups {}

if { $::env(DESIGN_NAME) == "tri_core" } {
  set request {e_exc* e_mem_req* m_data_req_addr* m_data_req_index* m_data_req_dest*}
  lappend groups [list "decode to the mapping port" {} {} {port:m_map_addr*}]
  lappend groups [list "decode into the request registers" {} {} $request]
  lappend groups [list "mapping port into the request registers" \
    {port:m_map_dest* port:m_map_index*} {} $request]
  set entries {*u_vmem?g_table?clean_reg* *u_vmem?g_table?known_reg* *u_vmem?g_table?first_reg*
    *u_vmem?g_table?last_reg*}
  set offsets {e_vmem_low* e_vmem_high*}
  lappend groups [list "vector range and fast check to the ordering entries" \
    [concat {e_rs1_value*} $offsets] {} $entries]
  lappend groups [list "vector range and fast check to the dispatch check bit" \
    [concat {e_rs1_value*} $offsets] {} {*u_vdisp?mv_checked_reg*}]
  lappend groups [list "decode through the stride multiplier to the range offsets" {} {} $offsets]
}

if { $::env(DESIGN_NAME) == "tri_icache" } {
  lappend groups [list "fill registers to registers and the RAM" \
    {*u_refill?fill* *u_tags?victim*} {} {* ram}]
  lappend groups [list "into the pseudo-LRU bits" {} {} {*u_tags?plru_reg*}]
}

if { $::env(DESIGN_NAME) == "tri_tile" } {
  set request {*u_core/e_exc* *u_core/e_mem_req* *u_core/m_data_req_addr*
    *u_core/m_data_req_index* *u_core/m_data_req_dest*}
  lappend groups [list "through the crossbar to the bank port" {} {net:bank_req*} {}]
  lappend groups [list "registers through the bank port" {registers} {net:bank_req*} {}]
  lappend groups [list "bank port to the RAM pins" {} {net:bank_req*} {ram}]
  lappend groups [list "core decode through the mapper" {} {net:*u_core_map.addr*} $request]
  lappend groups [list "core decode into the request registers" {} {} $request]
  lappend groups [list "into the instruction cache" {} {} {*u_icache/*}]
  lappend groups [list "instruction cache fill registers to registers and the RAM" \
    {*u_icache*u_refill?fill* *u_icache*u_tags?victim*} {} {* ram}]
}

# The cluster is timed whole. Each group ends at the registers of one kind
# of unit, in every instance of it, so its worst path is that unit's worst
# path in the assembled netlist.
if { $::env(DESIGN_NAME) == "tri_cluster" } {
  foreach {label pattern} {
    "into the cores" *u_core/*
    "into the vector units" *u_vec/*
    "into the vector load-store units" *u_vlsu/*
    "into the instruction caches" *u_icache/*
    "into the tile crossbars" *u_tilexbar/*
    "into the banks" *u_bank/*
    "into the network" *u_net/*
    "into the system node" *u_sysnode/*
    "into the DMA engine" *u_sysnode/u_dma/*
    "into the AXI ports" *u_sysnode/u_axi/*
  } {
    lappend groups [list $label {} {} [list $pattern]]
  }
  lappend groups [list "into the RAMs" {} {} {ram}]
}

# Full names of the registers, taken once, since the cluster has over a
# million of them.
proc register_names { } {
  global register_list
  if { ![info exists register_list] } {
    set register_list {}
    foreach register [all_registers -cells] {
      lappend register_list [get_full_name $register] $register
    }
  }
  return $register_list
}

proc group_objects { patterns } {
  set objects {}
  foreach pattern $patterns {
    if { $pattern == "ram" } {
      set found [get_cells -hierarchical -filter "ref_name =~ fakeram*"]
    } elseif { $pattern == "registers" } {
      set found [all_registers -clock_pins]
    } elseif { [string match "port:*" $pattern] } {
      set found [get_ports [string range $pattern 5 end]]
    } elseif { [string match "net:*" $pattern] } {
      # The load pins stand for the nets, because -through with nets of
      # the hierarchical netlist crashes this OpenSTA.
      set nets [get_nets -hierarchical [string range $pattern 4 end]]
      set found [get_pins -of_objects $nets -filter "direction == input"]
    } else {
      set found {}
      foreach {name register} [register_names] {
        if { [string match $pattern $name] } {
          lappend found $register
        }
      }
    }
    if { [llength $found] == 0 } {
      error "no object matches $pattern"
    }
    set objects [concat $objects $found]
  }
  return $objects
}

# Latest arrival at the drivers of the nets matching a pattern, which is
# the arrival at a block boundary such as the bank port.
proc latest_arrival { pattern } {
  set latest -1
  set where ""
  set nets [get_nets -hierarchical $pattern]
  foreach pin [get_pins -of_objects $nets -filter "direction == output"] {
    foreach edge {arrival_max_rise arrival_max_fall} {
      set arrival [get_property $pin $edge]
      if { $arrival != "" && $arrival > $latest } {
        set latest $arrival
        set where [get_full_name $pin]
      }
    }
  }
  if { $latest < 0 } {
    error "no arrival at the drivers of $pattern"
  }
  return [format "%.1f ps at %s" $latest $where]
}

# REPORTS
foreach group $groups {
  lassign $group label from through to
  set options {}
  if { [llength $from] > 0 } {
    lappend options -from [group_objects $from]
  }
  if { [llength $through] > 0 } {
    lappend options -through [group_objects $through]
  }
  if { [llength $to] > 0 } {
    lappend options -to [group_objects $to]
  }
  puts "\n=== setup, corner WC, $label"
  if { [llength [find_timing_paths -path_delay max -corner WC {*}$options]] == 0 } {
    error "no path in the group $label"
  }
  report_checks -path_delay max -corner WC {*}$options -fields {fanout} -digits 1
  foreach pattern $through {
    if { [string match "net:*" $pattern] } {
      puts "latest arrival on $pattern: [latest_arrival [string range $pattern 4 end]]"
    }
  }
}
