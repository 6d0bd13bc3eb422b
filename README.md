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
 map (two table banks, pilot LFSRs) feeds window, FFT tag, pass 1, pilot lock and pass 2
 registers (AXI4-Lite): live settings, shadow tables, commits, status, counters, interrupts
```

## Features

- 4K and 8K FFT modes at 204.8 Msps, cyclic prefixes of 192 to 1,024 samples, found blindly.
- Half-band prefilter and an 8-tap cubic Farrow resampler with a 32-bit phase accumulator, so all clock drift is absorbed before the FFT and the window never moves after lock.
- One shared radix-2^2 SDF FFT (18-bit datapath, per-stage scaling) time-shared between the channels.
- Continuous-pilot tracking of common phase and delay, second-order carrier and timing loops with two gears.
- Channel estimation from scattered and continuous pilots with a per-subcarrier store, time averaging, aging and smoothing that stops at exclusion edges.
- One-tap equalizer with a Newton-Raphson reciprocal and an 8-bit reliability per subcarrier.
- Double-buffered tables committed at a symbol number, per-channel reset, counters and interrupts.
- Two builds from one source list: large (`NUM_CHANNELS=2`) and small (`NUM_CHANNELS=1`).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the design, file lists `jdb_common.f` and `jdb_rx.f` |
| `sw/` | `jdb_regs.h`, the register header |
| `dv/` | the C++ Verilator testbench, models and top-level tests; `dv/unit/` holds the unit testbenches |
| `doc/` | specification (`interface.rst`), design description and unit pages, design review, verification plan |
| `syn/` | OpenROAD flow configuration, constraints and the Yosys elaboration script |
| `scripts/` | generators of the constant tables, the test runner and the mutant script |

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, g++ and Python 3 with NumPy and SciPy (pinned in `scripts/requirements.txt`).

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys elaboration of both builds, failing on latches, loops and bad nets |
| `make test` | unit tests, proofs and the top-level CI set, closing with `N passed, N failed` |
| `make formal` | SymbiYosys proofs of the FIFO and the FFT scheduler |
| `make mutants` | deliberate one-line faults run against the unit tests, see `dv/mutants/` |
| `make dv-long` | the long top-level runs (2,000-symbol timing, clock step, 8K MER) |
| `make unit-timing` | a slow-corner timing spot check of each unit, without wires (needs `FLOW_HOME`) |
| `make synth` | synthesis and floorplan timing through the OpenROAD flow (needs `FLOW_HOME`) |

`.ci/run` installs the Python packages and runs `make lint`, `make elab`, `make test` and `make mutants`.

## Measured results

Each figure names the target that measured it. Targets of the specification that have not been met are in the known-issues list.

| Figure | Value | Target |
|---|---|---|
| FFT error to signal, full-load OFDM, recommended schedules | 1.8e-8 (4K), 2.6e-8 (8K) | `make test-fft` |
| FFT rms error per component | 2.3 LSB (4K), 1.9 LSB (8K), bound 3.6 and 3.2 LSB | `make test-fft` |
| Half-band stopband beyond ±108.8 MHz | -66.3 dB | `make test-resampler` |
| Folded white noise at 45 dB in-band SNR | 3.5e-12 of signal | `make test-resampler` |
| Farrow error power across ±96 MHz, worst fractional position | -65.7 dBc | `make test-resampler` |
| Farrow peak error, any frequency and position | -53.6 dBc | `make test-resampler` |
| Resampler output against ideal sampling, step 2.0 and ±10 ppm | -64.9 to -67.8 dBc | `make test-resampler` |
| Scheduler admission wait, worst of the load runs | 12,024 cycles (bound 12,288) | `make test-sched` |
| Scheduler and FIFO proofs | 4 of 4 pass | `make formal` |
| Worst unit slack at 2,441 ps, slow corner, no wires | +926 ps (`jdb_cp_track`) | `make unit-timing` |
| Equalized MER, `e2e_4k_cp192` (45 dB SNR, three echoes, interferer in an exclusion band, +10 ppm) | 44.03 dB against 44.21 dB for the ideal receiver | `make dv-test` |
| Equalized MER, `e2e_4k_cp1024` (35 dB SNR) | 34.04 dB against 34.27 dB | `make dv-test` |
| Equalized MER, `two_channel_load` (both channels 4K, 192 prefix, +10 ppm) | 43.84 and 43.96 dB against 44.25 and 44.26 dB, no sample refused | `make dv-test` |
| Residual timing error seen at the output, `e2e_4k_cp192` | 0.0002 sample rms | `make dv-test` |
| First output symbol, `e2e_4k_cp192` | 17.6 symbols (limit 24) | `make dv-test` |
| RMS timing error, 2,000 symbols at 8K with the 1,024 prefix, 35 dB SNR (`timing_8k_2000`) | 0.0049 sample, worst common phase 0.0028 rad | `make dv-long` |

The residual timing error is measured at the output, as the phase slope across subcarriers against the ideal receiver, so it shows the tracking error that reaches the constellation rather than the window position itself. The full design has not yet been through `make synth` or `make pnr`; see the known issues.

## Known issues

The known-issues list is kept in the verification plan (`doc/verification.rst`).
