read_slang -D SYNTHESIS -G NUM_CHANNELS=@N@ -f rtl/jdb_rx.f --top jdb_rx_top
hierarchy -check -top jdb_rx_top
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
