# Front-end unit tests: acquisition
FRONTEND_BUILD := build/frontend
FRONTEND_RTL := rtl/jdb_pkg.sv rtl/jdb_acq_pkg.sv rtl/jdb_ram_sp.sv rtl/jdb_cordic_pkg.sv rtl/jdb_cordic_stage.sv rtl/jdb_cordic_chain.sv \
  rtl/jdb_cordic_vec.sv rtl/jdb_recip_seed_pkg.sv rtl/jdb_recip.sv rtl/jdb_acq_corr.sv rtl/jdb_acq.sv
FRONTEND_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -MAKEFLAGS OPT_FAST=-O2 $(call cov_flags,tb_acq)

# Acquisition units split out of jdb_acq
FRONTEND_RTL += rtl/jdb_acq_metric.sv rtl/jdb_acq_run.sv rtl/jdb_acq_refine.sv rtl/jdb_acq_report.sv

.PHONY: test-frontend
test-frontend: $(FRONTEND_BUILD)/obj_acq/Vtb_acq
	$(FRONTEND_BUILD)/obj_acq/Vtb_acq +verilator+rand+reset+2

$(FRONTEND_BUILD)/obj_acq/Vtb_acq: $(COV_DEPS)
$(FRONTEND_BUILD)/obj_acq/Vtb_acq: $(FRONTEND_RTL) dv/unit/frontend/tb_acq.sv
	@mkdir -p $(FRONTEND_BUILD)/obj_acq
	verilator $(FRONTEND_VFLAGS) --top-module tb_acq -Mdir $(FRONTEND_BUILD)/obj_acq \
	  $(FRONTEND_RTL) dv/unit/frontend/tb_acq.sv

# Larger acquisition sweep, outside CI: SWEEP cases from seed SWEEP_SEED
SWEEP ?= 3000
SWEEP_SEED ?= 1001

.PHONY: sweep-acq
sweep-acq: $(FRONTEND_BUILD)/obj_acq/Vtb_acq
	$(FRONTEND_BUILD)/obj_acq/Vtb_acq +verilator+rand+reset+2 +sweep=$(SWEEP) +seed=$(SWEEP_SEED)

# Equivalence proof of mutant row 1, in a copy of the sources
.PHONY: prove-mutant-01
prove-mutant-01:
	python3 dv/unit/frontend/mutant_01/prove.py $(FRONTEND_BUILD)/mutant_01

# Blind run detector alone, both lags
ACQ_RUN_RTL := rtl/jdb_pkg.sv rtl/jdb_acq_run.sv
ACQ_RUN_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -MAKEFLAGS OPT_FAST=-O2 $(call cov_flags,tb_acq_run)

.PHONY: test-acq-run
test-acq-run: $(FRONTEND_BUILD)/obj_acq_run/Vtb_acq_run
	$(FRONTEND_BUILD)/obj_acq_run/Vtb_acq_run +verilator+rand+reset+2

$(FRONTEND_BUILD)/obj_acq_run/Vtb_acq_run: $(COV_DEPS)
$(FRONTEND_BUILD)/obj_acq_run/Vtb_acq_run: $(ACQ_RUN_RTL) dv/unit/frontend/tb_acq_run.sv
	@mkdir -p $(FRONTEND_BUILD)/obj_acq_run
	verilator $(ACQ_RUN_VFLAGS) --top-module tb_acq_run \
	  -Mdir $(FRONTEND_BUILD)/obj_acq_run $(ACQ_RUN_RTL) dv/unit/frontend/tb_acq_run.sv
