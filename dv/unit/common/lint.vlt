`verilator_config

// Linted alone, a unit leaves unused the package constants that other units read
lint_off -rule UNUSEDPARAM -file "*rtl/jdb_pkg.sv"
