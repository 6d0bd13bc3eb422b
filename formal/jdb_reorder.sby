[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL --top jdb_reorder_formal jdb_pkg.sv jdb_ram_sp.sv jdb_fifo.sv jdb_reorder.sv jdb_reorder_formal.sv
# Bin values do not steer the banks, so the bank read ports are left free
cutpoint -noscopeinfo w:u_dut.ram_rdata
prep -top jdb_reorder_formal

[files]
../rtl/jdb_pkg.sv
../rtl/jdb_ram_sp.sv
../rtl/jdb_fifo.sv
../rtl/jdb_reorder.sv
jdb_reorder_formal.sv
