# Jindabyne-OFDM

A two-channel DOCSIS 3.1 downstream OFDM receiver core in SystemVerilog. It takes complex baseband samples from the digital downconverter at 409.6 Msps and delivers equalized subcarriers on one AXI4-Stream per channel, ahead of the deinterleaver and LDPC decoder. Firmware programs it through a 32-bit AXI4-Lite slave. The target is one 409.6 MHz clock on ASAP7.

```
 per channel                                                  shared               per channel
 i_sample -> half-band -> Farrow -> derotator -> window -> input buffer -> scheduler -> FFT -> symbol banks
  409.6 Msps   filter    resampler  NCO+CORDIC  CP drop    cut-through   round robin  4K/8K    (2 per channel)
                                        |                                                       |
                                   acquisition                                pass 1: CP fit -> loops
                                                                              pass 2: derotate -> estimator
                                                                                      -> equalizer -> AXI4-Stream
                                                    estimator -> path search, discriminator -> loops
 map (two table banks, pilot LFSRs) feeds window, FFT tag, pass 1, pilot lock and pass 2
 registers (AXI4-Lite): live settings, shadow tables, commits, status, counters, interrupts
```

## Features

- 4K and 8K FFT modes at 204.8 Msps, cyclic prefixes of 192 to 1,024 samples, found blindly.
- Half-band prefilter, a half-sample phase stage and an 8-tap cubic Farrow resampler with a 32-bit phase accumulator, so all clock drift is absorbed before the FFT and the window never moves after lock.
- One shared radix-2^2 SDF FFT (18-bit datapath, per-stage scaling) time-shared between the channels.
- Continuous-pilot tracking of common phase and delay, second-order carrier and timing loops with two gears, corrections applied at a symbol boundary fixed in each channel's own sample count.
- Window alignment after lock: a coarse power-delay search over ±1,024 samples, which works from the sparse estimator store of the first fill symbols, and a nested discriminator find the strongest path in the channel estimate, and the resampler moves the windows onto the programmed backoff of that path in one prefix gap (early windows of any offset, late ones up to half the prefix less 32 samples a gap; `WINDOW_ALIGN` reads the shift).
- Channel estimation from scattered and continuous pilots with a per-subcarrier store, time averaging, aging and smoothing that stops at exclusion edges, with runs of pilot-less bins such as the PLC filled from their neighbours.
- One-tap equalizer with a Newton-Raphson reciprocal and an 8-bit reliability per subcarrier.
- Double-buffered tables committed at a symbol number, per-channel reset, counters, a per-channel MER threshold with its counter, and interrupts.
- Two builds from one source list: large (`NUM_CHANNELS=2`) and small (`NUM_CHANNELS=1`).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the design, file lists `jdb_common.f` and `jdb_rx.f` |
| `sw/` | `jdb_regs.h`, the register header |
| `dv/` | the C++ Verilator testbench, models and top-level tests; `dv/unit/` holds the unit testbenches, `dv/cover/` the coverage points and exclusions |
| `formal/` | SymbiYosys harnesses and jobs |
| `doc/` | specification (`interface.rst`), design description and unit pages, design review, verification plan |
| `syn/` | OpenROAD flow configuration, constraints, the Yosys elaboration script and the timing and area reports |
| `scripts/` | generators of the constant tables, the test and coverage runners and the mutant script |

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy, g++ and Python 3 with NumPy and SciPy (pinned in `scripts/requirements.txt`).

