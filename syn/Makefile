# Synthesis and layout through the OpenROAD flow scripts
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

.PHONY: synth pnr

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

pnr:
	mkdir -p $(WORK)
	$(FLOW) grt
