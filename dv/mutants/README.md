# Mutants

`table.csv` lists deliberate test bugs: one-line faults drawn by `scripts/mutants.py draw` on RTL lines picked with `shuf`, half in control logic, with each fault taken from a fixed operator list. `scripts/mutants.py run TEST...` applies each row whose catching test is listed to a copy of the sources under `build/mutants/` and runs that test there. A row is killed only when the test reports a failure, an assertion or its watchdog; a build error or a wall-clock time-out is no kill.

Rows removed because the mutant does not elaborate:

| Row | File and line | Reason |
|---|---|---|
| 21 | `rtl/jdb_fft_tagq.sv:45` | inverting the power-of-two check raises its elaboration `$error` |

`waivers.txt` lists surviving rows proved equivalent, with the reason; it holds at most two.
