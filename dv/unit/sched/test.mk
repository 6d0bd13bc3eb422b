# FFT input buffer and scheduler unit test. Run from the repository root.

SCHED_BUILD := build/sched
SCHED_DIR := dv/unit/sched
SCHED_VERILATOR ?= verilator
# Seed of the random initial state; the scenario seeds are in the testbench
SCHED_SEED ?= 2
SCHED_RTL := rtl/jdb_pkg.sv rtl/jdb_fifo.sv rtl/jdb_ram_sp.sv rtl/jdb_fft_inbuf.sv \
  rtl/jdb_fft_sched.sv
SCHED_TB := $(SCHED_DIR)/jdb_fifo_sva.sv $(SCHED_DIR)/jdb_fft_sched_sva.sv \
  $(SCHED_DIR)/sva_bind.sv $(SCHED_DIR)/tb_sched.sv
SCHED_VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -MAKEFLAGS OPT_FAST=-O2 $(call cov_flags,tb_sched)

$(SCHED_BUILD)/obj/Vtb_sched: $(COV_DEPS)
$(SCHED_BUILD)/obj/Vtb_sched: $(SCHED_RTL) $(SCHED_TB)
	@mkdir -p $(SCHED_BUILD)
	$(SCHED_VERILATOR) $(SCHED_VFLAGS) --top-module tb_sched -Mdir $(SCHED_BUILD)/obj \
	  $(SCHED_RTL) $(SCHED_TB) > $(SCHED_BUILD)/build.log 2>&1 \
	  || { tail -30 $(SCHED_BUILD)/build.log; exit 1; }

# An RTL assertion stops the simulation, so a missing closing line is counted here
.PHONY: test-sched
test-sched: $(SCHED_BUILD)/obj/Vtb_sched
	@$(SCHED_BUILD)/obj/Vtb_sched +verilator+rand+reset+2 +verilator+seed+$(SCHED_SEED) \
	  > $(SCHED_BUILD)/run.log 2>&1; status=$$?; cat $(SCHED_BUILD)/run.log; \
	  if ! grep -qE '^[0-9]+ passed, [0-9]+ failed$$' $(SCHED_BUILD)/run.log; then \
	    echo "FAIL test-sched: simulation stopped before the end"; \
	    echo "$$(grep -c '^PASS' $(SCHED_BUILD)/run.log) passed, $$(( $$(grep -c '^FAIL' $(SCHED_BUILD)/run.log) + 1 )) failed"; \
	    [ $$status -ne 0 ] || status=1; \
	  fi; \
	  exit $$status
