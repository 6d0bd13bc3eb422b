# Control unit test: registers, map and channel control
CONTROL_BUILD := build/control/test
CONTROL_RTL := rtl/jdb_pkg.sv rtl/jdb_ram_sp.sv rtl/jdb_map_lfsr_pkg.sv rtl/jdb_map_stream.sv \
	rtl/jdb_map_phase.sv rtl/jdb_map_expand.sv rtl/jdb_map.sv rtl/jdb_chan_ctrl.sv \
	rtl/jdb_regs_chan.sv rtl/jdb_regs.sv dv/unit/control/jdb_control_tb.sv

.PHONY: test-control
test-control:
	@mkdir -p $(CONTROL_BUILD)
	verilator --cc --exe --build --assert -Wno-fatal -Wno-UNUSEDPARAM --x-assign unique --x-initial unique \
		-MAKEFLAGS OPT_FAST=-O2 -CFLAGS -I$(CURDIR)/sw --top-module jdb_control_tb --Mdir $(CONTROL_BUILD) \
		$(call cov_flags,jdb_control_tb) \
		-o Vtest_control $(CONTROL_RTL) dv/unit/control/test_control.cpp
	$(CONTROL_BUILD)/Vtest_control +verilator+rand+reset+2