| Command | What it does |
|---|---|
| `make venv` | the virtual environment with the pinned Python packages, in the build folder |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys elaboration of both builds, failing on latches, loops and bad nets |
| `make test` | unit tests, proofs and the top-level CI set, closing with `N passed, N failed` |
| `make coverage` | line, branch and cover-point coverage of the data `make test` left, failing below 90% |
| `make formal` | SymbiYosys proofs of the FIFO, FFT scheduler, FFT tag queue, symbol banks, map commit and output register |
| `make mutants` | deliberate one-line faults run against the unit tests, see `dv/mutants/` |
| `make dv-long` | the long top-level runs (2,000-symbol timing, clock steps, 8K MER, two-channel load, window placement) |
| `make sweep-acq` | the large acquisition sweep, 3,000 seeded cases without and with the cyclic suffix |
| `make unit-timing` | a slow-corner timing spot check of each unit without wires, with its cells, flops and area (needs `FLOW_HOME`) |
| `make synth` | flat synthesis of both builds through the OpenROAD flow, the floorplan's first step and its slow-corner timing (needs `FLOW_HOME`) |
| `make pnr` | place and route of the units in `PNR_UNITS`, one at a time, to detailed route, with a table of routed nets, router violations and setup and hold slack at both corners (needs `FLOW_HOME`, outside CI) |
| `make gate` | gate-level checks of unit netlists: `gate-sim`, `gate-x` and `gate-dv` (needs `FLOW_HOME` and Icarus, outside CI); after `make synth`, `make gate-top-x` (the whole netlist from X in Icarus), `make gate-top-dv` (the whole netlist through `e2e_4k_cp192`) and `make gate-units-dv` (the small top level with every unit as its own netlist) |

`make venv` makes a virtual environment with the pinned packages in the build folder (`build/venv` by default), and every Python script of the build runs from it, because make puts it first on the path of its recipes. `make test`, `make coverage`, `make mutants` and the gate targets make it first when it is missing or its list is out of date. `.ci/run` adds Debian's `python3.X-venv` where the system Python lacks `ensurepip`, runs `make venv`, and then runs `make lint`, `make elab`, `make test`, `make coverage` and `make mutants`.

## Measured results

Each figure names the target that measured it. Targets of the specification that have not been met are in the known-issues list.

