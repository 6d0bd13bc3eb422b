# SymbiYosys proofs at small sizes. Run from the repository root.

FORMAL_BUILD := build/formal
FORMAL_SBY ?= sby
FORMAL_TIMEOUT ?= 240
FORMAL_JOBS := jdb_fifo:depth4 jdb_fifo:depth3 jdb_fft_sched:prove jdb_fft_sched:bmc

# A job that times out or returns anything but PASS is a failure
.PHONY: formal
formal:
	@mkdir -p $(FORMAL_BUILD); passed=0; failed=0; \
	for job in $(FORMAL_JOBS); do \
	  file=$${job%%:*}; task=$${job##*:}; \
	  start=$$(date +%s); \
	  ( cd formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(FORMAL_SBY) -f \
	      -d ../$(FORMAL_BUILD)/$${file}_$$task $$file.sby $$task ) \
	      > $(FORMAL_BUILD)/$${file}_$$task.log 2>&1; \
	  status=$$?; seconds=$$(( $$(date +%s) - start )); \
	  if [ $$status -eq 0 ] && grep -q 'DONE (PASS' $(FORMAL_BUILD)/$${file}_$$task.log; then \
	    echo "PASS $${file}_$$task ($$seconds s)"; passed=$$((passed + 1)); \
	  else \
	    echo "FAIL $${file}_$$task: see $(FORMAL_BUILD)/$${file}_$$task.log ($$seconds s)"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
