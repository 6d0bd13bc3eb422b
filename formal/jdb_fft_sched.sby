[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 40

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top jdb_fft_sched_formal jdb_pkg.sv jdb_fft_sched.sv jdb_fft_sched_formal.sv
prep -top jdb_fft_sched_formal

[files]
../rtl/jdb_pkg.sv
../rtl/jdb_fft_sched.sv
jdb_fft_sched_formal.sv
