[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL --top jdb_out_formal jdb_pkg.sv jdb_rf_1r1w.sv jdb_fifo.sv jdb_out.sv jdb_out_formal.sv
# The beat store's contents do not matter here, so its read port is left free
cutpoint -noscopeinfo w:u_dut.read_data
prep -top jdb_out_formal

[files]
../rtl/jdb_pkg.sv
../rtl/jdb_rf_1r1w.sv
../rtl/jdb_fifo.sv
../rtl/jdb_out.sv
jdb_out_formal.sv
