read_verilog -sv syn/jdb_fakeram_stubs.v
read_slang -D SYNTHESIS -D JDB_ASAP7_MACROS -G NUM_CHANNELS=@N@ -f rtl/jdb_rx.f --top jdb_rx_top
hierarchy -check -top jdb_rx_top
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
tee -o @STAT@ stat -top jdb_rx_top
