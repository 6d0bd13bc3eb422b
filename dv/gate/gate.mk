# Gate-level checks of unit and whole-design netlists, outside CI. Run from the repository root.

GATE_BUILD := $(BUILD)/gate
# synth for the flow's synthesized netlist, route for the routed one of make pnr
GATE_STAGE ?= synth
GATE_PNR_WORK = $(CURDIR)/$(BUILD)/$(if $(filter route,$(GATE_STAGE)),pnr,gate/flow)
GATE_X_UNITS ?= $(PNR_UNITS)
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(addprefix $(GATE_CELL_DIR)/asap7sc7p5t_,AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
  OA_RVT_TT_201020.v SIMPLE_RVT_TT_201020.v) dv/gate/asap7_flops.v
GATE_MACROS = dv/unit/common/fakeram_models.sv
gate_netlist = $(GATE_PNR_WORK)/results/asap7/$(1)/base/$(if $(filter route,$(GATE_STAGE)),5_route.v,1_2_yosys.v)
# A second layout of a module (PNR_MODULE_<layout>) keeps the module's name in its netlist,
# and takes the module's settings of gate-x where it has none of its own
gate_module = $(or $(PNR_MODULE_$(1)),$(1))
gate_x_setting = $(or $(GATE_X_$(1)_$(2)),$(GATE_X_$(1)_$(call gate_module,$(2))))

.PHONY: gate gate-sim gate-x gate-dv

gate: gate-sim gate-x gate-dv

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
	@sed -e 's/^module $(call gate_module,$*)\b/module $*_netlist/' $(call gate_netlist,$*) \
	  > $(GATE_BUILD)/$(GATE_STAGE)/$*/netlist.v
	@grep -q '^module $*_netlist' $(GATE_BUILD)/$(GATE_STAGE)/$*/netlist.v \
	  || { echo "FAIL gate: module $(call gate_module,$*) not found in its netlist"; exit 1; }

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
	  if ! grep -qE '^[1-9][0-9]* passed, 0 failed$$' $(GATE_SIM_DIR)/run.log; then \
	    echo "FAIL gate-sim: jdb_fft_sched netlist"; [ $$status -ne 0 ] || status=1; \
	  fi; \
	  exit $$status

# Every flop starts at X in Icarus, reset is held for eight cycles with the other inputs at
# zero, and every control output must then be known for 32 cycles
gate-x:
	@test -n "$(strip $(GATE_X_UNITS))" || { echo "FAIL gate-x: no units listed"; exit 1; }
	@status=0; for unit in $(GATE_X_UNITS); do \
	  $(MAKE) --no-print-directory gate-x-$$unit || status=1; \
	done; exit $$status

# Valid and request flags inside packed struct ports, by bit of the flattened bus
# (p2_beat_t is 53 bits with valid on top, tbus_req_t 50 bits, commit_req_t 18 bits)
GATE_X_CONTROL_jdb_reorder = o_p2_issue[52] o_p2_beat[52]
GATE_X_CONTROL_jdb_eq_derot = o_beat[52]
GATE_X_CONTROL_jdb_regs = o_tbus[49] o_tbus[99] o_commit[17:16] o_commit[35:34]

# Parts of the larger units (fit_t 162 bits, fft_block_t 16 bits, tbus_rsp_t 34 bits with ack
# on top, commit_status_t 5 flags, chan_status_t 270 bits with the state on top and the commit
# flags at the bottom, chan_events_t 12 pulses). In a shell, the inputs of a cut-out submodule
# are outputs named <instance>__<port>.
GATE_X_CONTROL_jdb_cp_track = o_fit[161]
GATE_X_CONTROL_jdb_chest_smooth = o_beat[52]
GATE_X_CONTROL_jdb_chest = o_beat[52] u_update__i_beat[52]
GATE_X_CONTROL_jdb_map = o_tbus[33] o_commit_status[4:0] u_stream__i_p2_issue[52]
GATE_X_CONTROL_jdb_channel = o_tbus[33] o_status[269:267] o_status[4:0] o_events[11:0] \
  u_map__i_tbus[49] u_map__i_commit[17:16] u_map__i_p2_issue[52] u_pilot_lock__i_p2_beat[52] \
  u_pilot_lock__i_fit[161] u_loop__i_fit[161] u_eq_derot__i_fit[161] u_eq_derot__i_beat[52] \
  u_chest__i_beat[52] u_align__i_beat[52] u_eq__i_beat[52]
