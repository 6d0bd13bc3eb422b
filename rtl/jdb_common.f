rtl/jdb_pkg.sv
rtl/jdb_cordic_pkg.sv
rtl/jdb_recip_seed_pkg.sv
rtl/jdb_ram_sp.sv
rtl/jdb_rf_1r1w.sv
rtl/jdb_fifo.sv
rtl/jdb_cmult.sv
rtl/jdb_cordic_stage.sv
rtl/jdb_cordic_chain.sv
rtl/jdb_cordic_rot.sv
rtl/jdb_cordic_vec.sv
rtl/jdb_recip.sv
