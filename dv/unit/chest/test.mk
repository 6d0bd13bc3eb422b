# Estimator unit test
CHEST_BUILD := build/estimator/chest
CHEST_RTL := rtl/jdb_pkg.sv rtl/jdb_recip_seed_pkg.sv rtl/jdb_ram_sp.sv rtl/jdb_fifo.sv \
  rtl/jdb_recip.sv rtl/jdb_eq_log2_pkg.sv rtl/jdb_eq_log2.sv rtl/jdb_chest_pkg.sv \
  rtl/jdb_chest_update.sv rtl/jdb_chest_coef.sv rtl/jdb_chest_smooth_taps.sv \
  rtl/jdb_chest_smooth_lane.sv rtl/jdb_chest_smooth.sv rtl/jdb_chest.sv \
  dv/unit/chest/tb_chest.sv

# The second run holds the tracking shift at its largest value for long enough that
# every pilot phase passes its running mean and is checked in the steady state. The third
# moves the windows in FILL and checks the store kept or restarted. The fourth holds a
# restart symbol in the tracking gear until the symbol count has run 2^15 past it. The fifth
# skips the store update over a clock-step catch-up.
.PHONY: test-chest
test-chest: $(CHEST_BUILD)/Vtb_chest
	$(CHEST_BUILD)/Vtb_chest +verilator+rand+reset+2
	$(CHEST_BUILD)/Vtb_chest +verilator+rand+reset+2 +avg_track=15 +symbols=48
	$(CHEST_BUILD)/Vtb_chest +verilator+rand+reset+2 +moves=1
	$(CHEST_BUILD)/Vtb_chest +verilator+rand+reset+2 +retire=1
	$(CHEST_BUILD)/Vtb_chest +verilator+rand+reset+2 +skip=1

$(CHEST_BUILD)/Vtb_chest: $(COV_DEPS)
$(CHEST_BUILD)/Vtb_chest: $(CHEST_RTL) dv/unit/chest/tb_chest.cpp dv/unit/chest/test.mk
	@mkdir -p $(CHEST_BUILD)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -MAKEFLAGS OPT_FAST=-O2 --top-module tb_chest -Mdir $(CHEST_BUILD) $(call cov_flags,tb_chest) \
	  $(CHEST_RTL) dv/unit/chest/tb_chest.cpp -o Vtb_chest
