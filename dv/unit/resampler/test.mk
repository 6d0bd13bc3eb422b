# Half-band and resampler unit tests: committed tables, then the chained RTL against a
# double-precision model

RESAMPLER_DIR := dv/unit/resampler
RESAMPLER_BUILD := $(BUILD)/resampler
RESAMPLER_RTL := rtl/jdb_pkg.sv rtl/jdb_sample_pkg.sv rtl/jdb_halfband_coef_pkg.sv rtl/jdb_farrow_coef_pkg.sv \
  rtl/jdb_halfband_rail.sv rtl/jdb_halfband.sv rtl/jdb_half_phase.sv rtl/jdb_farrow_rail.sv rtl/jdb_resampler.sv \
  $(RESAMPLER_DIR)/jdb_resampler_tb.sv

.PHONY: test-resampler

$(RESAMPLER_BUILD)/Vjdb_resampler_tb: $(COV_DEPS)
$(RESAMPLER_BUILD)/Vjdb_resampler_tb: $(RESAMPLER_RTL) $(RESAMPLER_DIR)/tb_resampler.cpp
	@mkdir -p $(RESAMPLER_BUILD)
	$(VERILATOR) --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -MAKEFLAGS OPT_FAST=-O1 -Mdir $(RESAMPLER_BUILD)/obj --top-module jdb_resampler_tb $(call cov_flags,jdb_resampler_tb) \
	  -o ../Vjdb_resampler_tb $(RESAMPLER_RTL) $(RESAMPLER_DIR)/tb_resampler.cpp > $(RESAMPLER_BUILD)/build.log

test-resampler: $(RESAMPLER_BUILD)/Vjdb_resampler_tb
	$(PYTHON) scripts/design_halfband.py --out $(RESAMPLER_BUILD)/jdb_halfband_coef_pkg.sv
	cmp rtl/jdb_halfband_coef_pkg.sv $(RESAMPLER_BUILD)/jdb_halfband_coef_pkg.sv
	$(PYTHON) scripts/design_farrow.py --out $(RESAMPLER_BUILD)/jdb_farrow_coef_pkg.sv
	cmp rtl/jdb_farrow_coef_pkg.sv $(RESAMPLER_BUILD)/jdb_farrow_coef_pkg.sv
	$(PYTHON) $(RESAMPLER_DIR)/check_coef.py
	$(PYTHON) $(RESAMPLER_DIR)/resampler_test.py gen $(RESAMPLER_BUILD)/stimulus.txt
	$(RESAMPLER_BUILD)/Vjdb_resampler_tb $(RESAMPLER_BUILD)/stimulus.txt \
	  $(RESAMPLER_BUILD)/observed.txt +verilator+rand+reset+2
	$(PYTHON) $(RESAMPLER_DIR)/resampler_test.py check $(RESAMPLER_BUILD)/observed.txt