| Figure | Value | Target |
|---|---|---|
| FFT error to signal, full-load OFDM, schedules 0x02B4 and 0x035A | 1.8e-8 (4K), 2.6e-8 (8K) | `make test-fft` |
| FFT rms error per component, schedules 0x02B4 and 0x035A | 2.3 LSB (4K), 1.9 LSB (8K), bound 3.6 and 3.2 LSB | `make test-fft` |
| FFT error to data power at the recommended schedules 0x1AB4 and 0x135A, full-load OFDM with and without a tone 25 dB above data | 3.7e-8 to 5.2e-8 (4K, limit 7e-7), 6.0e-8 (8K, limit 2e-7), no saturation | `make test-fft` |
| Half-band stopband beyond ±108.8 MHz | -66.3 dB | `make test-resampler` |
| Folded white noise at 45 dB in-band SNR | 3.5e-12 of signal | `make test-resampler` |
| Farrow peak error, any frequency across ±96 MHz and any fractional position | -68.9 dBc (target -60 dBc) | `make test-resampler` |
| Farrow error power across ±96 MHz, worst fractional position | -74.3 dBc | `make test-resampler` |
| Resampler output against ideal sampling, step 2.0 and ±10 ppm | -68.9 to -69.9 dBc | `make test-resampler` |
| Scheduler admission wait, worst of the load runs (both channels 4K or 8K at the 192 prefix, and 4K beside 8K at the 192 and 1,024 prefixes) | 8,309 cycles (bound 12,288), no window dropped | `make test-sched` |
| Proofs | 10 of 10 pass | `make formal` |
| Line and branch coverage of the RTL, cover points | 99.0% of lines (5,515 of 5,569), 98.1% of branches (2,377 of 2,424), 20 of 20 cover points hit | `make coverage` |
| Mutants | 30 rows: 27 killed (row 14 by `e2e_4k_cp192` on the small top-level model), rows 1 and 24 proved equivalent by eqy proofs that the run executes (`make prove-mutant-01`, `make prove-mutant-24`), row 28 waived as equivalent | `make mutants` |
| Worst unit slack at 2,441 ps, slow corner, no wires | +703 ps (`jdb_align`) | `make unit-timing` |
| Equalized MER, `e2e_4k_cp192` (45 dB SNR, three echoes, tone 25 dB above data in an exclusion band, +10 ppm) | 44.12 dB against 44.21 dB for the ideal receiver | `make dv-test` |
| Equalized MER, `e2e_4k_cp1024` (35 dB SNR) | 34.11 dB against 34.27 dB | `make dv-test` |
| Equalized MER, `two_channel_load` (both channels 4K, 192 prefix, +10 ppm) | 44.13 and 44.12 dB against 44.26 and 44.25 dB, no sample refused | `make dv-test` |
| Layouts routed with no unrouted net, no router violation and no negative slack at WC and BC, 2,441 ps, present constraints | 53 of the 73 layouts of the plan and the six RAM-less ones with the final RTL's logic: `jdb_chan_ctrl`, `jdb_fft_tagq`, `jdb_out`, `jdb_derotator`, `jdb_half_phase`, `jdb_halfband_rail`, `jdb_align_trust`, `jdb_fft_inbuf_logic`, `jdb_fft_stage0_logic`, `jdb_fft_stage_1_logic`, `jdb_fft_stage_2_logic`, `jdb_fft_stage_3_logic`, `jdb_fft_stage_4`, `jdb_fft_stage_5`, `jdb_fft_stage_6`, `jdb_fft_stage_7`, `jdb_fft_stage_8`, `jdb_fft_stage_9`, `jdb_fft_stage_10`, `jdb_fft_stage_11`, `jdb_fft_stage_12`, `jdb_fft_twiddle_10`, `jdb_fft_twiddle_12`, `jdb_fft_twiddle_13`, `jdb_acq_report`, `jdb_acq_run`, `jdb_acq_run_8k`, `jdb_cordic_vec`, `jdb_cmult_track`, `jdb_reorder_logic`, `jdb_fft_delay_2`, `jdb_fft_sched`, `jdb_window`, `jdb_map_stream`, `jdb_map_phase`, `jdb_map_expand`, `jdb_acq_refine`, `jdb_pilot_lock`, `jdb_cp_track`, `jdb_halfband`, `jdb_resampler`, `jdb_eq`, `jdb_loop`, `jdb_chest`, `jdb_chest_update`, `jdb_chest_smooth`, `jdb_channel`, `jdb_map`, `jdb_eq_derot`, `jdb_align_search`, `jdb_farrow_rail`, `jdb_chest_smooth_taps` and `jdb_chest_smooth_lane` (verification plan, Layout) | `make pnr` |
| Scheduler netlist (synthesized and routed) through its unit test | 9 passed, 0 failed | `make gate-sim` |
| Unit netlists left with every control output known after reset from X | 12 of 12 synthesized and 9 of 9 routed on the RTL before the window alignment; 16 of 16 routed netlists of 11 layouts on e179579, `o_axis_tlast` checked as control; 12 of 13 routed netlists of the release queue (the first of `jdb_map_stream` failed before its bank register gained a reset, and its second passes) | `make gate-x` |
| Whole small-build netlist left with every control output known after reset from X (e179579, 725,011 cells, and 3129996, 792,450 cells) | 9 control outputs known over 33 cycles in both | `make gate-top-x` |
| `e2e_4k_cp192` with eight units as synthesized netlists, and with three as routed netlists, on the RTL before the window alignment | passes, beat digest equal to the RTL build of that commit | `make gate-dv` |
| `e2e_4k_cp192` on the small build with all 20 units as their own synthesized netlists (82b035c, before the fix of design review R47) | passes, 448,320 beats, beat digest equal to the RTL build's | `make gate-units-dv` |
| Channel 0 output with channel 1 idle and disturbed (`isolation_compare`) | beat for beat identical | `make dv-test` |
| First valid symbol, blind search, pattern period 8 (limit 24 symbols) | 19.51 symbols (8K, 1,024 prefix), 21.87 symbols (4K, 192 prefix), at most 22.71 over the CI set | `make dv-test` |
| Reliability mean against the true \|H\|² over noise variance, steady state (`reliability_4k_45db`, `reliability_4k_35db`; 8K cases in `make dv-long`) | -0.03 and +0.10 dB in 4K on this tree, -0.01 and +0.09 dB in 8K (`make dv-long` on 918c251), against the specified -0.9 to +0.6 dB | `make dv-test`, `make dv-long` |
| Top-level blind acquisition set, 24 seeded small cases (both sizes, every prefix, roll-off 0 to the prefix, suffix, three echoes, ±0.5 subcarrier, ±10 ppm, 35 and 45 dB), and 40 more draws on seeds drawn once | 19 of the 24 pass; 5 miss (first-period MER 0.53 to 0.73 dB short at seeds 13, 14, 16 and 22, window 0.0693 sample at seed 17, whose echoes one and three samples behind the direct path pull the fine window). 27 of the 40 new draws pass; 6 miss the first-period MER by 0.55 to 0.69 dB, 5 the window (0.045 to 0.096 sample, echoes within three samples), 2 both. The three CI cases and the three large cases beside a loaded channel pass | `make dv-long`, `make dv-test` |
| Windows acquired beyond the discriminator's pull-in (`acq_set_far_8k`, `acq_set_far_8k_cluster`, `acq_set_far_4k`) | moved onto the backoff of the direct path in one gap from +162.8, +147.5 and +14.0 samples, on it from the first output symbol; `acq_set_far_4k` passes, the two 8K cases' first 8 output symbols are 0.65 and 0.55 dB short of the ideal receiver (known issue) | `make dv-long` |
| Acquisition sweep, 300 seeded cases in CI and 3,000 outside, each without and with the cyclic suffix | CI sweep: 1 miss without the suffix and 5 with it; the 3,000 outside: 21 and 105 misses before the acquisition's early-end rules (`make sweep-acq` on 918c251), and `make sweep-acq SWEEP=300` with the rules 30 misses fewer and none new; no empty search | `make test-frontend`, `make sweep-acq` |
| Equalized MER, `mer_8k` (8K, four exclusion bands, echoes to 950 samples) | 44.10 dB against 44.20 dB | `make dv-long` |
| Equalized MER, `two_channel_load_long` (400 symbols, both channels 4K/192, then 8K/192, +10 ppm) | 44.13 and 44.13 dB (4K), 44.06 and 44.11 dB (8K) against 44.21 and 44.19 dB, no sample refused | `make dv-long` |
| Clock step of 20 ppm in the tracking gear (`rate_step_*`, 4K and 8K, up and down, early, middle and late in a symbol) | all 12 cases meet the rule (timing within 0.02 sample rms from the recovery count, MER within 0.5 dB of the ideal receiver a pattern period later); the least margin is 0.03 dB, in `rate_step_8k_down_late` (known issue) | `make dv-test`, `make dv-long` |
| Timing error at the FFT input, `timing_8k_2000` (8K, 1,024 prefix, 35 dB, 1,992 symbols) | 0.0051 sample rms against 0.02 (mean +0.0028, spread about the mean 0.0043, peak 0.0125) | `make dv-long` on 918c251 |
| Residual timing error seen at the output, `timing_8k_2000` | 0.0049 sample rms, worst common phase 0.0026 rad | `make dv-long` on 918c251 |
| First window after lock, `window_probe_*` (16 cases of size, prefix, roll-off, backoff and echoes) | within 0.014 sample of the backoff, last window within 0.018 sample | `make dv-long` |