GATE_X_CONTROL_jdb_fft_stage0 = o_block[15]
GATE_X_CONTROL_jdb_fft_stage = o_block[15]
GATE_X_CONTROL_jdb_fft_twiddle = o_block[15]

# The smoothing's tap groups and lanes have no flag of their own. With idle inputs their sums
# flush within the pipeline, so the whole bus must be known after it.
GATE_X_CONTROL_jdb_chest_smooth_taps = o_sum[38:0]
GATE_X_IDLE_jdb_chest_smooth_taps = 4
GATE_X_CONTROL_jdb_chest_smooth_lane = o_est[17:0]
GATE_X_IDLE_jdb_chest_smooth_lane = 11

# The expander's exclusion bit is the data of a write into the map's exclusion memory,
# so like an AXI payload it must be known only while its write enable is asserted
GATE_X_PAYLOAD_jdb_map_expand = o_excl_bit=o_excl_wr

# The map's pass-1 CP read returns its reference and exclusion bits two cycles after
# i_cp_rd_en, with no flag of its own, so they are data like the index beside them
GATE_X_DATA_jdb_map = o_cp_rd_ref o_cp_rd_excluded

# The window engine has no flag of its own. An inactive estimate gives zero terms, so the
# whole bus must be known with idle inputs.
GATE_X_CONTROL_jdb_align_term = o_terms[131:0]


gate-x-%: gate-netlist-% | venv
	@echo "gate-x: $* $(GATE_STAGE) netlist"
	@$(PYTHON) dv/gate/gate_x_tb.py --module $*_netlist --control $(foreach bit,$(call gate_x_setting,CONTROL,$*),'$(bit)') \
	  $(if $(call gate_x_setting,IDLE,$*),--idle-cycles $(call gate_x_setting,IDLE,$*)) \
	  $(if $(call gate_x_setting,PAYLOAD,$*),--payload $(call gate_x_setting,PAYLOAD,$*)) \
	  $(if $(call gate_x_setting,DATA,$*),--data $(call gate_x_setting,DATA,$*)) \
	  -- $(GATE_BUILD)/$(GATE_STAGE)/$*/netlist.v \
	  > $(GATE_BUILD)/$(GATE_STAGE)/$*/tb_gate_x.v
	@iverilog -g2012 -o $(GATE_BUILD)/$(GATE_STAGE)/$*/gate_x.vvp -s tb_gate_x \
	  $(GATE_BUILD)/$(GATE_STAGE)/$*/tb_gate_x.v $(GATE_BUILD)/$(GATE_STAGE)/$*/netlist.v \
	  $(GATE_CELLS) $(GATE_MACROS) > $(GATE_BUILD)/$(GATE_STAGE)/$*/build.log 2>&1 \
	  || { tail -20 $(GATE_BUILD)/$(GATE_STAGE)/$*/build.log; echo "FAIL gate-x: $* build"; exit 1; }
	@vvp -n $(GATE_BUILD)/$(GATE_STAGE)/$*/gate_x.vvp > $(GATE_BUILD)/$(GATE_STAGE)/$*/run.log 2>&1; \
	  grep '^FAIL cycle' $(GATE_BUILD)/$(GATE_STAGE)/$*/run.log | head -20; \
	  grep -E '^(NOTE|PASS|FAIL gate-x)' $(GATE_BUILD)/$(GATE_STAGE)/$*/run.log; \
	  grep -q '^PASS gate-x' $(GATE_BUILD)/$(GATE_STAGE)/$*/run.log

# Top-level small build with the listed units replaced by their netlists. A test passes when
# it passes and its beat digests equal those of the RTL build. The timing probe reads signals
# inside jdb_window, which must therefore stay in RTL here unless DV_PROBE is empty.
GATE_DV_UNITS ?= jdb_chan_ctrl jdb_reorder jdb_out jdb_fft_inbuf jdb_derotator jdb_pilot_lock jdb_eq_derot \
  jdb_eq
