# Top-level testbench

The testbench drives `jdb_rx_top` from C++ through Verilator. A transmitter and channel model make the input, and a transaction-level model of the interface specification predicts every output symbol. Expected values come only from these models: the transmitter's own cells, the subcarrier rules of the specification, and a double-precision receiver that is given the true channel, clock and carrier.

## Running

From the repository root:

```
make dv-test                    # CI set, small and large builds (or make -f dv/tests.mk dv-test)
make dv-long                    # long runs
python3 scripts/run_dv.py --only e2e_4k_cp192   # one test, after dv-build
```

Both builds go to `build/dv/small` and `build/dv/large` (`NUM_CHANNELS` 1 and 2) with `--assert` and random initial state, and every test runs with `+verilator+rand+reset+2`. Each test prints its measurements as `NOTE` lines, then `PASS name` or `FAIL name: reason`. Logs are kept in `build/dv/logs`. The runner closes with `N passed, N failed`. Each miss in a failure line ends with the name of its check in brackets. A line of `known_failures.txt` gives a test, the checks it is known to miss and the reason. A listed test that misses only those checks prints `XFAIL` and does not fail the run, one that misses any other check, crashes or times out prints `FAIL`, and one that passes prints `XPASS`. The runner runs one test a core, fewer when free memory is short. One test alone can be run as `build/dv/small/Vjdb_rx_top --test NAME +verilator+rand+reset+2`.

Every test has a fixed seed taken from its name and a cycle watchdog. A test that cannot run (a missing case file, a build that fails, a timeout) fails. Assertions are on from the end of the power-on reset, because the state they read is random until then, and stay on through every later reset. A failed assertion ends the test with the assertion's message in its reason. For debugging past a known assertion, `--no-assert` (on a test binary or on `scripts/run_dv.py`) keeps them off. The make targets never pass it.

`DV_RTL_ROOT=DIR` builds against the `rtl/` of another copy of the sources, for example an export of a commit.

`make dv-macro` builds the model with `JDB_ASAP7_MACROS` defined, so that every array above 4,096 bits is a macro model from `dv/unit/common/fakeram_models.sv` as in synthesis (one channel in `build/dv/macro`, two in `build/dv/macro-large`, no coverage), and runs the CI set on both. The register-file models return a random word on a read of the word written in the same cycle, as the macros leave it undefined, and report how many they saw. `make dv-test` also builds `build/dv/macro` and runs `e2e_4k_sp2` on it.

## Layout

| Folder | Contents |
|---|---|
| `tb/` | port access for both builds, clock and resets, sample sources, AXI4-Stream monitors with random and long TREADY stalls, the AXI4-Lite manager, register programming through `sw/jdb_regs.h` |
| `model/` | transmitter, channel, ideal receiver, subcarrier rules and the output checker |
| `tests/` | the tests, one `Register` entry each |
| `tests/cases/` | the invented 4K and 8K tables (CP list, exclusions, PLC, pilot pattern and generators) |

The transmitter builds 4K and 8K symbols with prefix and raised-cosine roll-off at 204.8 Msps, with continuous and scattered pilots from the programmed generators, PLC and QAM data cells, and zeros on excluded subcarriers. The scattered-pilot pattern starts at a random index. Each symbol's roll-off runs on past its end as a tapered cyclic suffix, which a test can replace with independent noise at the body's power, as the acquisition unit test sends symbols without a suffix. The channel adds echoes (three at -12, -18 and -24 dB unless a test gives its own delays and gains), then interpolates to the receiver's 409.6 MHz clock with a 128-tap windowed sinc at the set clock offset (which can change sign in mid-run), adds the interferer, carrier offset, phase noise and noise at the set in-band SNR, and scales to 16 bits with 12 dB of headroom.

Firmware settings follow the unit descriptions. The estimator tables are designed by least squares over delays from zero to the prefix for `EST_HALF` = 8, the FFT schedules are the recommended ones, and the loop gains scale with the symbol length. `LOCK_THRESHOLD` is set to 2.0, its reset value, because with scattered pilots every eighth subcarrier the true trial reads about 2.6 times the mean of the 17 trials. Tests with pilots on every 4th or 2nd subcarrier set it to 1.5 and 1.25, below the true trial's ratio at those spacings. The `reset_values_*` tests leave the thresholds and loop gains at their reset values.