The rows measured by `make dv-long` and `make sweep-acq` are of the RTL before the mends of design review R57 to R67, which changed the acquisition's candidate snap, the pass-1 fit's weights, the pilot lock's energy scale, the estimator's restart, skip and hole fill, the equalizer's noise for cells without pilots and the loop's clock-step catch-up, except the clock-step row. On the tree with R57 to R65 `mer_8k` gave the same figures. On the final tree `clock_step_8k` and `clock_step_8k_run` meet the timing of every stretch and miss their symbol floor on the symbols after a step symbol (known issue). The rest of the long set has not run on it.

The timing error at the FFT input is measured by a probe bound into each channel (Verification plan, Timing probe at the FFT input). The residual error at the output is the phase slope across subcarriers against the ideal receiver, so it shows the tracking error that reaches the constellation rather than the window position itself.

### Synthesis

Both builds are synthesized flat by `make synth` with `SYNTH_ARGS = -noabc`, and timed at the slow corner (WC) at 2,441 ps after the floorplan's first step, without wires and with ideal clocks. The flow's default limit of 4,096 bits for an inferred memory holds, so every larger array is a macro behind the RAM wrappers.

| Figure | Small build | Large build |
|---|---|---|
| Standard cells | 760,548 | 1,430,165 |
| Flops | 75,438 | 139,803 |
| `fakeram7_2048x39` macros | 37 | 68 |
| `fakeram7_256x32` macros | 13 | 17 |
| `fakeregfile_128x64` macros | 4 | 8 |
| Macro bits | 3,094,528 | 5,636,096 |
| Standard-cell area | 101,811 µm² | 190,545 µm² |
| Macro area | 129,570 µm² | 236,050 µm² |
| Worst setup slack, slow corner, 2,441 ps | +265.6 ps (`jdb_fft` twiddle product) | +146.2 ps (`jdb_eq_derot` rotator output) |
| Worst slack out of a RAM macro, into one, from a data input, to an output | +1,841, +569, +1,112, +1,044 ps | +1,840, +484, +1,061, +1,044 ps |
| Yosys run time, both builds side by side on a shared 8-core machine | 36 min | 65 min |

