# Top-level testbench: Verilator harness builds and the CI and long test sets.
# Included by the top Makefile; also runs alone as make -f dv/tests.mk dv-test.

DV_BUILD ?= build/dv
DV_VERILATOR ?= verilator
DV_PYTHON ?= $(or $(PYTHON),python3)
# Tests at a time, 0 to let the runner fit them to the cores and free memory
DV_JOBS ?= 0
# Compile jobs of a model build: one a core that this process may use (nproc), and 512 MB
# of free memory each, as one job of the small build peaked at 376 MB
DV_BUILD_JOBS ?= $(shell awk -v cores=$$(nproc) '/^MemAvailable:/ {jobs = int($$2 / 524288); \
  print (jobs < 1 ? 1 : jobs < cores ? jobs : cores)}' /proc/meminfo)
# Directory holding rtl/, for a build against another copy of the sources
DV_RTL_ROOT ?= .

include $(dir $(lastword $(MAKEFILE_LIST)))cover/cover.mk

DV_SOURCES := $(wildcard dv/model/*.cpp dv/tb/*.cpp dv/tests/*.cpp)
DV_HEADERS := $(wildcard dv/model/*.h dv/tb/*.h dv/tests/*.h) sw/jdb_regs.h $(COV_DEPS)
DV_RTL := $(wildcard $(DV_RTL_ROOT)/rtl/*.sv $(DV_RTL_ROOT)/rtl/*.f)
DV_CFLAGS := -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/tests -I$(CURDIR)/sw

# Optimization goes through verilated.mk, never through -CFLAGS, which would also reach the
# slow-path files. Those run once at start-up and stay at OPT_SLOW (none), because at -O2 the
# coverage set-up function alone took 20 minutes to compile. OPT_FAST covers the eval code
# and the testbench sources, where the simulation time goes.
DV_OPT := -MAKEFLAGS "OPT_FAST=-O2"
DV_SPLIT := --output-split 5000 --output-split-cfuncs 1000
DV_BASE_VFLAGS := --cc --exe --build -j $(DV_BUILD_JOBS) $(DV_OPT) $(DV_SPLIT) --assert --x-assign unique \
  --x-initial unique -Wno-fatal -Wno-lint -Wno-style -f rtl/jdb_rx.f --top-module jdb_rx_top

# Timing probe, bound into every channel of both builds, and the FFT scheduler's probe. Set
# DV_PROBE empty to build against an rtl/ that lacks the signals they read; the long timing
# tests and sched_reset_order then fail.
DV_PROBE ?= $(abspath dv/tb/jdb_timing_probe.sv dv/tb/jdb_sched_probe.sv)
DV_BASE_VFLAGS += $(DV_PROBE)
DV_VFLAGS := $(DV_BASE_VFLAGS) $(call cov_flags,jdb_rx_top)

# Macro builds: the RAM wrappers map onto the ASAP7 macro models as in synthesis. They carry
# no coverage, because the flop builds already give it.
DV_MACRO_VFLAGS := $(DV_BASE_VFLAGS) +define+JDB_ASAP7_MACROS $(abspath dv/unit/common/fakeram_models.sv)
# The part of the CI set that CI also runs on the macro build
DV_MACRO_CI := e2e_4k_sp2

.PHONY: dv-build dv-test dv-long dv-macro dv-clean dv-force

# Verilator decides itself what is stale, also across a change of DV_RTL_ROOT
dv-force:

$(DV_BUILD)/small/Vjdb_rx_top: $(DV_SOURCES) $(DV_HEADERS) $(DV_RTL) dv-force
	@mkdir -p $(DV_BUILD)/small
	@rm -f $@
	@echo "dv-build: small build (NUM_CHANNELS=1), log in $(DV_BUILD)/small.log"
	@start=$$(date +%s); cd $(DV_RTL_ROOT) && $(DV_VERILATOR) $(DV_VFLAGS) -GNUM_CHANNELS=1 \
	  --Mdir $(abspath $(DV_BUILD)/small) -CFLAGS "$(DV_CFLAGS) -DJDB_DV_CHANNELS=1" $(abspath $(DV_SOURCES)) \
	  > $(abspath $(DV_BUILD)/small.log) 2>&1 || { tail -30 $(abspath $(DV_BUILD)/small.log); exit 1; }; \
	  echo "dv-build: small build done in $$(( $$(date +%s) - start )) s"

$(DV_BUILD)/large/Vjdb_rx_top: $(DV_SOURCES) $(DV_HEADERS) $(DV_RTL) dv-force
	@mkdir -p $(DV_BUILD)/large
	@rm -f $@
	@echo "dv-build: large build (NUM_CHANNELS=2), log in $(DV_BUILD)/large.log"
	@start=$$(date +%s); cd $(DV_RTL_ROOT) && $(DV_VERILATOR) $(DV_VFLAGS) -GNUM_CHANNELS=2 \
	  --Mdir $(abspath $(DV_BUILD)/large) -CFLAGS "$(DV_CFLAGS) -DJDB_DV_CHANNELS=2" $(abspath $(DV_SOURCES)) \
	  > $(abspath $(DV_BUILD)/large.log) 2>&1 || { tail -30 $(abspath $(DV_BUILD)/large.log); exit 1; }; \
	  echo "dv-build: large build done in $$(( $$(date +%s) - start )) s"

# dv_macro_build(folder, channels)
define dv_macro_build
$(DV_BUILD)/$(1)/Vjdb_rx_top: $(DV_SOURCES) $(DV_HEADERS) $(DV_RTL) dv/unit/common/fakeram_models.sv dv-force
	@mkdir -p $(DV_BUILD)/$(1)
	@rm -f $$@
	@echo "dv-build: $(1) build (NUM_CHANNELS=$(2), macros), log in $(DV_BUILD)/$(1).log"
	@start=$$$$(date +%s); cd $(DV_RTL_ROOT) && $(DV_VERILATOR) $(DV_MACRO_VFLAGS) -GNUM_CHANNELS=$(2) \
	  --Mdir $(abspath $(DV_BUILD)/$(1)) -CFLAGS "$(DV_CFLAGS) -DJDB_DV_CHANNELS=$(2)" $(abspath $(DV_SOURCES)) \
	  > $(abspath $(DV_BUILD)/$(1).log) 2>&1 || { tail -30 $(abspath $(DV_BUILD)/$(1).log); exit 1; }; \
	  echo "dv-build: $(1) build done in $$$$(( $$$$(date +%s) - start )) s"
endef

$(eval $(call dv_macro_build,macro,1))
$(eval $(call dv_macro_build,macro-large,2))

dv-build: $(DV_BUILD)/small/Vjdb_rx_top $(DV_BUILD)/large/Vjdb_rx_top

# One test on the small build, as a mutant row names it (make dv-small-e2e_4k_cp192)
dv-small-%: $(DV_BUILD)/small/Vjdb_rx_top
	@$(DV_BUILD)/small/Vjdb_rx_top --test $* +verilator+rand+reset+2

# A build that fails is reported by the runner as a failed test set
dv-test:
	@$(MAKE) -k --no-print-directory -f dv/tests.mk dv-build $(DV_BUILD)/macro/Vjdb_rx_top || true
	@$(DV_PYTHON) scripts/run_dv.py --build $(DV_BUILD) --set ci --jobs $(DV_JOBS) --macro $(DV_MACRO_CI)

# The whole CI set on both macro builds, outside CI
dv-macro:
	@$(MAKE) -k --no-print-directory -f dv/tests.mk $(DV_BUILD)/macro/Vjdb_rx_top \
	  $(DV_BUILD)/macro-large/Vjdb_rx_top || true
	@$(DV_PYTHON) scripts/run_dv.py --build $(DV_BUILD) --set ci --jobs $(DV_JOBS) --builds macro macro-large

dv-long:
	@$(MAKE) -k --no-print-directory -f dv/tests.mk dv-build || true
	@$(DV_PYTHON) scripts/run_dv.py --build $(DV_BUILD) --set long --jobs $(DV_JOBS)

dv-clean:
	rm -rf $(DV_BUILD)
