# Own logic of a large unit: the black-boxed submodules become ports of the unit. A module
# with parameters is named after its instance, as in jdb_fifo$jdb_chest.u_write_fifo.
set top $::env(DESIGN_NAME)
foreach module $::env(SYNTH_BLACKBOXES) {
  select -assert-min 1 $top/t:$module $top/t:$module\$*
  expose -evert -sep __ $top/t:$module $top/t:$module\$*
}

# The clock pins of the cut-out submodules are left unconnected. As output ports they got an
# output buffer, and CTS then skipped the clock net and built no tree at all.
delete -port $top/w:*__i_clk
