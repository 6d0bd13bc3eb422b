# Equalizer unit test
EQ_BUILD := build/estimator/eq
EQ_RTL := rtl/jdb_pkg.sv rtl/jdb_recip_seed_pkg.sv rtl/jdb_cmult.sv rtl/jdb_recip.sv \
  rtl/jdb_eq_log2_pkg.sv rtl/jdb_eq_log2.sv rtl/jdb_chest_pkg.sv rtl/jdb_eq.sv dv/unit/eq/tb_eq.sv

.PHONY: test-eq
test-eq: $(EQ_BUILD)/Vtb_eq
	$(EQ_BUILD)/Vtb_eq +verilator+rand+reset+2

$(EQ_BUILD)/Vtb_eq: $(COV_DEPS)
$(EQ_BUILD)/Vtb_eq: $(EQ_RTL) dv/unit/eq/tb_eq.cpp dv/unit/eq/test.mk
	@mkdir -p $(EQ_BUILD)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -MAKEFLAGS OPT_FAST=-O2 --top-module tb_eq -Mdir $(EQ_BUILD) $(call cov_flags,tb_eq) \
	  $(EQ_RTL) dv/unit/eq/tb_eq.cpp -o Vtb_eq
