`verilator_config

// Each unit netlist is verilated on its own, so that memory is bounded by the largest unit
hier_block -module "*_netlist"
