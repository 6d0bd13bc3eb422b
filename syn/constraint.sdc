# One clock at the 409.6 MHz sample rate; ASAP7 works in picoseconds
set clk_period 2441
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# I/O budget as a share of the period, counted from the flop of the neighbouring unit
set io_max [expr {$clk_period * 0.25}]
set io_min [expr {$clk_period * 0.02}]

# Every port faces a flop of another unit, which in the whole design hangs on the same
# balanced clock tree as this unit's own flops and RAM macros. We add the tree's latency to
# every port delay, so a unit is neither charged for it on one side nor credited on the
# other. The figure is the earliest flop clock of the tree that CTS built for jdb_reorder at
# BC (244 ps, macro pins up to 445 ps), rounded down. The same figure is used at WC, where
# the tree is about 160 ps later, because the early figure is the safe one for hold on
# both sides and the setup slack at the ports is several times that difference.
set tree_latency 240
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max [expr {$tree_latency + $io_max}] -clock core_clock $data_inputs
set_input_delay -min $tree_latency -clock core_clock $data_inputs
set_output_delay -max [expr {$io_max - $tree_latency}] -clock core_clock [all_outputs]
set_output_delay -min [expr {$io_min - $tree_latency}] -clock core_clock [all_outputs]
