# Mutants

`table.csv` lists deliberate test bugs: one-line faults drawn by `scripts/mutants.py draw` on RTL lines picked with `shuf`, half in control logic, with each fault taken from a fixed operator list. `scripts/mutants.py run TEST...` applies each row whose catching test is listed to a copy of the sources under `build/mutants/` and runs that test there. A row is killed only when the test reports a failure, an assertion or its watchdog that the same test does not report on the unchanged sources, which the run measures first, so a case on the known-issues list that fails anyway kills nothing. A build error or a wall-clock time-out is no kill.

Rows removed, each because its mutant does not elaborate or its line is gone:

| Row | File and line | Reason |
|---|---|---|
| 21 | `rtl/jdb_fft_tagq.sv:45` | inverting the power-of-two check raises its elaboration `$error` |
| 10 | `rtl/jdb_map_phase.sv:203` | the module was rewritten and the line no longer exists |
| 2 | `rtl/jdb_loop.sv:168` | the line's text now appears more than once in the file, so the row no longer names one line |
| 29 | `rtl/jdb_loop.sv:352` | the line's text now appears twice in the file, so the row no longer names one line |
| 9 | `rtl/jdb_acq.sv:515` | the acquisition was split into several modules and the line no longer exists |
| 33 | `rtl/jdb_loop.sv:939` | the pull-in is taken on the first usable fit, so the flag that held the previous fit's usability and the line are gone |

`waivers.txt` lists surviving rows proved equivalent, with the reason; it holds at most two.