The output checker ties each output symbol to a sent symbol by correlation on its first symbol after lock and by symbol number afterwards. For every symbol it checks the subcarrier list of the bank the model expects (index, type, count, order, `tlast`, a constant `tuser`, zero pad bits), that symbol numbers never go back, and that the symbol's own MER clears a 20 dB floor, which catches a corrupted or misnumbered symbol. MER is then compared with the ideal receiver's on the same data cells, from the output symbol one scattered-pilot period after the first on. By then every subcarrier's estimate has been refreshed at least once since the first output, which is the steady state that the MER target describes.

Timing error at the FFT input is measured by a probe bound into each channel (Verification plan, Timing probe at the FFT input). As a second measure, the phase slope across subcarriers of the equalized cells against the sent cells, converted to samples, less the same slope from the ideal receiver, shows the timing error that the equalizer leaves uncorrected, which is what reaches the constellation.

## Monitors

| Monitor | Rule |
|---|---|
| Sample input | `o_sample_ready` equals the channel's reset one cycle earlier for global, port and register resets, the `RESET` bit followed from the cycle its write response is first offered. A sample refused while `o_sample_ready` should be high counts as dropped. |
| AXI4-Stream | a stalled beat keeps `tvalid` and its data, also through a channel reset; no new beat from the second cycle of a channel reset; nothing offered in global reset; a symbol cut by a reset is closed, never joined to the next |
| AXI4-Lite | responses hold while stalled, none without a request, no handshake in global reset |

## Tests

The CI set (`dv-test`):

