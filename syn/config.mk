# OpenROAD flow configuration for jdb_rx_top and its units on ASAP7
export PLATFORM = asap7

JDB_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
JDB_CHANNELS ?= 2
JDB_TOP ?= jdb_rx_top

# A unit's layout is named JDB_LAYOUT, or after the unit, and takes its parameters from
# JDB_PARAMS (NAME VALUE pairs)
export DESIGN_NAME = $(JDB_TOP)
ifeq ($(JDB_TOP),jdb_rx_top)
export DESIGN_NICKNAME = jdb_rx_$(JDB_CHANNELS)ch
export VERILOG_TOP_PARAMS = NUM_CHANNELS $(JDB_CHANNELS)
else
export DESIGN_NICKNAME = $(if $(JDB_LAYOUT),$(JDB_LAYOUT),$(JDB_TOP))
export VERILOG_TOP_PARAMS = $(JDB_PARAMS)
endif

# A large unit laid out by parts keeps its own logic in one layout, with the submodules
# named in JDB_SHELL left as black boxes whose pins become ports of the unit
ifneq ($(JDB_SHELL),)
export SYNTH_BLACKBOXES = $(JDB_SHELL)
export SYNTH_CANONICALIZE_TCL = $(JDB_ROOT)/syn/pnr_shell.tcl
endif

export VERILOG_FILES = $(addprefix $(JDB_ROOT)/,$(shell sed -e '/^-f/d' $(JDB_ROOT)/rtl/jdb_common.f) $(shell sed -e '/^-f/d' $(JDB_ROOT)/rtl/jdb_rx.f))
export VERILOG_DEFINES = -D SYNTHESIS -D JDB_ASAP7_MACROS
export SDC_FILE = $(JDB_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Flat synthesis. The hierarchical path reads the design with read_slang --keep-hierarchy,
# which leaves the outputs of table functions in packages undriven (the recip seed and log2
# tables) and then crashes opt_clean on jdb_track_solve after techmap.
export SYNTH_HIERARCHICAL = 0
# RAMs over 4,096 bits go to macros through the wrappers, and no inferred memory or constant
# table is larger than that, so the flow's default limit holds.
export SYNTH_MEMORY_MAX_BITS = 4096

JDB_MACROS = fakeram7_2048x39 fakeram7_256x32 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(JDB_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(JDB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

# Hold is repaired against placement and global-route wire estimates, and the routed wires
# lose up to about 25 ps of it at BC on the hold-buffered output ports (jdb_half_phase and
# jdb_fft_inbuf_logic ended 4.9 and 6.2 ps short with 20 ps in hand), so we repair with 40
export HOLD_SLACK_MARGIN = 40
export PRE_CTS_TCL = $(JDB_ROOT)/syn/pnr_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(JDB_ROOT)/syn/pnr_hold.tcl

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.5
