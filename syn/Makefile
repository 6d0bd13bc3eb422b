# Synthesis and layout through the OpenROAD flow scripts
ROOT := $(abspath ..)
ifndef FLOW_HOME
$(error FLOW_HOME must point at the OpenROAD flow scripts)
endif
WORK ?= $(ROOT)/build/syn
CHANNELS ?= 2
FLOW = $(MAKE) -C $(WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
  JDB_ROOT=$(ROOT) JDB_CHANNELS=$(CHANNELS) WORK_HOME=$(WORK) NUM_CORES=$(shell nproc)

.PHONY: synth pnr

synth:
	mkdir -p $(WORK)
	$(FLOW) synth
	$(FLOW) floorplan
	@grep -h -A3 -E "^(tns|wns|worst slack)" $(WORK)/reports/asap7/jdb_rx_$(CHANNELS)ch/base/2_floorplan_final.rpt 2>/dev/null || true

pnr:
	mkdir -p $(WORK)
	$(FLOW) grt