GATE_DV_TEST ?= e2e_4k_cp192
GATE_DV_NETLISTS ?= $(GATE_BUILD)/$(GATE_STAGE)
GATE_DV_NETLIST_RULE ?= gate-netlist-
# Parameters of the shells are GATE_$(GATE_DV_PARAMS)PARAMS_<unit>
GATE_DV_PARAMS ?=
GATE_DV_VFLAGS ?=
# Non-empty to verilate every netlist alone as a library (gate-lib-<unit>)
GATE_DV_LIBS ?=
# Prefix of the build and run commands, for example /usr/bin/time -v -a -o <file>
GATE_DV_TIME ?=
GATE_DV_DIR = $(GATE_DV_NETLISTS)/dv
gate_lib_dir = $(GATE_DV_NETLISTS)/$(1)/lib
gate_dv_sources = $(GATE_DV_DIR)/$(1)_shell.sv $(if $(GATE_DV_LIBS),$(call gate_lib_dir,$(1))/$(1)_netlist.sv \
  $(abspath $(call gate_lib_dir,$(1))/lib$(1)_netlist.a),$(GATE_DV_NETLISTS)/$(1)/netlist.v)

gate-dv: $(addprefix $(GATE_DV_NETLIST_RULE),$(GATE_DV_UNITS)) \
  $(if $(GATE_DV_LIBS),$(addprefix gate-lib-,$(GATE_DV_UNITS))) | venv
	@mkdir -p $(GATE_DV_DIR)
	@$(foreach unit,$(GATE_DV_UNITS),$(PYTHON) dv/gate/gate_shell.py --module $(unit) rtl/$(unit).sv \
	  $(if $(GATE_$(GATE_DV_PARAMS)PARAMS_$(unit)),--params $(GATE_$(GATE_DV_PARAMS)PARAMS_$(unit))) \
	  > $(GATE_DV_DIR)/$(unit)_shell.sv &&) true
	@sed -e '/^-f/d' rtl/jdb_common.f rtl/jdb_rx.f \
	  $(foreach unit,$(GATE_DV_UNITS),| grep -v -x 'rtl/$(unit).sv') > $(GATE_DV_DIR)/rtl.f
	@echo "gate-dv: small build with $(GATE_DV_UNITS) as $(if $(GATE_DV_LIBS),libraries of their )netlists from $(GATE_DV_NETLISTS)"
	@$(if $(GATE_DV_LIBS),rm -f $(GATE_DV_DIR)/small/Vjdb_rx_top)
	@start=$$(date +%s); \
	  $(GATE_DV_TIME) $(DV_VERILATOR) --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN --timescale 1ns/1ps $(GATE_DV_VFLAGS) -f $(GATE_DV_DIR)/rtl.f \
	  $(foreach unit,$(GATE_DV_UNITS),$(call gate_dv_sources,$(unit))) $(if $(GATE_DV_LIBS),,$(GATE_CELLS) $(GATE_MACROS)) \
	  $(DV_PROBE) --top-module jdb_rx_top -GNUM_CHANNELS=1 --Mdir $(GATE_DV_DIR)/small \
	  -CFLAGS "$(DV_CFLAGS) -DJDB_DV_CHANNELS=1" $(abspath $(DV_SOURCES)) > $(GATE_DV_DIR)/build.log 2>&1 \
	  || { tail -30 $(GATE_DV_DIR)/build.log; echo "FAIL gate-dv: build"; exit 1; }; \
	  echo "NOTE gate build $$(( $$(date +%s) - start )) s"
	@$(GATE_DV_TIME) $(MAKE) --no-print-directory -f dv/tests.mk $(DV_BUILD)/small/Vjdb_rx_top
	@$(call gate_dv_compare,$(DV_BUILD)/small/Vjdb_rx_top,$(GATE_DV_DIR)/small/Vjdb_rx_top,$(GATE_DV_DIR))

# One netlist with only the cell and macro models beside it, so that the memory of a build
# is bounded by the largest unit. The library's wrapper module has the netlist's name, and
# the top build reads it in place of the netlist. The model's link does not depend on the
# libraries, so gate-dv removes the model and links it again every time.
gate-lib-%: $(GATE_DV_NETLIST_RULE)%
	@mkdir -p $(call gate_lib_dir,$*)
	@echo "gate-lib: $*"
	@start=$$(date +%s); \
	  $(GATE_DV_TIME) $(DV_VERILATOR) --cc --build -j 2 --lib-create $*_netlist --top-module $*_netlist \
	  --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
	  --timescale 1ns/1ps --output-split 20000 --output-split-cfuncs 2000 --Mdir $(call gate_lib_dir,$*) \
	  $(GATE_DV_NETLISTS)/$*/netlist.v $(GATE_CELLS) $(GATE_MACROS) > $(call gate_lib_dir,$*)/build.log 2>&1 \
	  || { tail -30 $(call gate_lib_dir,$*)/build.log; echo "FAIL gate-lib: $*"; exit 1; }; \
	  echo "NOTE gate-lib $* $$(( $$(date +%s) - start )) s"