| Test | Build | Checks |
|---|---|---|
| `model_selfcheck` | small | the generator example of the specification, the smoothing sets against the channel model, the ideal receiver's MER at 45 dB, and that the checker catches a missing, swapped, mistyped or mis-framed beat, a data beat with flipped sign bits, and a symbol numbered one ahead or the same as the one before |
| `register_access` | small | reset values, `STATE` after the global reset and in the first cycle after a register and a port channel reset (SEARCH, epoch 1 and then one up per reset, `INT_OFFSET` 0, `SP_PHASE` 0, reserved bits 0), address bits [1:0] ignored, partial strobes, unmapped and read-only addresses, reserved bits, coefficient sign extension, CP list reference and exclusion bits against the generator model |
| `state_reset_values` | large | the `STATE` checks of `register_access` on both channels, and the other channel's `STATE` unchanged by each reset |
| `e2e_4k_cp192` | small | 4K, 192 prefix, three echoes, 45 dB, carrier offset 0.3, +10 ppm, an interferer in an exclusion band, PLC: every symbol against the model, MER within 0.5 dB of the ideal receiver, acquisition within one pattern period plus 16 symbols, found mode and prefix, lock interrupt, `SYMBOL_OUT` against the symbols seen, reliability against the true SNR (mean within 3 dB), no error counted and no symbol number missing |
| `e2e_4k_cp1024` | small | the same with the 1,024 prefix at 35 dB |
| `axis_backpressure` | small | random TREADY, stalls to two symbols and one of 24 symbols: stream rules, every symbol whole and in order, symbol numbers missing only as counted drops, named after the random stalls and after the long one and matched to `WINDOW_DROP` and `BANK_COLLISION`, symbols in the banks kept through the stall, lock kept |
| `axis_stall_drop_order` | small | the same link and stalls, with the drop counters polled four times a symbol through the long stall: each symbol it drops counted once in `BANK_COLLISION` or `WINDOW_DROP`, after its window and within 6 symbol periods of it |
| `reset_under_traffic` | small | global reset mid-symbol with a read in flight, then reset values; port channel reset with a beat held; register channel reset; an access in the first cycle after each; epoch, counters and commit state; output clean after each, the symbol each reset cuts named and its beats checked as the start of that symbol, and no symbol sent before the reset output after it |
| `two_channel_isolation` | large | channel 1 reset, reprogrammed, starved and faded while channel 0 streams with no missing symbol, no error and full MER |
| `reset_burst_isolation` | large | eight channel 1 resets within one FFT latency: epoch count, channel 0 unchanged, channel 1 recovers |
| `two_channel_load` | large | both channels in 4K at the 192 prefix and +10 ppm: no sample refused, no symbol dropped, MER on both |
| `sp_phase_random` | small | scattered-pilot phase found from three random transmitter pattern starts |
| `int_offset_edge` | small | carrier offsets of ±0.49 and ±0.5 subcarrier: at most one integer correction, one lock, MER |
| `interferer_beside_cp` | small | tone 25 dB above data, off grid, four subcarriers from a continuous pilot at a band edge: integer offset 0, MER |
| `input_gap_cut` | small | input valid low for 2,400 cycles, sixteen times at spread phases: a frame cut counted, lock kept, no corrupted symbol, symbols missing only as counted drops |
| `commit_after_reset` | small | two commits after a mid-traffic channel reset both apply and unlock the shadow |
| `cancel_after_apply` | small | cancel after the commit applied: still applied, shadow locked and refusing writes until the old bank drains |
| `short_segment` | small | a 5-subcarrier segment between two single excluded subcarriers |
| `relock_after_fade` | small | fade to loss of lock with symbols in flight, then MER of the first symbols after re-lock |
| `rolloff_eq_prefix` | small | roll-off equal to the prefix during blind search: prefix and mode found, lock, acquisition time |
| `band_edge_cp` | small | exclusion bands with a continuous pilot just outside one edge and on the other's edge |
| `commit_shadow_busy` | small | commit with the output held: shadow writes refused while pending and while the old bank drains, then accepted, each symbol on its own map |
| `commit_cp_list_locked` | small | commits that add, remove and re-seed continuous pilots while locked: no loss of lock, no missing symbol, MER |
| `commit_rules` | small | commit before lock is late; commits 10 and 40,000 symbols behind are late (modular compare); a cancelled commit changes nothing |
| `commit_on_lock_symbol` | small | a map switch committed for the lock symbol, taken from the specification as the `LOCK_CONFIRM`-th window, and the LOCK event timed to that window's pass 2 from the sent symbols |
| `isolation_compare` | large | the same channel 0 stimulus run with channel 1 idle, then with channel 1 loading the FFT, reset eight times, switched to 8K and back, starved, faded and register-reset: channel 0's beats identical, and channel 1 output seen in the disturbed run |
| `sched_reset_order` | large | channel 0 in 4K beside channel 1 in 8K, channel 1 reset at the port each time it is passed over: every FFT admission against the testbench's rule (passed-over first, then 4K before 8K, round robin, a reset channel losing its place), at least one decision depending on the lost place, channel 0 with no missing or dropped symbol and no loss of lock |
| `mer_threshold` | small | noise bursts on half the symbols, thresholds below, between and above the two MER groups: `MER_LOW` after every symbol against the testbench's MER of the symbol within 1.0 dB, one interrupt, re-armed by a counter clear |
| `mer_register_45db`, `mer_register_35db` | small | the `MER` register against the testbench's MER of the same symbols, within the specification's tolerance |
| `reliability_4k_45db`, `reliability_4k_35db` | small | 4K, 192 prefix, three echoes, no interferer: after 144 output symbols, the mean reliability over 24 symbols against the channel model's \|H\|² over the noise variance, within the specification's -0.9 to +0.6 dB, and no data cell at 0 |
| `reset_global`, `reset_channel_port`, `reset_channel_register` | small | each reset alone in mid-traffic, with a sample, an AXI4-Lite access and a stream handshake in the first cycle after it ends; the port reset holds a beat in mid-symbol and the register reset a `tlast` beat; the symbols cut against those the specification cuts, and every symbol after the reset against the model |
| `state_after_resets` | small | a tracking channel reset by register, then by port, then by the global reset: `STATE` as after reset in the first cycle after each channel reset and after the global one, `SP_PHASE` 0 in every read until the channel reaches FILL again, then below `SP_PERIOD`, and after a re-lock that outputs from the same symbol number as the first lock, at the same lead to the transmitter's pattern index as at the first lock |
| `reset_values_4k`, `reset_values_8k` | small | end to end with thresholds and loop gains left at their reset values |
| `acq_first_valid_8k_cp1024`, `acq_first_valid_4k_cp192` | small | blind search at reset values: first output beat within one pattern period plus 16 symbols, mode and prefix found, `ACQ_FOUND` counted, no mismatch |
| `cand_prefix_access` | small | every candidate prefix register written with random data and read back through its field mask |
| `interrupt_rules` | small | `INT_STATUS` set for exactly the events counted since reset with nothing enabled, reads without side effects, `IRQ_STATUS` and `o_irq` behind their own enables, a write of 0 and a clear of another bit leave the interrupt, `o_irq` falls in the cycle after the clearing response is first offered, a recurring event sets its bit again |
| `irq_rise` | small | `o_irq` low in the cycle of the `tlast` handshake that counts `SYMBOL_OUT` and in the next, high in the one after |
| `irq_per_channel` | large | both channels locked with `LOCK` pending: `IRQ_STATUS` bit per channel behind its own `INT_ENABLE`, `o_irq` only where `IRQ_ENABLE` shares a bit, each channel's clear acting on its own bit |
| `counter_clear` | small | a partial-strobe write to a counter refused and the count kept, a full-strobe write of any value clears only its own counter, `SYMBOL_OUT` then counts the symbols seen from zero |
| `disable_and_relock` | small | `ENABLE` cleared while tracking: SEARCH with the epoch one up and no event, and while disabled no beat, no count, no find, `NCO_FREQ` 0 and `RESAMPLER_STEP` 0x80000000, no symbol left open; then enabled again: one more lock, the same epoch, every symbol checked |
| `prefix_change_relock` | small | a commit from the 192 to the 256 prefix while tracking: applied on time, `LOSS_OF_LOCK` and one epoch step, no old-bank symbol at or after the switch, re-acquisition of the new prefix, every symbol checked, MER within 0.5 dB of the ideal receiver from one pattern period after the first new output |
| `mismatch_then_lock`, `mismatch_twice_then_lock` | small | blind search with the bank at 4K and the 192 prefix while 4K with the 256 prefix arrives at a carrier offset of 0.3: one or two `MODE_MISMATCH` interrupts with the channel still in SEARCH, then the pending commit cancelled and the 256 prefix committed in SEARCH (applied late, `LATE_COMMIT` 1). At the matching find `ACQ_CFO` and `NCO_FREQ` within 400 of 2^16 subcarrier of the true offset, first output within one pattern period plus 16 symbols of the commit, mode and prefix found, one lock with its interrupt, every symbol against the model, MER within 0.5 dB of the ideal receiver from one pattern period after the first output, no further mismatch and no error counted |
| `channel_reset_keeps` | small | a port and a register reset overlapping both ways step the epoch once each, `PENDING`, `APPLIED` and `LATE` cleared, `ACTIVE_BANK`, `MER` and `INT_STATUS` kept, no loss of lock counted |
| `commit_in_reset` | small | a commit written while the channel is held by the port and then by the register is ignored: never pending, `ACTIVE_BANK` kept, the link back on its own tables |
| `epoch_wrap` | small | 17 register channel resets of a running channel: the epoch one up each time and from 15 to 0, then lock and every symbol checked |
| `cp_list_out_of_order` | small | a CP list programmed with one entry below its predecessor and one repeated entry: both left out of the type stream, every symbol against the model, MER within 0.5 dB of the ideal receiver |
| `expansion_time` | small | 8K, 128 CP list entries out to subcarrier 8,191, a 16-bit generator and a random exclusion bitmap: `EXPAND_BUSY` clear within 1,500 cycles of the write that last restarts the expansion, reference and excluded bits of every entry against the generator model |
| `table_access_in_sweep` | small | a coefficient write and a coefficient read in the first cycle after the global reset: both answered after the 256-cycle sweep, the write kept and the read cleared |
| `axil_write_then_read` | small | a write and a read of the same register offered in the same cycle, on the global page, a live setting and a bank scalar: the read returns the new value |
| `clock_reversal_4k` | small | 4K, 192 prefix, clock offset stepped from +10 to -10 ppm and back while tracking: lock held with no new acquisition, no symbol missing or dropped, every symbol above the floor, and over symbols 100 to 199 after each step the window at the FFT input within 0.02 sample rms of its place before the steps, `RESAMPLER_STEP` within 0.5 ppm of the clock, MER within 0.5 dB of the ideal receiver |
| `first_symbols_after_lock` | small | the `relock_after_fade` link from its first lock: MER of the first 8 output symbols within 0.5 dB of the ideal receiver |
| `timing_probe_schedule` | small | the timing probe's schedule rule on window lists written by hand (a 150-sample late move, a relock with a dropped window and a 900-sample early move, a relock on the old grid, a channel reset with a 2,047-sample early move, a mode-changing commit, a global reset at the same epoch, symbol numbers through the wrap), each against the window its schedule starts at, and a repeated or lower symbol number in one epoch refused |
| `first_symbols_after_correction` | small | the same on the `int_offset_edge` -0.5 subcarrier link, which locks after one integer correction |
| `acq_set_ci_4k`, `acq_set_ci_8k` | small | one case of the acquisition set (`acq_set_*` below) each, with the FFT size pinned to 4K and 8K and the rest drawn from seeds 9,001 and 9,002 |
| `acq_set_ci_load` | large | the same beside a loaded channel, 4K drawn from seed 9,003 while channel 1 streams 4K at the 192 prefix |
| `acq_set_ci_far_4k` | small | the `acq_set_far_4k` case below |
| `acq_set_metric_burst` | small | channel 0 alone, 4K with the 512 prefix, roll-off 256 and backoff 73, a path 30 samples ahead of the strongest and two behind it, 41.8 dB, +5.7 ppm, +0.07 subcarrier with the coupled step, a 10 dB tone, spacing, shift and period 4, 1 and 4, `EST_HALF` 0, candidates 768 and 512, at a start phase where a weak metric burst falls shortly before a true prefix peak: mode and prefix found, `ACQ_FOUND` counted, no `MODE_MISMATCH`, first output within one pattern period plus 16 symbols, the search length and the first output reported |
| `search_return_switch`, `search_return_switch_relock` | small | 4K, 192 prefix, spacing and period 4: a commit of the same tables with the 256 prefix eight symbols after the last output symbol, on bench seeds at which the return to SEARCH falls in the set-up of a symbol already in pass 2: every symbol that comes out checked against the model (types from its own bank and pattern index, values, framing, the 20 dB floor), no symbol missing whose pass 2 must have started in TRACK, none at or after the commit symbol before the relock, and for `_relock` four symbols of the new bank |
| `search_return_disable`, `search_return_fade` | small | the same link left by `ENABLE` = 0 and by a fade to loss of lock a set number of cycles after an output symbol's last beat: every symbol that still comes out checked as above (types and framing only for the fade), then the link back and two more symbols |
| `cand_repeat_256`, `cand_repeat_512` | small | `CAND_PREFIX0` = `CAND_PREFIX1` = the true prefix and `CAND_COUNT` 2, 4K at 45 dB: first output within one pattern period plus 16 symbols, `ACQ_RESULT` 4K with the true prefix, `ACQ_FOUND` counted, no `MODE_MISMATCH`, eight symbols against the model |
| `halving_10_stages`, `halving_11_stages`, `halving_12_stages` | small | 4K, 192 prefix, 45 dB, input 12 dB below full scale, spacing and period 4, `SCALE` 0x1AFE, 0x1BFE and 0x1FFF: every symbol against the model, and the MER over 16 symbols from one pattern period after the first output above the ideal receiver's combined with the FFT's error bound at that schedule (Shared FFT page, Error bound), less 0.5 dB |
| `halving_12_stages_weak` | small | the same at `SCALE` 0x1FFF with the input 24 dB below full scale |
| `reset_one_cycle_idle`, `reset_one_cycle_access` | small | 64 power-up states each, `i_rst_n` low for one edge, then idle (or an ID read in the first cycle after it): no assertion, `TABLE_STATUS` after the sweep, ID answered |
| `reset_one_cycle_bring_up`, `reset_one_cycle_traffic` | small | a link brought up after a one-cycle reset from power-up; a one-cycle reset of a tracking link with a write in flight and an ID read in the first cycle after it: reset values, `STATE` SEARCH with epoch 1, the link up again and checked against the model |
| `rate_step_4k_up`, `rate_step_4k_down`, `rate_step_8k_up`, `rate_step_8k_down` | small | 4K with the 192 prefix or 8K with the 1,024 prefix, spacing and period 4, `GEAR_COUNT` 8, 45 dB, three echoes: the crystal steps from -10 to +10 ppm (or back) half-way through a symbol, five output symbols into the tracking gear. Lock held, no symbol missing, every symbol before the step and from the recovery count on above the 20 dB floor (those between above 15 dB), the window at the FFT input within 0.02 sample rms from the recovery count (sixth symbol at 4K, fifth at 8K) to the end, and the MER over the pattern period one period after the recovery count, and from there to the end, within 0.5 dB of the ideal receiver |
| `rate_step_4k_up_early`, `rate_step_8k_down_late` | small | the checks of the `rate_step` tests with the step at 0.05 to 0.15 of a sent symbol in 4K from -10 to +10 ppm, and at 0.85 to 0.95 in 8K from +10 to -10 ppm |
| `clock_step_8k_single_pilot` | small | 8K with the 1,024 prefix, roll-off 64, backoff 32, `SCALE` 0x135A, spacing, shift and period 4, 1 and 4, `EST_HALF` 7, `EST_AVG_ACQ` 1, `EST_AVG_TRACK` 3, `EST_NOISE_AVG` 3, `EST_AGE_LIMIT` 12, `GEAR_COUNT` 8, paths 33, 97 and 466 samples behind the strongest at -20.1, -17.7 and -19.3 dB, 45 dB, carrier offset +0.148, no interferer. The crystal steps from +10 to -10 ppm at 0.10 to 0.15 of the sent symbol four output symbols after the first, where the skipped passes of the catch-up meet store entries with one pilot since their restart. The checks of the `rate_step` tests apply. The run on the small build reads 0.0010 sample rms from the recovery count and 44.30 dB against the ideal receiver's 44.56 dB over the measured period, in 24 s of CPU |
| `gear_before_pull_4k_up`, `gear_before_pull_4k_down` | small | 4K, 192 prefix, spacing and period 4, `GEAR_COUNT` 4, ±9.5 ppm, 45 dB, three echoes: the first output symbol and the first 8 within 0.5 dB of the ideal receiver, the `MER` register within 1.5 dB of the data cells' MER, and after 68 output symbols every symbol's mean reliability over its data cells within -0.9 to +0.6 dB of the true SNR |
| `plc_reliability_45db` | small | 4K, 192 prefix, 8 PLC subcarriers, 45 dB: after 144 output symbols, the outer PLC cells never at 0 and their mean reliability within -0.9 to +0.6 dB of the true SNR in every symbol, and every inner PLC beat with a reliability |
| `unvisited_reliability_45db` | small | spacing 8, shift 2, period 4, 45 dB: after 80 output symbols, no data cell on a residue that no scattered pilot visits at 0 (those beside an exclusion under a check of their own), and every symbol's mean reliability over its data cells within -0.9 to +0.6 dB of the true SNR |
| `e2e_4k_sp2` | small, and the macro build | 4K link with scattered pilots on every second subcarrier (spacing 2, shift 1, period 2, `LOCK_THRESHOLD` 1.25): acquisition, every symbol against the model, MER within 0.5 dB of the ideal receiver from symbol 32 on. On the macro build (`macro.e2e_4k_sp2`) the pilot lock's residue sums collide on one address every beat |

