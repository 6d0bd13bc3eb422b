[tasks]
prove
cancel

[options]
mode prove

[engines]
abc pdr

[script]
prove: read_slang -D SYNTHESIS -D FORMAL --top jdb_map_formal jdb_pkg.sv jdb_map_lfsr_pkg.sv jdb_ram_sp.sv jdb_map_expand.sv jdb_map_phase.sv jdb_map_stream.sv jdb_map.sv jdb_map_formal.sv
cancel: read_slang -D SYNTHESIS -D FORMAL -G CANCEL_AT_OPEN=1 --top jdb_map_formal jdb_pkg.sv jdb_map_lfsr_pkg.sv jdb_ram_sp.sv jdb_map_expand.sv jdb_map_phase.sv jdb_map_stream.sv jdb_map.sv jdb_map_formal.sv
# Table contents do not steer the commit, so every table read is left free
cutpoint -noscopeinfo w:u_dut.excl_rdata w:u_dut.coef_rdata
cutpoint -noscopeinfo w:u_dut.u_expand.i_cfg w:u_dut.u_expand.i_cp_index w:u_dut.u_expand.i_word_data
cutpoint -noscopeinfo w:u_dut.u_stream.i_bank_cfg w:u_dut.u_stream.i_cp_index w:u_dut.u_stream.i_word_data
prep -top jdb_map_formal

[files]
../rtl/jdb_pkg.sv
../rtl/jdb_map_lfsr_pkg.sv
../rtl/jdb_ram_sp.sv
../rtl/jdb_map_expand.sv
../rtl/jdb_map_phase.sv
../rtl/jdb_map_stream.sv
../rtl/jdb_map.sv
jdb_map_formal.sv
