# Jindabyne-OFDM build and test entry points

SHELL := /bin/bash
export TMPDIR := /tmp

BUILD ?= build
RTL_F := rtl/jdb_rx.f
TOP := jdb_rx_top
BUILDS := 1 2
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON_SYSTEM ?= python3

# Pinned Python packages in a virtual environment under the build folder, first on the path of
# every recipe so that scripts started by name or through python3 run from it too. The makes
# below this one (test targets of make test, mutant copies) inherit JDB_VENV and share it.
JDB_VENV ?= $(abspath $(BUILD))/venv
export JDB_VENV
PYTHON ?= $(JDB_VENV)/bin/python3
export PATH := $(JDB_VENV)/bin:$(PATH)

.PHONY: all venv lint elab test coverage mutants synth unit-timing pnr clean

all: lint elab test

# The environment is made again only when the pinned list changes. Debian's python3 needs its
# python3.X-venv package for ensurepip. A lock keeps two makes on one build folder from
# making it at once.
venv:
	@mkdir -p $(dir $(JDB_VENV)); exec 9> $(JDB_VENV).lock; flock 9; \
	if ! cmp -s scripts/requirements.txt $(JDB_VENV)/requirements.txt; then \
	  echo "venv: $(JDB_VENV)"; rm -rf $(JDB_VENV); \
	  $(PYTHON_SYSTEM) -m venv $(JDB_VENV) || { rm -rf $(JDB_VENV); echo "FAIL venv: $(PYTHON_SYSTEM) -m venv"; exit 1; }; \
	  $(JDB_VENV)/bin/python3 -m pip install --quiet --no-cache-dir --disable-pip-version-check \
	    -r scripts/requirements.txt || { rm -rf $(JDB_VENV); echo "FAIL venv: pip install"; exit 1; }; \
	  cp scripts/requirements.txt $(JDB_VENV)/requirements.txt; \
	fi

# Verilator -Wall and slang on the small (1) and large (2) builds
lint:
	@for n in $(BUILDS); do \
	  echo "lint: verilator NUM_CHANNELS=$$n"; \
	  $(VERILATOR) --lint-only -Wall -f $(RTL_F) \
	    --top-module $(TOP) -GNUM_CHANNELS=$$n || exit 1; \
	  echo "lint: slang NUM_CHANNELS=$$n"; \
	  $(SLANG) --quiet --top $(TOP) -G NUM_CHANNELS=$$n -f $(RTL_F) || exit 1; \
	done

# Yosys elaboration of both builds, failing on latches, loops and bad nets
ELAB_TARGETS := $(addprefix elab-,$(BUILDS))
.PHONY: $(ELAB_TARGETS)

elab:
	@$(MAKE) --no-print-directory -j2 $(ELAB_TARGETS)

$(ELAB_TARGETS): elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys NUM_CHANNELS=$*"
	@sed -e "s|@N@|$*|g" -e "s|@STAT@|$(BUILD)/elab/stat_$*.txt|" syn/elab.ys > $(BUILD)/elab/elab_$*.ys
	@$(YOSYS) -q -l $(BUILD)/elab/elab_$*.log -s $(BUILD)/elab/elab_$*.ys \
	  || { tail -20 $(BUILD)/elab/elab_$*.log; exit 1; }

include dv/cover/cover.mk
-include $(wildcard dv/unit/*/test.mk)
-include dv/tests.mk
-include formal/formal.mk
-include dv/gate/gate.mk

UNIT_TESTS := test-common test-resampler test-fft test-frontend test-acq-run test-sched \
  test-control test-tracking test-lock test-loop test-chest test-eq test-align
$(UNIT_TESTS) dv-test dv-long: | venv

# Top-level set, unit tests and proofs; the closing line counts them all. The top-level
# set goes first because its two model builds are the longest target.
test: | venv
	@$(PYTHON) scripts/run_tests.py --coverage-dir $(BUILD)/coverage dv-test $(UNIT_TESTS) formal

# Merge the data that make test left and report it against the 90% target
coverage: | venv
	@$(PYTHON) scripts/coverage.py --units $(BUILD)/coverage --dv $(DV_BUILD) \
	  --out $(BUILD)/coverage/merged $(UNIT_TESTS)

# Deliberate one-line faults, each run against its test in a copy of the sources. The
# copies need no coverage data, and their top-level models build faster without it.
MUTANT_TESTS := $(UNIT_TESTS) dv-small-e2e_4k_cp192

mutants: | venv
	@COVERAGE=0 $(PYTHON) scripts/mutants.py run $(MUTANT_TESTS)

# eqy of one row's mutant against the product; row 1 has its own proof in dv/unit/frontend
prove-mutant-%: | venv
	@$(PYTHON) scripts/mutants.py prove $*

# Both builds side by side, each in its own folder of the flow
synth:
	@mkdir -p $(BUILD); $(MAKE) -C syn synth CHANNELS=1 > $(BUILD)/synth_1.log 2>&1 & small=$$!; \
	  $(MAKE) -C syn synth CHANNELS=2 > $(BUILD)/synth_2.log 2>&1; large=$$?; \
	  wait $$small; small=$$?; \
	  for n in 1 2; do echo "synth NUM_CHANNELS=$$n"; tail -n 25 $(BUILD)/synth_$$n.log; done; \
	  [ $$small -eq 0 ] && [ $$large -eq 0 ]

# Slow-corner spot check of each unit without wires, see syn/unit_timing.sh
TIMED_UNITS := jdb_halfband jdb_resampler jdb_derotator jdb_acq jdb_window jdb_fft_inbuf \
  jdb_fft_sched jdb_fft jdb_reorder jdb_map jdb_cp_track jdb_pilot_lock jdb_loop jdb_eq_derot \
  jdb_chest jdb_align jdb_eq jdb_out jdb_chan_ctrl jdb_regs

unit-timing:
	@for unit in $(TIMED_UNITS); do syn/unit_timing.sh $$unit || exit 1; done

# Place and route of one layout at a time to detailed route at both corners. The layout
# plan in syn/pnr_plan.mk covers every cell of the design, and PNR_UNITS can pick a few
# layouts of it, for example make pnr PNR_UNITS="jdb_reorder jdb_out".
include syn/pnr_plan.mk
PNR_UNITS ?= $(PNR_PLAN)

pnr:
	@$(MAKE) --no-print-directory -C syn pnr PNR_UNITS="$(PNR_UNITS)" PNR_WORK=$(CURDIR)/$(BUILD)/pnr

clean:
	rm -rf $(BUILD)
