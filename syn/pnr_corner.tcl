# Routed unit timed at one corner alone. With both corners loaded, OpenSTA matches every
# arc of the fast libraries to the slow ones and warns where they differ (the XOR, XNOR
# and half-adder cells of the fast SIMPLE library), so each corner is also timed by itself.
set corner $::env(JDB_CORNER)
source $::env(PLATFORM_DIR)/liberty_suppressions.tcl
foreach lib $::env(${corner}_LIB_FILES) {
  read_liberty $lib
}
read_db $::env(RESULTS_DIR)/5_route.odb
read_sdc $::env(RESULTS_DIR)/5_route.sdc
read_spef $::env(RESULTS_DIR)/5_route.spef
set_propagated_clock [all_clocks]

foreach delay {max min} {
  puts [format "alone %s %s %.1f" $delay $corner [sta::worst_slack -$delay]]
}
report_checks -path_delay max -format full_clock_expanded -digits 1
report_checks -path_delay min -format full_clock_expanded -digits 1
puts "== End $corner"
