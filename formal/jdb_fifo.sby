[tasks]
depth4
depth3

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=4 --top jdb_fifo_formal jdb_fifo.sv jdb_fifo_formal.sv
depth3: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=3 --top jdb_fifo_formal jdb_fifo.sv jdb_fifo_formal.sv
prep -top jdb_fifo_formal

[files]
../rtl/jdb_fifo.sv
jdb_fifo_formal.sv
