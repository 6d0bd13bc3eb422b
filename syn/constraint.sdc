# One clock at the 409.6 MHz sample rate; ASAP7 works in picoseconds
set clk_period 2441
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# I/O budget as a share of the period, with separate hold-side minima
set io_max [expr {$clk_period * 0.25}]
set io_min [expr {$clk_period * 0.02}]
# Inputs are driven by flops of other units, which in the whole design hang on the same
# balanced clock tree as the RAM macros. We take the earliest flop clock of the tree that
# CTS built for jdb_reorder, 244 ps at BC (its macro clock pins reach 445 ps), plus a
# flop's BC clock-to-output of about 30 ps, and round down to 240 ps. Counted from an ideal
# clock instead, a 49 ps minimum asked for hold buffers on nearly every input path of a
# unit with macros.
set input_min 240
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]