Both builds are of the RTL before the changes of this tree to the alignment discriminator (whose replay store adds four `fakeregfile_128x64` macros per channel), the loop, the estimator, the pass-1 fit and the acquisition, and the whole `make synth` took 66 minutes beside other work. On this tree, a small-build run on the RTL before those changes but with the reset TLAST gave 764,621 cells, 75,440 flops, the same 54 macros and +305.1 ps worst setup slack (114 minutes of Yosys on a heavily loaded machine). A small-build run of commit e179579, with the discriminator's replay store but before the path search, the wrapping delay, the acquisition fixes and the reset valid chains, gave 725,011 cells, 70,662 flops, 58 macros (37, 13 and 8 of the three kinds) and +269.5 ps worst setup slack, at the nested window's product in `jdb_align` (69 minutes of Yosys on a loaded machine). The small build of the final RTL (cdbba2c, whose later changes are names, comments and assertions) gave 790,145 cells, 77,980 flops, the same 58 macros, 105,517 µm² of standard cells and +237.8 ps worst setup slack, at the rotator output of `jdb_align` (72 minutes of Yosys on a loaded machine). A small-build run of 3129996, the tree before the reading of the RTL for release (whose logic changes are the fixes of design review rows R45 and R46 and resets on a few counters), gave 792,450 cells, 77,980 flops, the same 58 macros, 105,736 µm² of standard cells and +273.0 ps worst setup slack, again at the rotator output of `jdb_align` (157 minutes of Yosys on a heavily loaded machine). The large build of that run was stopped after 2.5 hours, still in ABC at 8.6 GB, to leave the memory to the layouts. A small-build run of 82b035c (the release reading's RTL with the reset of the map's bank register, before the fix of design review R47 in `jdb_fft_sched` and `jdb_reorder`) gave 791,325 cells, 77,981 flops, the same 58 macros and 105,633 µm² of standard cells after 203 minutes of Yosys at 4.0 GB on a loaded machine. Its floorplan timing had not finished when these figures were written. So neither build has been synthesized on the final RTL, and the table above is of the earlier RTL. `syn/timing_report.tcl` writes the ten worst endpoints, the worst path of each kind above and the reset fan-out to `timing_floorplan.txt` in the flow's report folder. No path fails, and no timing exception is set. The reset inputs drive a few pins each after synthesis (`i_rst_n` 3 in the large build), and their trees are left to placement.

The small build has 55% of the large build's macro bits, not half, because the FFT and its delay lines are shared. Per unit, `make unit-timing` synthesizes each module alone with the RAM wrappers cut out, so its cells include neither macros nor the buffering of the whole design. All rows are of the final RTL:

| Unit | Cells | Flops | Area (µm²) | Slack (ps) |
|---|---|---|---|---|
| `jdb_halfband` | 51,949 | 7,426 | 7,890 | +1,357 |
| `jdb_resampler` | 49,313 | 4,036 | 6,753 | +1,190 |
| `jdb_derotator` | 15,038 | 870 | 1,915 | +948 |
| `jdb_acq` | 75,171 | 6,618 | 9,830 | +994 |
| `jdb_window` | 1,360 | 220 | 194 | +1,772 |
| `jdb_fft_inbuf` | 3,502 | 725 | 525 | +1,698 |
| `jdb_fft_sched` | 686 | 115 | 98 | +2,069 |
| `jdb_fft` | 90,163 | 10,401 | 12,860 | +1,144 |
| `jdb_reorder` | 1,555 | 478 | 275 | +1,845 |
| `jdb_map` | 42,999 | 4,928 | 5,477 | +959 |
| `jdb_cp_track` | 55,697 | 3,841 | 7,176 | +985 |
| `jdb_pilot_lock` | 20,785 | 2,205 | 2,781 | +1,298 |
| `jdb_loop` | 35,307 | 4,012 | 4,718 | +1,159 |
| `jdb_eq_derot` | 20,296 | 1,461 | 2,692 | +988 |
| `jdb_chest` | 145,664 | 14,860 | 20,289 | +907 |
| `jdb_align` | 73,960 | 4,519 | 9,462 | +703 |
| `jdb_eq` | 28,283 | 2,308 | 3,760 | +1,188 |
| `jdb_out` | 1,700 | 394 | 263 | +1,865 |
| `jdb_chan_ctrl` | 532 | 70 | 72 | +1,782 |
| `jdb_regs` | 9,947 | 1,842 | 1,499 | +1,576 |

