# Tracking unit tests: pass-1 fit against a double-precision model, symbol banks
TRACKING_BUILD := build/tracking
TRACKING_RTL := rtl/jdb_pkg.sv rtl/jdb_cordic_pkg.sv rtl/jdb_recip_seed_pkg.sv \
  rtl/jdb_cmult.sv rtl/jdb_cordic_stage.sv rtl/jdb_cordic_chain.sv rtl/jdb_cordic_vec.sv rtl/jdb_recip.sv \
  rtl/jdb_track_mul.sv rtl/jdb_track_solve.sv rtl/jdb_cp_track.sv \
  dv/unit/tracking/tb_cp_track.sv

# The seed also picks the initial flop values and the reset length of the fit test
TRACKING_SEEDS := 1 2 3 4 5 6 7 8 9 10 11 12

.PHONY: test-tracking
test-tracking: $(TRACKING_BUILD)/fit/Vtb_cp_track $(TRACKING_BUILD)/banks/Vjdb_reorder
	@for seed in $(TRACKING_SEEDS); do \
	  for mode in 4k 8k; do \
	    echo "tb_cp_track +seed=$$seed +mode=$$mode"; \
	    $(TRACKING_BUILD)/fit/Vtb_cp_track +verilator+rand+reset+2 +verilator+seed+$$seed \
	      +seed=$$seed +mode=$$mode || exit 1; \
	  done; \
	done
	$(TRACKING_BUILD)/banks/Vjdb_reorder +verilator+rand+reset+2

$(TRACKING_BUILD)/fit/Vtb_cp_track $(TRACKING_BUILD)/banks/Vjdb_reorder: $(COV_DEPS)
$(TRACKING_BUILD)/fit/Vtb_cp_track: $(TRACKING_RTL) dv/unit/tracking/tb_cp_track.cpp \
  dv/unit/tracking/test.mk
	@mkdir -p $(TRACKING_BUILD)/fit
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -MAKEFLAGS OPT_FAST=-O2 --top-module tb_cp_track -Mdir $(TRACKING_BUILD)/fit $(call cov_flags,tb_cp_track) \
	  $(TRACKING_RTL) dv/unit/tracking/tb_cp_track.cpp -o Vtb_cp_track \
	  > $(TRACKING_BUILD)/fit/build.log 2>&1 || { tail -30 $(TRACKING_BUILD)/fit/build.log; exit 1; }

TRACKING_BANKS_RTL := rtl/jdb_pkg.sv rtl/jdb_ram_sp.sv rtl/jdb_fifo.sv rtl/jdb_reorder.sv

$(TRACKING_BUILD)/banks/Vjdb_reorder: $(TRACKING_BANKS_RTL) dv/unit/tracking/tb_reorder.cpp \
  dv/unit/tracking/test.mk
	@mkdir -p $(TRACKING_BUILD)/banks
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -MAKEFLAGS OPT_FAST=-O2 --top-module jdb_reorder -Mdir $(TRACKING_BUILD)/banks $(call cov_flags,jdb_reorder) \
	  $(TRACKING_BANKS_RTL) dv/unit/tracking/tb_reorder.cpp -o Vjdb_reorder \
	  > $(TRACKING_BUILD)/banks/build.log 2>&1 || { tail -30 $(TRACKING_BUILD)/banks/build.log; exit 1; }