# Runs one test on the RTL build ($(1)) and the gate build ($(2)), logs in $(3). The test must
# pass on the gate build with the RTL build's beat digests.
define gate_dv_compare
$(GATE_DV_TIME) $(1) --test $(GATE_DV_TEST) +verilator+rand+reset+2 > $(3)/rtl.log 2>&1; \
  start=$$(date +%s); \
  $(GATE_DV_TIME) $(2) --test $(GATE_DV_TEST) +verilator+rand+reset+2 > $(3)/gate.log 2>&1; \
  echo "NOTE gate run $$(( $$(date +%s) - start )) s"; \
  grep -E '^(PASS|FAIL|NOTE beat digest)' $(3)/gate.log; \
  grep '^NOTE beat digest' $(3)/rtl.log > $(3)/rtl.digest; \
  grep '^NOTE beat digest' $(3)/gate.log > $(3)/gate.digest; \
  if ! grep -qx 'PASS $(GATE_DV_TEST)' $(3)/gate.log; then \
    echo "FAIL gate-dv: $(GATE_DV_TEST) fails with the netlists"; exit 1; \
  elif [ ! -s $(3)/rtl.digest ] || ! cmp -s $(3)/rtl.digest $(3)/gate.digest; then \
    echo "FAIL gate-dv: beat digests differ from the RTL build"; cat $(3)/rtl.digest; exit 1; \
  else \
    echo "PASS gate-dv: $(GATE_DV_TEST) with the same beat digests as the RTL build"; \
  fi
endef

# Every unit of the small build as its own netlist, each synthesized alone and whole with the
# parameters of its instance there, and verilated alone as a library. The submodules that the
# layout plan cuts out of a large unit stay in, because the shell takes the unit's RTL ports.
# The timing probe is left out so that jdb_window can go too.
GATE_UNITS = $(TIMED_UNITS)
GATE_SMALL_PARAMS_jdb_fft_sched = NUM_CHANNELS 1
GATE_SMALL_PARAMS_jdb_fft = NUM_CHANNELS 1
GATE_SMALL_PARAMS_jdb_regs = NUM_CHANNELS 1
GATE_SMALL_PARAMS_jdb_loop = APPLY_4K 3 APPLY_8K 2 ALIGN_4K 4 ALIGN_8K 2
GATE_SMALL_WORK = $(CURDIR)/$(GATE_BUILD)/flow_small
# Synthesized first, because they take the longest
GATE_UNITS_LARGE = jdb_fft jdb_chest jdb_align jdb_acq jdb_halfband

.PHONY: gate-units-dv gate-units-netlists

# Run with -j2 to synthesize two units at a time
gate-units-netlists:
	@$(MAKE) --no-print-directory $(addprefix gate-small-netlist-,$(filter $(GATE_UNITS_LARGE),$(GATE_UNITS)) \
	  $(filter-out $(GATE_UNITS_LARGE),$(GATE_UNITS)))

# The netlist is replaced only when it changed, so that its library is not verilated again
gate-small-netlist-%:
	@test -n "$(FLOW_HOME)" || { echo "FAIL gate: FLOW_HOME is not set"; exit 1; }
	@echo "gate: synthesis of $* $(GATE_SMALL_PARAMS_$*)"
	@$(MAKE) --no-print-directory -C syn pnr-netlist-$* PNR_WORK=$(GATE_SMALL_WORK) \
	  PNR_PARAMS_$*="$(GATE_SMALL_PARAMS_$*)" PNR_SHELL_$*= > /dev/null || { echo "FAIL gate: synthesis of $* stopped"; exit 1; }
	@mkdir -p $(GATE_BUILD)/small_units/$*
	@sed -e 's/^module $*\b/module $*_netlist/' $(GATE_SMALL_WORK)/results/asap7/$*/base/1_2_yosys.v \
	  > $(GATE_BUILD)/small_units/$*/netlist.v.new
	@grep -q '^module $*_netlist' $(GATE_BUILD)/small_units/$*/netlist.v.new \
	  || { echo "FAIL gate: module $* not found in its netlist"; exit 1; }
	@cmp -s $(GATE_BUILD)/small_units/$*/netlist.v.new $(GATE_BUILD)/small_units/$*/netlist.v \
	  && rm $(GATE_BUILD)/small_units/$*/netlist.v.new \
	  || mv $(GATE_BUILD)/small_units/$*/netlist.v.new $(GATE_BUILD)/small_units/$*/netlist.v

