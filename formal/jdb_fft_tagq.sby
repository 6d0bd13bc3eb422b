[tasks]
depth4
depth2

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=4 --top jdb_fft_tagq_formal jdb_pkg.sv jdb_fft_tagq.sv jdb_fft_tagq_formal.sv
depth2: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=2 --top jdb_fft_tagq_formal jdb_pkg.sv jdb_fft_tagq.sv jdb_fft_tagq_formal.sv
prep -top jdb_fft_tagq_formal

[files]
../rtl/jdb_pkg.sv
../rtl/jdb_fft_tagq.sv
jdb_fft_tagq_formal.sv
