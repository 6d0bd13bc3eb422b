[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS jdb_pkg.sv jdb_ram_sp_box.sv gold.sv gate.sv pair_miter.sv --top pair_miter
prep -top pair_miter

[files]
jdb_pkg.sv
jdb_ram_sp_box.sv
gold.sv
gate.sv
pair_miter.sv
