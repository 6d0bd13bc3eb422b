# Slow-corner timing after floorplan: summary, worst paths, RAM macros, ports and reset fan-out
source $::env(SCRIPTS_DIR)/load.tcl
# Without wires the timing is the same before and after macro placement
load_design 2_1_floorplan.odb 2_1_floorplan.sdc

set macros [get_cells -hierarchical -filter "ref_name =~ fake*"]
set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n i_chan_rst_n*}]]

puts "== Summary"
report_worst_slack -max -digits 1
report_tns -digits 1
puts "macros [llength $macros]"

puts "\n== Ten worst endpoints"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end

puts "\n== Worst path"
report_checks -path_delay max -format full -digits 1

puts "\n== Worst path out of a RAM macro"
report_checks -path_delay max -from $macros -format full -digits 1

puts "\n== Worst path into a RAM macro"
report_checks -path_delay max -to $macros -format full -digits 1

puts "\n== Worst path from a data input port"
report_checks -path_delay max -from $data_inputs -format full -digits 1

puts "\n== Worst path to an output port"
report_checks -path_delay max -to [all_outputs] -format full -digits 1

puts "\n== Reset fan-out"
foreach port {i_rst_n i_chan_rst_n*} {
  foreach pin [get_ports $port] {
    set name [get_full_name $pin]
    set loads [get_pins -of_objects [get_nets $name] -filter direction==input]
    puts "$name drives [llength $loads] pins after the buffering of synthesis"
  }
}
