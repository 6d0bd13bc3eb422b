# SymbiYosys proofs at small sizes. Run from the repository root.

FORMAL_BUILD := build/formal
FORMAL_SBY ?= sby
# Per job. jdb_fft_sched:bmc, the longest, took 40 s in CI pinned to two cores, but ran
# out of 240 s in a run on the same two cores while they were busier
FORMAL_TIMEOUT ?= 900
FORMAL_JOBS := jdb_fifo:depth4 jdb_fifo:depth3 jdb_fft_sched:prove jdb_fft_sched:bmc \
  jdb_fft_tagq:depth4 jdb_fft_tagq:depth2 jdb_out:prove jdb_reorder:prove jdb_map:prove \
  jdb_map:cancel
FORMAL_KNOWN := dv/known_failures.txt

# A job that times out or returns anything but PASS is a failure. A job named in the
# known-failures list whose proof finds a counterexample is reported as XFAIL instead, but
# an error or a time-out still fails.
.PHONY: formal
formal:
	@mkdir -p $(FORMAL_BUILD); passed=0; failed=0; known=0; \
	for job in $(FORMAL_JOBS); do \
	  file=$${job%%:*}; task=$${job##*:}; \
	  start=$$(date +%s); \
	  ( cd formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(FORMAL_SBY) -f \
	      -d ../$(FORMAL_BUILD)/$${file}_$$task $$file.sby $$task ) \
	      > $(FORMAL_BUILD)/$${file}_$$task.log 2>&1; \
	  status=$$?; seconds=$$(( $$(date +%s) - start )); \
	  if [ $$status -eq 0 ] && grep -q 'DONE (PASS' $(FORMAL_BUILD)/$${file}_$$task.log; then \
	    echo "PASS $${file}_$$task ($$seconds s)"; passed=$$((passed + 1)); \
	  elif grep -q 'DONE (FAIL' $(FORMAL_BUILD)/$${file}_$$task.log && \
	      grep -q "^$${file}_$$task " $(FORMAL_KNOWN) 2>/dev/null; then \
	    echo "XFAIL $${file}_$$task: see $(FORMAL_BUILD)/$${file}_$$task.log ($$seconds s)"; \
	    known=$$((known + 1)); \
	  else \
	    echo "FAIL $${file}_$$task: see $(FORMAL_BUILD)/$${file}_$$task.log ($$seconds s)"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$known known failures, $$failed failed"; \
	[ $$failed -eq 0 ]
