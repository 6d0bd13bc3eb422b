[gold]
read_slang -D SYNTHESIS jdb_pkg.sv jdb_ram_sp_box.sv gold.sv --top jdb_acq_corr
prep -top jdb_acq_corr
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS jdb_pkg.sv jdb_ram_sp_box.sv gate_eqy.sv --top jdb_acq_corr
prep -top jdb_acq_corr
memory_map
opt_clean

# The mutant writes the even-sample registers in more cycles, so they are left unmatched
[match jdb_acq_corr]
gold-nomatch even_x_r
gold-nomatch even_count_r
gate-nomatch even_x_r
gate-nomatch even_count_r

# The SAT strategy closes most partitions in a second; the rest go to the PDR engine
[strategy sat]
use sat
depth 10

[strategy sby]
use sby
depth 20
engine abc pdr
