`verilator_config

// Struct fields unused by one consumer are read by another on the same bus
lint_off -rule UNUSEDSIGNAL -file "*/rtl/jdb_channel.sv" -match "*Bits of signal are not used*"