The long set (`dv-long`):

| Test | Build | Checks |
|---|---|---|
| `timing_8k_2000` | small | 2,000 symbols, 8K, 1,024 prefix, 35 dB: RMS timing error at the FFT input below 0.02 sample, common phase within 0.05 rad, MER |
| `clock_step_8k` | small | +10 ppm to -10 ppm and back to +10 ppm, each step instant, against the specification's rule for a clock step: lock held, no symbol missing, every symbol above the 20 dB floor except the step symbol and the four after it, and from the fifth symbol after each step to the next one the window at the FFT input within 0.02 sample rms and, one pattern period later, the MER within 0.5 dB of the ideal receiver; the same for the stretch before the first step, the output's residual delay and phase over the run, and the timing at the FFT input over the whole run reported |
| `clock_step_8k_coupled` | small | the same steps with loop coupling on |
| `clock_step_8k_run` | small | the checks of `clock_step_8k`, and the timing at the FFT input over the whole run, transients included, below 0.02 sample rms |
| `rate_step_4k_down_early`, `rate_step_4k_up_late`, `rate_step_4k_down_late`, `rate_step_8k_up_early`, `rate_step_8k_down_early`, `rate_step_8k_up_late` | small | the same checks for the other sizes, directions and step points |
| `mer_8k` | small | 8K, echoes to 950 samples, four exclusion bands, 45 dB: MER within 0.5 dB of the ideal receiver |
| `two_channel_load_long` | large | the load test over 400 symbols with both channels in 4K, then both in 8K at the 192 prefix: no sample refused, MER on both |
| `mer_budget` | small | the `e2e_4k_cp192` stimulus with the error the receiver adds over the ideal receiver split into common gain, phase and slope, per-subcarrier static and fluctuating parts, cells near exclusions, and its course by pattern period: every output symbol from one pattern period on within 0.5 dB of the ideal receiver, and the last four periods within the allowance (3.86e-6). `JDB_BUDGET` changes SNR, phase noise, clock and carrier offset, interferer, estimator and timing-gear settings for one run, which is then not checked and ends in FAIL |
| `reliability_8k_45db`, `reliability_8k_35db` | small | the reliability check of `reliability_4k_45db` on 8K links with the 1,024 prefix |
| `mer_budget_floor` | small | the same link without noise, phase noise or clock offset: added error below 1.6e-6 |
| `window_probe_*` | small | first window position at the FFT input over sizes, roll-offs and backoffs, with and without echoes, against the acquisition bounds |
| `acq_set_1` to `acq_set_24` | small | blind acquisition of a case drawn from the seed (Verification plan, Acquisition set): mode and prefix in `ACQ_RESULT` and no `MODE_MISMATCH`, first output within one pattern period plus 16 symbols, MER of the first pattern period of output within 0.5 dB of the ideal receiver, and the window at the FFT input within 0.02 sample rms of the backoff over the second |
| `acq_set_load_1001` to `acq_set_load_1003` | large | the same on channel 0 while channel 1 streams 8K at the 192 prefix, which must lose no symbol and keep its MER |
| `acq_set_seed_N`, `acq_set_load_seed_N` | small, large | a seed of the set that has missed, replayed under its own name |
| `acq_set_new_N` | small | forty more draws of the set on seeds drawn once and not used for tuning, with the checks of `acq_set_1` to `acq_set_24` |
| `acq_set_far_8k`, `acq_set_far_8k_cluster`, `acq_set_far_4k` | small | echoes that pull the acquisition's window beyond the alignment discriminator's pull-in, the direct path holding two thirds of the power: the checks of the set, MER within 0.5 dB of the ideal receiver also from one pattern period after the first output on, and `WINDOW_ALIGN` non-zero and equal to the windows' move since the acquisition |
| `acq_set_equal_echo` | small | an echo as strong as the direct path: mode, prefix and first output as in the set, MER within 0.5 dB of the ideal receiver over the first pattern period and from the second on, `WINDOW_ALIGN` 0 and the windows where the acquisition put them |
| `acq_set_slow_seed_N`, `acq_set_slow_sfx_seed_N` | small | the ten slowest searches of the acquisition sweep, each drawn as the unit test draws it: mode and prefix found and the first output within one pattern period plus 16 symbols, MER and window reported |
| `search_return_switch_sweep`, `search_return_disable_sweep`, `search_return_fade_sweep` | small | the checks of `search_return_switch` over link seeds 1 to 36, and of `search_return_disable` and `search_return_fade` over 24 delays spread over one symbol period |
| `plc_reliability_35db` | small | the checks of `plc_reliability_45db` at 35 dB |

A symbol-number wrap needs 65,536 symbols and is not run. The modular compare is covered by commits far behind the current symbol in `commit_rules`.
