# Fine-timing discriminator against a double-precision model
ALIGN_BUILD := $(BUILD)/align
ALIGN_RTL := rtl/jdb_pkg.sv rtl/jdb_cordic_pkg.sv rtl/jdb_recip_seed_pkg.sv rtl/jdb_align_pkg.sv \
  rtl/jdb_rf_1r1w.sv rtl/jdb_cordic_stage.sv rtl/jdb_cordic_chain.sv rtl/jdb_cordic_rot.sv \
  rtl/jdb_recip.sv rtl/jdb_align_term.sv rtl/jdb_align_trust.sv \
  rtl/jdb_align_search.sv rtl/jdb_align_solve.sv rtl/jdb_align.sv dv/unit/align/tb_align.sv

.PHONY: test-align
# The two seeds run side by side, each into its own log
test-align: $(ALIGN_BUILD)/Vtb_align
	@for seed in 1 2; do \
	  $(ALIGN_BUILD)/Vtb_align +verilator+rand+reset+2 +seed=$$seed > $(ALIGN_BUILD)/seed$$seed.log 2>&1 & \
	  eval pid$$seed=$$!; \
	done; \
	wait $$pid1; status1=$$?; wait $$pid2; status2=$$?; \
	for seed in 1 2; do echo "seed $$seed"; cat $(ALIGN_BUILD)/seed$$seed.log; done; \
	test $$status1 -eq 0 && test $$status2 -eq 0

$(ALIGN_BUILD)/Vtb_align: $(ALIGN_RTL) dv/unit/align/tb_align.cpp dv/unit/align/test.mk $(COV_DEPS)
	@mkdir -p $(ALIGN_BUILD)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -CFLAGS -std=c++17 -MAKEFLAGS OPT_FAST=-O2 --top-module tb_align -Mdir $(ALIGN_BUILD) \
	  $(call cov_flags,tb_align) $(ALIGN_RTL) dv/unit/align/tb_align.cpp -o Vtb_align \
	  > $(ALIGN_BUILD)/build.log 2>&1 || { tail -30 $(ALIGN_BUILD)/build.log; exit 1; }
