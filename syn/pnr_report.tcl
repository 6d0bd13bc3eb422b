# Routed unit: cells, unrouted nets and slack at both corners after extraction
source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc
set_propagated_clock [all_clocks]

set block [ord::get_db_block]
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
set spef $::env(RESULTS_DIR)/5_route.spef
write_spef $spef
read_spef $spef

puts "== Cells"
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set type [[$inst getMaster] getType]
  if { $type == "BLOCK" } {
    incr macros
  } elseif { $type == "CORE" } {
    incr cells
  }
}
puts "cells $cells"
puts "macros $macros"

# A signal net with two or more pins and no wire was left unrouted
puts "\n== Routing"
set nets 0
set unrouted {}
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] == "NULL" } {
    lappend unrouted [$net getName]
  }
}
puts "nets $nets"
puts "unrouted nets [llength $unrouted]"
foreach name [lrange $unrouted 0 9] {
  puts "unrouted $name"
}

puts "\n== Slack"
foreach corner {WC BC} {
  foreach delay {max min} {
    puts [format "slack %s %s %.1f" $delay $corner [sta::worst_slack -corner $corner -$delay]]
  }
}

# Clock insertion delay at the sinks, from which the port minimum delays are set
puts "\n== Clock"
foreach corner {WC BC} {
  report_clock_latency -scenes $corner -digits 1
}

puts "\n== Worst setup path, WC"
report_checks -path_delay max -corner WC -format full_clock_expanded -digits 1
puts "\n== Worst hold path, BC"
report_checks -path_delay min -corner BC -format full_clock_expanded -digits 1
# Routed netlist for the gate-level checks
write_verilog -remove_cells [find_physical_only_masters] $::env(RESULTS_DIR)/5_route.v
puts "\n== End"