# Run without -j, because every library build already compiles two files at a time
gate-units-dv:
	@$(MAKE) --no-print-directory gate-dv GATE_DV_UNITS="$(GATE_UNITS)" DV_PROBE= \
	  GATE_DV_NETLISTS=$(GATE_BUILD)/small_units GATE_DV_NETLIST_RULE=gate-small-netlist- \
	  GATE_DV_PARAMS=SMALL_ GATE_DV_LIBS=1

# Netlist of the whole design from make synth, by default the small build
GATE_CHANNELS ?= 1
GATE_NETLIST ?= $(BUILD)/syn/results/asap7/jdb_rx_$(GATE_CHANNELS)ch/base/1_2_yosys.v
GATE_TOP_DIR = $(GATE_BUILD)/top_$(GATE_CHANNELS)ch
GATE_TOP_RTL = $(DV_BUILD)/$(if $(filter 1,$(GATE_CHANNELS)),small,large)/Vjdb_rx_top
# The flat model is too large for -O2 in the memory of a shared machine
GATE_TOP_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

.PHONY: gate-top gate-top-netlist gate-top-x gate-top-dv

gate-top: gate-top-x gate-top-dv

gate-top-netlist:
	@test -f $(GATE_NETLIST) || { echo "FAIL gate-top: no netlist $(GATE_NETLIST), run make synth"; exit 1; }
	@grep -q '^module jdb_rx_top\b' $(GATE_NETLIST) \
	  || { echo "FAIL gate-top: module jdb_rx_top not found in $(GATE_NETLIST)"; exit 1; }
	@mkdir -p $(GATE_TOP_DIR)

# The X check of gate-x on the whole netlist
gate-top-x: gate-top-netlist | venv
	@echo "gate-top-x: $(GATE_NETLIST)"
	@$(PYTHON) dv/gate/gate_x_tb.py --module jdb_rx_top -- $(GATE_NETLIST) > $(GATE_TOP_DIR)/tb_gate_x.v
	@iverilog -g2012 -o $(GATE_TOP_DIR)/gate_x.vvp -s tb_gate_x $(GATE_TOP_DIR)/tb_gate_x.v \
	  $(GATE_NETLIST) $(GATE_CELLS) $(GATE_MACROS) > $(GATE_TOP_DIR)/x_build.log 2>&1 \
	  || { tail -20 $(GATE_TOP_DIR)/x_build.log; echo "FAIL gate-top-x: build"; exit 1; }
	@vvp -n $(GATE_TOP_DIR)/gate_x.vvp > $(GATE_TOP_DIR)/x_run.log 2>&1; \
	  grep -E '^(NOTE|PASS|FAIL)' $(GATE_TOP_DIR)/x_run.log | head -40; \
	  grep -q '^PASS gate-x' $(GATE_TOP_DIR)/x_run.log

# The whole netlist in the top-level testbench. The timing probe reads signals that the flat
# netlist no longer has, so it is left out, which GATE_DV_TEST must not need.
gate-top-dv: gate-top-netlist
	@echo "gate-top-dv: $(GATE_NETLIST) in Verilator, log in $(GATE_TOP_DIR)/build.log"
	@$(DV_VERILATOR) --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN --timescale 1ns/1ps --output-split 20000 \
	  --output-split-cfuncs 2000 $(GATE_NETLIST) $(GATE_CELLS) $(GATE_MACROS) --top-module jdb_rx_top \
	  --Mdir $(GATE_TOP_DIR)/obj $(foreach flag,$(GATE_TOP_OPT),-MAKEFLAGS $(flag)) \
	  -CFLAGS "$(filter-out -O%,$(DV_CFLAGS)) -DJDB_DV_CHANNELS=$(GATE_CHANNELS)" $(abspath $(DV_SOURCES)) \
	  > $(GATE_TOP_DIR)/build.log 2>&1 \
	  || { tail -30 $(GATE_TOP_DIR)/build.log; echo "FAIL gate-top-dv: build"; exit 1; }
	@$(MAKE) --no-print-directory -f dv/tests.mk $(GATE_TOP_RTL)
	@$(call gate_dv_compare,$(GATE_TOP_RTL),$(GATE_TOP_DIR)/obj/Vjdb_rx_top,$(GATE_TOP_DIR))