### Place and route

`make pnr` places and routes the design one layout at a time through the stock OpenROAD flow scripts, from the one configuration `syn/config.mk` and the one constraint file `syn/constraint.sdc`, and stops after detailed route. It times every routed layout at the WC and BC corners after OpenRCX extraction and fails on any unrouted net, router violation, negative slack or unreadable report. The layout plan in `syn/pnr_plan.mk` puts every cell of the design in one of 73 layouts (the deep RAM wrappers of the input buffer, the symbol banks and the first four FFT stages each alone with its macros among them), and `PNR_UNITS` can pick a few of them. A unit below about 40,000 cells in `make unit-timing` is laid out whole. A larger one is laid out by parts: each listed submodule alone, with the parameters of its instance, and the unit's own logic as a shell in which those submodules are cut out to ports (`syn/unit_hier.sh` gives the cells of each module with the hierarchy kept). `make gate` runs the gate-level checks on unit netlists. The per-layout figures, the settings in which the layout differs from a plain run of the flow, the queue of layouts not yet run and the earlier runs are in the verification plan (Layout, Gate-level checks).

| Unit | Cells | Layout | Result |
|---|---|---|---|
| `jdb_chan_ctrl` | 532 | whole | routed on the final RTL, pass |
| `jdb_halfband` | 51,949 | by parts: `jdb_halfband_rail` (26,226, one layout for the I and Q instances) and the shell (52) | `jdb_halfband_rail` and the shell routed on the final RTL, pass (the shell at its third run, after its valid moved into the rails) |
| `jdb_resampler` | 49,313 | by parts: `jdb_half_phase` (7,684), `jdb_farrow_rail` (20,404, one layout for both rails) and the shell (1,253) | `jdb_half_phase` (second run, logic unchanged since) and the shell routed, pass; `jdb_farrow_rail` routed on the final RTL, pass |
| `jdb_derotator` | 15,038 | whole | routed, pass |
| `jdb_acq` | 75,171 | by parts: `jdb_acq_corr` (19,697), `jdb_acq_metric` (16,258), `jdb_acq_refine` (14,804), `jdb_acq_report` with its CORDIC and reciprocal (about 23,200), `jdb_acq_run` with `LAG` 4,096 and 8,192 (2,611 and 2,675), and the shell (1,010), part counts of the RTL before the suffix correction was rebuilt | `jdb_acq_report`, `jdb_acq_refine` and both `jdb_acq_run` layouts routed on the final RTL, pass (`jdb_acq_run` with a 100 ps hold margin); `jdb_acq_corr`, `jdb_acq_metric` and the shell queued |
| `jdb_window` | 1,360 | whole | routed on the final RTL, pass |
| `jdb_fft_inbuf` | 3,502 | whole | without its RAM wrappers (`jdb_fft_inbuf_logic`) routed, pass; its RAM wrapper alone with its macros (`jdb_ram_sp_inbuf`) queued; with its macros not routed, router memory (known issue) |
| `jdb_fft_sched` | 686 | whole | routed on the final RTL, pass |
| `jdb_fft` | 90,163 | by parts: `jdb_fft_stage0`, `jdb_fft_stage` with `STAGE` 1 to 12 (1,144 to 1,308 each, with delay lines of 39 to 2,496), `jdb_fft_twiddle` with `LOG2_SIZE` 13, 12, 10, 8, 6 and 4 (9,819 to 15,023), `jdb_fft_tagq` (1,078), and the shell (414) | `jdb_fft_stage0` to `jdb_fft_stage_3` without their delay lines, `jdb_fft_stage_4` to `jdb_fft_stage_12`, `jdb_fft_twiddle_10`, `jdb_fft_twiddle_12` and `jdb_fft_twiddle_13`, `jdb_fft_tagq` and the delay line of stage 2 alone with its macros (`jdb_fft_delay_2`) routed, pass; the rest queued |
| `jdb_reorder` | 1,555 | whole | without its RAM wrapper (`jdb_reorder_logic`) routed on the final RTL, pass; the bank's RAM wrapper alone with its macros (`jdb_ram_sp_bank`) queued; the whole unit with its macros not routed, router memory (known issue) |
| `jdb_map` | 42,999 | by parts: `jdb_map_stream` (1,578), `jdb_map_phase` (1,582), `jdb_map_expand` (1,027) and the shell (40,733) | `jdb_map_stream`, `jdb_map_phase`, `jdb_map_expand` and the shell routed on the final RTL, pass |
| `jdb_cp_track` | 55,697 | by parts: `jdb_cmult` with `OUT_W` 32 and `SHIFT` 4 (10,956), `jdb_cordic_vec` (about 15,700), `jdb_track_solve` with its multiplier and reciprocal (about 15,300), and the shell (21,903) | `jdb_cordic_vec`, `jdb_cmult` and the shell with the level walk of its weights routed, pass; `jdb_track_solve` queued |
| `jdb_pilot_lock` | 20,785 | whole | routed on the final RTL with its two register-file macros, pass |
| `jdb_loop` | 35,307 | whole, with `APPLY_4K` 3, `APPLY_8K` 2, `ALIGN_4K` 4 and `ALIGN_8K` 2, its three submodules (`jdb_loop_align`, `jdb_loop_land`, `jdb_loop_pull`) inside | routed on the final RTL, pass |
| `jdb_eq_derot` | 20,296 | whole | routed on the final RTL, pass |
| `jdb_chest` | 145,664 | by parts: `jdb_chest_update` (22,859), `jdb_chest_coef` (13,637), the smoothing as `jdb_chest_smooth_taps` (18,646, one layout for its four instances), `jdb_chest_smooth_lane` (5,928, one layout for both lanes) and its shell (8,756, and 4,554 in its reciprocal), and the shell (about 21,400 with its FIFOs, reciprocal and logarithms); the flat count is of the RTL before the smoothing was split | the smoothing's shell and the shell routed on the final RTL, pass (the shell at its second run, after its restart window moved to registered inputs); `jdb_chest_update`, `jdb_chest_smooth_taps` and `jdb_chest_smooth_lane` routed on the final RTL, pass; `jdb_chest_coef` queued |
| `jdb_align` | 73,960 | by parts: `jdb_cordic_rot` with `WIDTH` 19 (about 18,100), `jdb_align_solve` with its reciprocal (about 16,200), `jdb_align_term` with `SQUARE` 0 and 1 (13,071 and 14,400), `jdb_align_trust` (4,642), `jdb_align_search` (65,401 in its layout) and the shell (15,430) | `jdb_align_trust` routed, pass; `jdb_align_search` routed on the final RTL, pass; `jdb_align_solve` and both window engines stopped by the memory guard in detailed route; the rest queued |
| `jdb_eq` | 28,283 | whole | routed on the final RTL, pass |
| `jdb_out` | 1,700 | whole | routed on this tree, pass |
| `jdb_regs` | 9,947 | whole, with `jdb_regs_chan` | missed hold by 2.3 ps at BC with the 20 ps margin; at 40 ps stopped by the memory guard after 98 minutes; queued |
| `jdb_channel` | 570 of its own | the shell of its units, with a buffer on each of the 7,416 net bits between two of them | routed on the final RTL, pass |
| `jdb_rx_top` | none of its own | only wiring, in no layout | - |

The cells are those of `make unit-timing`, and the parts those of `syn/unit_hier.sh`, whose counts add up to more than the flat count because no optimization crosses a module boundary.

## Known issues

The known-issues list is kept in the verification plan, under Known issues.
