# Mutants

`table.csv` lists deliberate test bugs: one-line faults drawn by `scripts/mutants.py draw` on RTL lines picked with `shuf`, half in control logic, with each fault taken from a fixed operator list. `scripts/mutants.py run TEST...` applies each row whose catching test is listed to a copy of the sources under `build/mutants/` and runs that test there. A row is killed only when the test reports a failure, an assertion or its watchdog that the same test does not report on the unchanged sources, which the run measures first, so a case on the known-issues list that fails anyway kills nothing. A build error or a wall-clock time-out is no kill. A row whose test is not among those listed fails the run, so that no row is skipped without a word.

The catching test is a unit test, or `dv-small-NAME` for a row that only the top-level testbench reaches. That target builds the small top-level model of the copy without coverage and runs test `NAME` on it (row 14 uses `e2e_4k_cp192`).

A surviving row is closed in one of two ways:

* `proofs.txt` names the make target of an equivalence proof. `make mutants` runs that target for the row, and the row passes only when the proof runs to its `PASS` line. A proof that fails, times out or cannot run fails the row.
* `waivers.txt` gives the reason the row is equivalent, for a row no proof has closed. It holds at most two rows.

`make prove-mutant-N` runs eqy on the module that row N changes, the mutated copy against the committed sources, with the RAM wrapper as a black box in both. Row 1 has its own proof in `dv/unit/frontend/mutant_01/`, because two of its registers are equal only from a reset, which eqy cannot assume, so a PDR proof of both copies from one reset closes them.

| Row | Closed by | Result |
|---|---|---|
| 1 | `make prove-mutant-01` | eqy proves every partition except the two pair registers, and the proof from reset closes those |
| 24 | `make prove-mutant-24` | eqy proves all 175 partitions of `jdb_lock_trial` |
| 28 | waiver | `make prove-mutant-28` proves 386 of the 387 partitions of `jdb_fft_inbuf` and fails on `rd_words_left_r`, whose reset value is the mutation |

Rows removed, each because its mutant does not elaborate or its line is gone:

| Row | File and line | Reason |
|---|---|---|
| 21 | `rtl/jdb_fft_tagq.sv:45` | inverting the power-of-two check raises its elaboration `$error` |
| 10 | `rtl/jdb_map_phase.sv:203` | the module was rewritten and the line no longer exists |
| 2 | `rtl/jdb_loop.sv:168` | the line's text now appears more than once in the file, so the row no longer names one line |
| 29 | `rtl/jdb_loop.sv:352` | the line's text now appears twice in the file, so the row no longer names one line |
| 9 | `rtl/jdb_acq.sv:515` | the acquisition was split into several modules and the line no longer exists |
| 33 | `rtl/jdb_loop.sv:939` | the pull-in is taken on the first usable fit, so the flag that held the previous fit's usability and the line are gone |
