# Gate-level checks of unit netlists, outside CI. Run from the repository root.

GATE_BUILD := $(BUILD)/gate
GATE_PNR_WORK ?= $(CURDIR)/$(BUILD)/pnr
# synth for the flow's synthesized netlist, route for the routed one
GATE_STAGE ?= synth
GATE_X_UNITS ?= jdb_fft_sched
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(addprefix $(GATE_CELL_DIR)/asap7sc7p5t_,AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
  OA_RVT_TT_201020.v SIMPLE_RVT_TT_201020.v) dv/gate/asap7_flops.v
GATE_MACROS = dv/unit/common/fakeram_models.sv
gate_netlist = $(GATE_PNR_WORK)/results/asap7/$(1)/base/$(if $(filter route,$(GATE_STAGE)),5_route.v,1_2_yosys.v)

.PHONY: gate gate-sim gate-x gate-netlist-%

gate: gate-sim gate-x

# The unit's netlist from the flow, renamed so that a shell with the RTL ports can take its
# place. The routed netlist is written by make pnr.
gate-netlist-%:
	@test -n "$(FLOW_HOME)" || { echo "FAIL gate: FLOW_HOME is not set"; exit 1; }
	@if [ "$(GATE_STAGE)" = route ]; then \
	  test -f $(call gate_netlist,$*) || { echo "FAIL gate: no routed netlist of $*, run make pnr"; exit 1; }; \
	else \
	  $(MAKE) --no-print-directory -C syn pnr-netlist-$* PNR_WORK=$(GATE_PNR_WORK) > /dev/null \
	    || { echo "FAIL gate: synthesis of $* stopped"; exit 1; }; \
	fi
	@mkdir -p $(GATE_BUILD)/$(GATE_STAGE)/$*
	@sed -e 's/^module $*\b/module $*_netlist/' $(call gate_netlist,$*) \
	  > $(GATE_BUILD)/$(GATE_STAGE)/$*/netlist.v
	@grep -q '^module $*_netlist' $(GATE_BUILD)/$(GATE_STAGE)/$*/netlist.v \
	  || { echo "FAIL gate: module $* not found in its netlist"; exit 1; }

# Scheduler netlist through the FFT scheduler unit test, with its bound checkers
GATE_SIM_DIR = $(GATE_BUILD)/$(GATE_STAGE)/jdb_fft_sched
GATE_SIM_RTL := rtl/jdb_pkg.sv rtl/jdb_fifo.sv rtl/jdb_ram_sp.sv rtl/jdb_fft_inbuf.sv \
  dv/gate/jdb_fft_sched_shell.sv

gate-sim: gate-netlist-jdb_fft_sched
	@echo "gate-sim: jdb_fft_sched $(GATE_STAGE) netlist through test-sched"
	@$(SCHED_VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN --timescale 1ns/1ps -CFLAGS -O2 \
	  --top-module tb_sched \
	  -Mdir $(GATE_SIM_DIR)/obj $(GATE_SIM_RTL) $(GATE_SIM_DIR)/netlist.v $(GATE_CELLS) \
	  $(SCHED_TB) > $(GATE_SIM_DIR)/build.log 2>&1 \
	  || { tail -30 $(GATE_SIM_DIR)/build.log; echo "FAIL gate-sim: build"; exit 1; }
	@$(GATE_SIM_DIR)/obj/Vtb_sched +verilator+rand+reset+2 +verilator+seed+$(SCHED_SEED) \
	  > $(GATE_SIM_DIR)/run.log 2>&1; status=$$?; cat $(GATE_SIM_DIR)/run.log; \
	  if ! grep -qE '^[0-9]+ passed, 0 failed$$' $(GATE_SIM_DIR)/run.log; then \
	    echo "FAIL gate-sim: jdb_fft_sched netlist"; [ $$status -ne 0 ] || status=1; \
	  fi; \
	  exit $$status

# Every flop starts at X in Icarus, reset is held for eight cycles with the other inputs at
# zero, and every control output must then be known for 32 cycles
gate-x: $(addprefix gate-x-,$(GATE_X_UNITS))

gate-x-%: gate-netlist-%
	@echo "gate-x: $* $(GATE_STAGE) netlist"
	@python3 dv/gate/gate_x_tb.py --module $*_netlist $(GATE_BUILD)/$(GATE_STAGE)/$*/netlist.v \
	  > $(GATE_BUILD)/$(GATE_STAGE)/$*/tb_gate_x.v
	@iverilog -g2012 -o $(GATE_BUILD)/$(GATE_STAGE)/$*/gate_x.vvp -s tb_gate_x \
	  $(GATE_BUILD)/$(GATE_STAGE)/$*/tb_gate_x.v $(GATE_BUILD)/$(GATE_STAGE)/$*/netlist.v \
	  $(GATE_CELLS) $(GATE_MACROS) > $(GATE_BUILD)/$(GATE_STAGE)/$*/build.log 2>&1 \
	  || { tail -20 $(GATE_BUILD)/$(GATE_STAGE)/$*/build.log; echo "FAIL gate-x: $* build"; exit 1; }
	@vvp -n $(GATE_BUILD)/$(GATE_STAGE)/$*/gate_x.vvp > $(GATE_BUILD)/$(GATE_STAGE)/$*/run.log 2>&1; \
	  grep -E '^(NOTE|PASS|FAIL)' $(GATE_BUILD)/$(GATE_STAGE)/$*/run.log | head -40; \
	  grep -q '^PASS gate-x' $(GATE_BUILD)/$(GATE_STAGE)/$*/run.log
