# Pilot lock and loop unit tests
LOCK_BUILD := build/lock
LOCK_VFLAGS := --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
  -Wno-fatal -MAKEFLAGS OPT_FAST=-O2
LOCK_RUN := +verilator+rand+reset+2

LOCK_RTL := rtl/jdb_pkg.sv rtl/jdb_rf_1r1w.sv rtl/jdb_track_mul.sv rtl/jdb_lock_trial.sv \
  rtl/jdb_lock_sp.sv rtl/jdb_pilot_lock.sv dv/unit/lock/tb_pilot_lock.sv \
  dv/unit/lock/jdb_lock_sp_checks.sv
LOOP_RTL := rtl/jdb_pkg.sv rtl/jdb_loop_pkg.sv rtl/jdb_track_mul.sv rtl/jdb_loop_align.sv \
  rtl/jdb_loop_land.sv rtl/jdb_loop_pull.sv rtl/jdb_loop.sv dv/unit/lock/tb_loop.sv

.PHONY: test-lock test-loop

test-lock: $(LOCK_BUILD)/pilot/Vtb_pilot_lock
	$(LOCK_BUILD)/pilot/Vtb_pilot_lock $(LOCK_RUN)

test-loop: $(LOCK_BUILD)/loop/Vtb_loop $(LOCK_BUILD)/loop_lead/Vtb_loop
	$(LOCK_BUILD)/loop/Vtb_loop $(LOCK_RUN)
	$(LOCK_BUILD)/loop_lead/Vtb_loop $(LOCK_RUN)

$(LOCK_BUILD)/pilot/Vtb_pilot_lock $(LOCK_BUILD)/loop/Vtb_loop $(LOCK_BUILD)/loop_lead/Vtb_loop: $(COV_DEPS)
$(LOCK_BUILD)/pilot/Vtb_pilot_lock: $(LOCK_RTL) dv/unit/lock/tb_pilot_lock.cpp dv/unit/lock/test.mk
	@mkdir -p $(LOCK_BUILD)/pilot
	verilator $(LOCK_VFLAGS) --top-module tb_pilot_lock -Mdir $(LOCK_BUILD)/pilot $(call cov_flags,tb_pilot_lock) \
	  $(LOCK_RTL) dv/unit/lock/tb_pilot_lock.cpp -o Vtb_pilot_lock \
	  > $(LOCK_BUILD)/pilot/build.log 2>&1 || { tail -30 $(LOCK_BUILD)/pilot/build.log; exit 1; }

$(LOCK_BUILD)/loop/Vtb_loop: $(LOOP_RTL) dv/unit/lock/tb_loop.cpp dv/unit/lock/test.mk
	@mkdir -p $(LOCK_BUILD)/loop
	verilator $(LOCK_VFLAGS) --top-module tb_loop -Mdir $(LOCK_BUILD)/loop $(call cov_flags,tb_loop) \
	  $(LOOP_RTL) dv/unit/lock/tb_loop.cpp -o Vtb_loop \
	  > $(LOCK_BUILD)/loop/build.log 2>&1 || { tail -30 $(LOCK_BUILD)/loop/build.log; exit 1; }

# The receiver's leads, for the cases that need the correction queue
$(LOCK_BUILD)/loop_lead/Vtb_loop: $(LOOP_RTL) dv/unit/lock/tb_loop.cpp dv/unit/lock/test.mk
	@mkdir -p $(LOCK_BUILD)/loop_lead
	verilator $(LOCK_VFLAGS) --top-module tb_loop -Mdir $(LOCK_BUILD)/loop_lead $(call cov_flags,tb_loop) \
	  -GAPPLY_4K=3 -GAPPLY_8K=2 -CFLAGS "-DTB_LOOP_APPLY_4K=3 -DTB_LOOP_APPLY_8K=2" \
	  $(LOOP_RTL) dv/unit/lock/tb_loop.cpp -o Vtb_loop \
	  > $(LOCK_BUILD)/loop_lead/build.log 2>&1 || { tail -30 $(LOCK_BUILD)/loop_lead/build.log; exit 1; }
