# Synthesis and layout through the OpenROAD flow scripts
SHELL := /bin/bash
ROOT := $(abspath ..)
ifndef FLOW_HOME
$(error FLOW_HOME must point at the OpenROAD flow scripts)
endif
WORK ?= $(ROOT)/build/syn
CHANNELS ?= 2
FLOW = $(MAKE) -C $(WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
  JDB_ROOT=$(ROOT) JDB_CHANNELS=$(CHANNELS) WORK_HOME=$(WORK) NUM_CORES=$(shell nproc)
RESULTS = $(WORK)/results/asap7/jdb_rx_$(CHANNELS)ch/base
REPORTS = $(WORK)/reports/asap7/jdb_rx_$(CHANNELS)ch/base

# Layout of one unit at a time, each in its own folder under PNR_WORK
PNR_WORK ?= $(ROOT)/build/pnr
PNR_CORES ?= 2
include $(ROOT)/syn/pnr_plan.mk
PNR_UNITS ?= $(PNR_PLAN)
UNIT_FLOW = $(MAKE) -C $(PNR_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
  JDB_ROOT=$(ROOT) WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES) JDB_LAYOUT=$* \
  JDB_TOP=$(or $(PNR_MODULE_$*),$*) JDB_PARAMS="$(PNR_PARAMS_$*)" JDB_SHELL="$(PNR_SHELL_$*)"

UNIT_REPORTS = $(PNR_WORK)/reports/asap7/$*/base
UNIT_RESULTS = $(PNR_WORK)/results/asap7/$*/base

.PHONY: synth pnr pnr-summary

# Synthesis, the floorplan's first step and its slow-corner timing. Without wires the
# timing does not change with macro placement, so the rest of the floorplan is left to pnr.
synth:
	mkdir -p $(WORK)
	$(FLOW) synth
	$(FLOW) $(RESULTS)/2_1_floorplan.odb
	$(FLOW) RUN_SCRIPT=$(ROOT)/syn/timing_report.tcl run > $(REPORTS)/timing_floorplan.txt 2>&1 \
	  || { tail -20 $(REPORTS)/timing_floorplan.txt; exit 1; }
	python3 $(ROOT)/syn/synth_summary.py $(REPORTS)/synth_stat.txt | tee $(REPORTS)/synth_summary.txt
	sed -n '/^== Summary/,/^== Worst path$$/p' $(REPORTS)/timing_floorplan.txt

# Every unit in turn, then one table. A unit that stops early still gets its row, so the
# table shows every failure of the run and not only the first.
pnr:
	@for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-$$unit || true; done
	@$(MAKE) --no-print-directory pnr-summary

pnr-summary:
	@python3 $(ROOT)/syn/pnr_summary.py table --work $(PNR_WORK) $(PNR_UNITS) \
	  | tee $(PNR_WORK)/pnr_summary.txt; exit $${PIPESTATUS[0]}

# One unit to detailed route, then its reports. The die is sized from the synthesized area,
# the port count and the macros, because the register and table buses of some small units
# need more pins than a die at the config's utilization has room for, and a deep RAM macro
# is taller than the die of a small unit. Deep RAM macros also take a wider halo (see
# syn/pnr_summary.py). The run time is kept from the last run that routed the unit, so a
# rerun that only reports leaves it as it was.
pnr-%:
	@mkdir -p $(PNR_WORK)/logs/asap7/$*/base $(UNIT_REPORTS)
	@rm -f $(UNIT_REPORTS)/pnr_report.txt $(UNIT_REPORTS)/pnr_corner_*.txt
	@echo "pnr: $* $(PNR_PARAMS_$*)"
	@start=$$(date +%s); log=$(PNR_WORK)/logs/asap7/$*/base/pnr_flow.log; \
	  touch $(UNIT_REPORTS)/pnr_start; \
	  $(UNIT_FLOW) synth > $$log 2>&1 \
	  && utilization=$$(python3 $(ROOT)/syn/pnr_summary.py utilization \
	       --config-utilization $(or $(PNR_UTILIZATION_$*),$(CORE_UTILIZATION_MAX)) --config-halo "$(MACRO_HALO)" \
	       $(UNIT_RESULTS)/1_2_yosys.v $(UNIT_REPORTS)/synth_stat.txt) \
	  && halo=$$(python3 $(ROOT)/syn/pnr_summary.py halo --config-halo "$(MACRO_HALO)" \
	       $(UNIT_REPORTS)/synth_stat.txt) \
	  && echo "pnr: $* core utilization $$utilization%, macro halo $$halo um" \
	  && $(UNIT_FLOW) CORE_UTILIZATION=$$utilization MACRO_PLACE_HALO="$$halo" \
	       $(if $(PNR_HOLD_MARGIN_$*),HOLD_SLACK_MARGIN=$(PNR_HOLD_MARGIN_$*)) route >> $$log 2>&1; \
	  status=$$?; \
	  if [ $$status -ne 0 ] || [ $(UNIT_RESULTS)/5_route.odb -nt $(UNIT_REPORTS)/pnr_start ]; then \
	    echo "seconds $$(( $$(date +%s) - start ))" > $(UNIT_REPORTS)/pnr_time.txt; \
	  fi; \
	  if [ $$status -ne 0 ]; then tail -5 $$log; exit $$status; fi
	@$(MAKE) --no-print-directory pnr-report-$*

# Extraction, the route figures and both corners together, then each corner alone
pnr-report-%:
	@$(UNIT_FLOW) RUN_SCRIPT=$(ROOT)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report \
	  run > $(UNIT_REPORTS)/pnr_report.txt 2>&1
	@for corner in WC BC; do \
	  $(UNIT_FLOW) JDB_CORNER=$$corner RUN_SCRIPT=$(ROOT)/syn/pnr_corner.tcl \
	    RUN_LOG_NAME_STEM=pnr_corner_$$corner run > $(UNIT_REPORTS)/pnr_corner_$$corner.txt 2>&1 \
	    || exit 1; \
	done

# Synthesis of one unit alone, for the gate-level checks
pnr-netlist-%:
	@mkdir -p $(PNR_WORK)/logs/asap7/$*/base
	$(UNIT_FLOW) synth > $(PNR_WORK)/logs/asap7/$*/base/pnr_netlist.log 2>&1

CORE_UTILIZATION_MAX = $(shell sed -n 's/^export CORE_UTILIZATION *= *//p' $(ROOT)/syn/config.mk)
MACRO_HALO = $(shell sed -n 's/^export MACRO_PLACE_HALO *= *//p' $(ROOT)/syn/config.mk)
