Verification plan

The block is verified at three levels. Units with arithmetic or rules of their own have a testbench each, checked against Python (NumPy and SciPy) or a C++ model written from their own description. The FIFO, the FFT scheduler, the FFT tag queue, the symbol banks, the map's commit and the output register have SymbiYosys proofs. The whole block runs in a C++ Verilator testbench in which a transmitter and channel model make the stimulus and one transaction-level model of the interface specification predicts every output symbol. Expected values never come from the design. Every test runs with assertions on and from random initial state (``+verilator+rand+reset+2``), and every top-level test has a cycle watchdog.

``make test`` runs the unit tests, the proofs and the top-level CI set, and closes with ``N passed, N failed``. Each line of the known-failures list (``dv/known_failures.txt``) gives a test, the checks it misses and the reason, for example ``first_symbols_after_correction first_mer MER 43.68 dB ...``. A test ends each miss in its failure line with the name of its check in brackets (``[first_mer]``) and joins several misses with a semicolon. A listed test is reported as ``XFAIL`` and does not fail the run only if every miss names a check listed for it and the model exited as after a failed test. Any other check, a miss without a name, a crash, an assertion or a time-out is a ``FAIL``, and a listed test that passes is reported as ``XPASS`` and counts as passed. A unit target with listed cases passes only if it printed all of its closing count lines, they count exactly the failures it printed, and its exit code agrees with them. Each of these rules was shown to fail once by hand: a list naming another check, a model that crashed, asserted or timed out, a log cut short after a listed case, and a count line that disagreed with the failures printed.

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Target
     - Unit
     - Reference
     - What is checked
   * - ``test-common``
     - complex multiplier, CORDICs, reciprocal, RAM wrappers, both derotators
     - double-precision C++
     - stated error bounds on random vectors, NCO generation count, pass-2 derotation angle, RAM read-during-write (a random word from the register-file macro models on a same-address read and write, exempted by ``i_drop``) and macro tiling
   * - ``test-resampler``
     - half-band filter and Farrow resampler
     - SciPy and a double-precision fractional-delay model
     - committed tables reproduce from their scripts, stopband and passband, Farrow error across ±96 MHz, output at the exact sampling instants at step 2.0 and ±10 ppm with gaps and phase steps
   * - ``test-fft``
     - shared FFT
     - numpy.fft
     - 4K and 8K frames back to back with bubbles, per-frame RMS and peak error bounds, bin order, latency, tags, cut and discard
   * - ``test-frontend``
     - acquisition
     - stimulus truth
     - mode and prefix found, boundary and carrier offset within bounds, for both sizes and several prefixes and roll-offs, and candidate lists with repeats, zeros between entries and descending order
   * - ``test-acq-run``
     - blind run detector, both lags
     - model of the run rule in the testbench
     - first hit (its run, latency and prefix) and the number of runs, for a weak run ahead of a peak, a peak's ragged tail, peaks split into a weak and a firm fragment, weak runs every N/8 samples, a weak run cut by the fill with a tail fragment, a count wrap, and 200 random timings per lag with weak bursts and tail fragments inside the hold
   * - ``test-sched``
     - input buffer and scheduler
     - behavioural model of the FFT block counter and bank reservation
     - every frame once, whole and in order at worst load, admission bound, underrun, channel reset mid-frame, bank starvation, with the proof properties as SVA
   * - ``test-control``
     - map, registers, channel control
     - C++ model of the table and commit rules
     - reset values, access errors, read-back, reference expansion, random commit, cancel and shadow-write sequences, pass-2 class stream, a return to SEARCH during pass 2 (23 cases over loss of lock, ``ENABLE`` = 0 and a mode-changing commit), a one-cycle global reset that meets a running channel
   * - ``test-tracking``
     - pass-1 fit and symbol banks
     - double-precision weighted least squares
     - fitted phase and delay within the fixed-point bound of each symbol, solve cycle count against a schedule model, excluded and missing pilots, saturated weights, CP list entries out of order (skipped as the type stream skips them), resets of one to eight cycles over random flop values (12 seeds in each mode), the last four symbols of every run at 1/8 to 1/128 of the level, bank reservation, frame filtering, pass order
   * - ``test-lock``, ``test-loop``
     - pilot lock and loops
     - C++ model of the lock rules and a closed-loop plant
     - one correction per NCO generation, interferer rejection, scattered-pilot phase, loss of lock, whole locks at bins of 2 to 64 LSB rms, loop convergence through a clock-offset reversal, the rate restart symbol through a 20 ppm clock step and its absence in steady tracking
   * - ``test-chest``, ``test-eq``
     - estimator and equalizer
     - C++ model of the estimator rules, double-precision equalizer
     - segments, short segments, holes, aging across a symbol-number wrap, sweep from random RAM, a restart held past the age limit, the skip over a clock-step catch-up (entries kept, aged out and holding one pilot), reliability and the running noise mean of cells without a noise average (band-start exclusions, PLC of 8 and 16, a PLC above an exclusion, scattered holes)
   * - ``test-align``
     - fine-timing discriminator
     - double-precision model of the window sums, residuals and stage rules
     - offsets across ±60 (8K) and ±30 (4K) samples, 35 and 45 dB, the link's echoes, exclusions, missing and filling store, restart

Proofs
------

``make formal`` runs the SymbiYosys jobs listed in the Formal proofs page: order, loss and duplication in the FIFO, admission, framing and progress in the FFT scheduler, order and marks in the FFT tag queue, bank ownership in the symbol banks, commit and table locking in the map, and the stream register's hold through a channel reset. Each property is also written as concurrent SVA in its module and runs in every simulation.

Top-level tests
---------------

The CI set and the long set are listed with what each checks in the testbench's README (``dv/README.md``). The CI set runs a few hundred symbols per test with small invented pilot periods, most on the small build and the two-channel tests on the large build. The long set (``make dv-long``) holds the 2,000-symbol timing run, the clock-step run, the 8K MER run and the acquisition set, and is not part of CI.

``make dv-long`` ran on 918c251, whose RTL logic is the release reading's with the reset of the map's bank register, before the two worst-case acquisition tests were added and before the fix of R47. Of its 79 tests, 62 passed and 15 failed as listed in the known issues, with the same verdicts as before the reading. ``timing_8k_2000`` reached TRACK but gave no verdict within the runner's hour on the loaded machine, which counts as a failure of that run, so the runner now allows four hours for a long test. Run again alone, it passed in 4,429 s with the figures given in the README (0.0051 sample rms at the FFT input, peak 0.0125). ``two_channel_load_long`` was stopped with the run when the fix of R47 was merged, and passed on the fixed RTL in 1,192 s, with both ``acq_worst_*`` tests. The long set has not been run whole on the fixed RTL. For one channel the fix changes only when a 4K bank is counted free, and the small build's ``e2e_4k_cp192`` gives the same beat digest with it.

Timing probe at the FFT input
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The specification's timing target is about where the FFT window is cut, so we measure it there rather than at the output. Both Verilator builds bind a probe module (``jdb_timing_probe``) into every channel. It reads named internal signals only and adds no port or logic to the design.

For every resampler output the probe records the input position it interpolated. This is the resampler's pair count at the issue, less its ``lag`` and the six pairs up to the newest one a window can need, plus its fraction ``frac_cur_r``, the Farrow centre of 3 and the half-band's fixed delay of 59 inputs. Resampler output k is the k-th issue and the k-th derotator output after the channel reset. When a window opens with input-buffer room (``win_open``), the probe looks up the position of the window's first sample and passes the channel, the symbol number and the position (input samples since the channel reset, 30 fraction bits) to the testbench through DPI-C.

With each window the probe also passes the window's epoch (the ``i_epoch`` port of ``jdb_window``) and whether it is the first window since the channel reset. A schedule is replaced only after a return to SEARCH, which steps the epoch, or after a channel reset, so the testbench takes the first window of a new epoch or after a reset as the window where the acquisition put the schedule, and every later window of that epoch as moved by the alignment, however far. Symbol numbers must increase within a schedule, and once the channel is locked the last window's epoch must equal ``EPOCH`` in the ``STATE`` the test last polled. The earlier rule, a break in the window spacing of more than 64 + L/8 input samples, took a move of a whole prefix gap, a dropped window or a relock on the old grid for the wrong schedule.

The testbench pairs each checked output symbol with its window by symbol number, and with its sent symbol as the output checker does. Input sample m is channel-model sample m, which holds only while no sample has been refused, so the measurement fails otherwise. The error is the channel-model time of the window's first sample less the ideal start (the sent symbol's start plus its prefix, less the programmed backoff), in 204.8 Msps samples and positive when late. It is taken over the symbols from one scattered-pilot period after the first output, and its RMS is checked against the 0.02-sample limit. The output-slope figure stays as a second measure.

.. list-table:: Timing at the FFT input in 204.8 Msps samples (``make dv-long``)
   :header-rows: 1

   * - Test
     - RMS
     - Mean
     - RMS about the mean
     - Peak
     - Output slope, RMS
   * - ``timing_8k_2000``
     - 0.0051
     - +0.0028
     - 0.0043
     - 0.0125
     - 0.0049
   * - ``mer_8k`` (45 dB, echoes to 950 samples, reported only)
     - 0.0009
     - -0.0007
     - 0.0006
     - 0.0020
     - 0.0002

Before the window alignment (Tracking page, Window alignment) ``timing_8k_2000`` read 14.2198 rms with a mean of +14.2198, a spread of 0.0060 and a peak of 14.2895, so the target was missed on the mean alone, and ``mer_8k`` read 23.8250 rms with a mean of -23.8250, a spread of 0.0151 and a peak of 23.8399. The alignment moves the windows onto the backoff during fill, and what is left is the tracking error proper. The clock-step tests check the specification's rule for a clock step (Interface specification, Input samples) and report the probe for each stretch between the steps and for the whole run.

The ``window_probe_*`` tests of the long set measure the first checked window over sizes, roll-offs and backoffs, and print the last one and ``WINDOW_ALIGN`` too. With a roll-off of zero the acquisition puts the window at the backoff less its boundary lead, within about 2 samples, which shows that the probe's own reference (the half-band and Farrow delays, the window schedule) is right. The acquisition now corrects the late boundary that the transmitter's cyclic suffix caused (Acquisition page), and the window alignment takes out the lead and the rest during fill, so in all 16 cases on the final RTL the first checked window lies within 0.011 sample of the backoff (-0.098 sample in the 8K case with the 1,024 prefix and no roll-off, whose lead is 65 samples) and the last within 0.014 sample.

``clock_reversal_4k`` in the CI set steps the clock offset of a tracking 4K link with the 192 prefix from +10 to -10 ppm and back, each step instant. The acquisition offset sits under every window alike, so the test measures the window against its own place before the steps (its mean over 32 symbols from the 100th output symbol). Over symbols 100 to 199 after each step, which is the stretch that ``loop_clock_reversal`` in ``test-loop`` checks, the rms of the window start about that place must stay below 0.02 sample. ``RESAMPLER_STEP`` must be within 0.5 ppm of the step that the channel's clock needs (the bound of the loop's pull-in tests) and beyond the 5 ppm marks of the cover point, and the MER of the stretch within 0.5 dB of the ideal receiver. Lock must hold with no new acquisition or epoch, and no symbol may be missing or dropped.

.. list-table:: Clock offset reversal, 4K with the 192 prefix (``make dv-test``)
   :header-rows: 1

   * - Stretch
     - Output symbols
     - Step offset, read and needed (ppm)
     - Window moved (samples)
     - RMS about its place (samples)
     - MER, ideal (dB)
   * - before the steps
     - 100 to 131
     - -10.013, -10.000
     - 0
     - 0.0007
     - 44.13, 44.21
   * - after the step to -10 ppm
     - 232 to 331
     - +10.018, +10.000
     - -0.0027
     - 0.0162
     - 44.09, 44.20
   * - after the step back to +10 ppm
     - 432 to 531
     - -10.028, -10.000
     - +0.0002
     - 0.0161
     - 44.09, 44.21

The step offset has the opposite sign to the clock offset, because it counts input samples per output sample. The absolute mean of the window is +23.17 samples throughout, which is the acquisition offset of Known issues. The worst symbol reaches 26.05 dB against the checker's 20 dB floor, at output symbol 334 just after the step back. An earlier version of the test measured symbols 100 to 131 after each step and read 0.0239 and 0.0243 sample, with the step offset still 0.3 ppm short, so the loop takes more than 100 symbols to settle from a 20 ppm step with the tracking gains that the testbench programs.

The ``rate_step`` tests step the crystal of a tracking link by 20 ppm once, five output symbols into the tracking gear, at 4K with the 192 prefix or 8K with the 1,024 prefix, pattern spacing and period 4, 45 dB and three echoes. They check the whole clock-step rule of the Interface specification (Input samples): lock held, no symbol dropped or missing, the 20 dB floor on every output symbol outside the recovery, the window at the FFT input within 0.02 sample rms from the recovery count to the end (13 symbols, the probe above), and the MER within 0.5 dB of the ideal receiver over the pattern period one period after the recovery count and from there to the end. The step falls in the first cycle whose next input sample lies in the chosen part of a sent symbol, which is in practice 0.50 of it, 0.05 in the early cases and 0.85 in the late ones. At 8K the early point lies in the prefix, so the step symbol's window runs at the new rate throughout. The symbols of the recovery are held to the checker's 15 dB, because at 8K the windows that run at the old rate read 18.8 to 19.0 dB for any receiver that has not yet corrected its rate (known issues). The figures below are of one run each on the small build of the final tree, with ``+verilator+rand+reset+2``. ``rate_step_8k_down_late`` passes with the least margin, 0.03 dB of MER. Each 4K test takes about 20 s of CPU and each 8K test about 45 s.

.. list-table:: Clock steps of 20 ppm in the tracking gear (MER as the design's and the ideal receiver's, dB)
   :header-rows: 1

   * - Test
     - Set
     - Step at
     - Timing from the recovery count, rms
     - MER of the measured period
     - MER to the end
     - Result
   * - ``rate_step_4k_up``
     - CI
     - 0.50
     - 0.0040
     - 44.05, 44.22
     - 44.10, 44.24
     - pass
   * - ``rate_step_4k_down``
     - CI
     - 0.50
     - 0.0014
     - 44.07, 44.25
     - 44.14, 44.28
     - pass
   * - ``rate_step_8k_up``
     - CI
     - 0.50
     - 0.0054
     - 43.95, 44.19
     - 43.99, 44.19
     - pass
   * - ``rate_step_8k_down``
     - CI
     - 0.50
     - 0.0031
     - 44.07, 44.26
     - 44.04, 44.21
     - pass
   * - ``rate_step_4k_up_early``
     - CI
     - 0.05
     - 0.0047
     - 43.99, 44.16
     - 43.99, 44.13
     - pass
   * - ``rate_step_8k_down_late``
     - CI
     - 0.85
     - 0.0147
     - 43.80, 44.27
     - 43.83, 44.24
     - pass
   * - ``rate_step_4k_down_early``
     - long
     - 0.05
     - 0.0041
     - 44.04, 44.17
     - 44.13, 44.25
     - pass
   * - ``rate_step_4k_up_late``
     - long
     - 0.85
     - 0.0034
     - 44.11, 44.30
     - 44.16, 44.31
     - pass
   * - ``rate_step_4k_down_late``
     - long
     - 0.85
     - 0.0037
     - 44.07, 44.24
     - 44.07, 44.22
     - pass
   * - ``rate_step_8k_up_early``
     - long
     - 0.05
     - 0.0071
     - 43.99, 44.26
     - 43.98, 44.21
     - pass
   * - ``rate_step_8k_down_early``
     - long
     - 0.05
     - 0.0017
     - 44.01, 44.23
     - 44.04, 44.23
     - pass
   * - ``rate_step_8k_up_late``
     - long
     - 0.85
     - 0.0034
     - 43.96, 44.19
     - 44.00, 44.19
     - pass
   * - ``clock_step_8k_single_pilot``
     - CI
     - 0.10
     - 0.0010
     - 44.30, 44.56
     - 44.34, 44.56
     - pass

``clock_step_8k_single_pilot`` runs the same checks on a link of its own (8K, the 1,024 prefix, shift 1, ``EST_AGE_LIMIT`` 12, three paths at 33, 97 and 466 samples, carrier offset +0.148), with the crystal stepped from +10 to -10 ppm early in the fourth sent symbol after the first output. There the catch-up's skipped passes meet store entries that hold one pilot since their restart and no noise average, which the estimator must keep as they are. Of the 100 step times from four to eight output symbols after the first, in parts of 0.05 of a symbol, only those before 0.25 of this symbol lead to such a meeting with our noise draws. The test takes about 24 s of CPU.

Acquisition set
~~~~~~~~~~~~~~~

The acquisition set runs blind searches at the top level over cases drawn from a seed, so that the acquisition, the fill and the window alignment are checked together on the real transmitter. Each case draws from its own generator, so a seed gives the same case under any test name:

.. list-table:: What a case draws
   :header-rows: 1

   * - Quantity
     - Draw
   * - FFT size
     - 4K or 8K, equally likely
   * - Prefix
     - one of the five reset candidates (192, 256, 512, 768 and 1,024 samples)
   * - Roll-off
     - zero in one case of eight, equal to the prefix in one of eight, otherwise uniform between
   * - Backoff
     - uniform from 0 to 64 samples or half the clean prefix, whichever is less
   * - Echoes
     - three, at -12, -18 and -24 dB with random phases, each delayed uniformly by 1 to L - rolloff - backoff samples (at least 3)
   * - Carrier and clock offset
     - uniform over ±0.5 subcarrier and ±10 ppm
   * - SNR
     - 35 or 45 dB

The transmitter sends every symbol with its raised-cosine roll-off and the tapered cyclic suffix of the Acquisition page (Suffix results), as it already did for every top-level test. The scattered-pilot pattern and the start phase are random as on every link, there is no interferer, and the firmware settings are those of the other links with blind search on and the acquisition registers at their reset values. A case runs until two scattered-pilot periods of output symbols have been checked, every one against the reference model, and then checks:

.. list-table:: Checks of a case
   :header-rows: 1

   * - Check
     - Limit
   * - ``ACQ_RESULT``
     - the drawn mode and prefix, and no ``MODE_MISMATCH`` counted
   * - First output beat after the first input sample
     - one scattered-pilot period plus 16 symbols (24 symbols with the invented tables)
   * - MER over the first pattern period of output (symbols 0 to 7)
     - within 0.5 dB of the ideal receiver on the same data cells
   * - Window start at the FFT input over the second pattern period (symbols 8 to 15)
     - below 0.02 sample rms from the sent symbol's start plus its prefix less the backoff

The window limit is the specification's timing target, an rms timing error below 0.02 sample at the FFT input, measured by the timing probe as described above and from the same point, one pattern period after the first output. Over eight symbols the figure is mostly the mean offset that the window alignment leaves. Each case prints the draw and every figure on one ``NOTE`` line, and a case that misses names every check it missed.

The large build runs the same case on channel 0 after channel 1 has locked and is streaming 8K at the 192 prefix. Both channels at the 192 prefix in 8K is the heaviest load of the FFT, so the case acquires next to the worst load that its own draw allows. Channel 1 must drop no symbol, skip no symbol number, keep its lock and keep its MER within 0.5 dB of the ideal receiver.

.. list-table:: Tests of the acquisition set
   :header-rows: 1

   * - Tests
     - Build
     - Set
     - Seeds
   * - ``acq_set_1`` to ``acq_set_24``
     - small
     - long
     - 1 to 24
   * - ``acq_set_load_1001`` to ``acq_set_load_1003``
     - large
     - long
     - 1,001 to 1,003
   * - ``acq_set_seed_N``, ``acq_set_load_seed_N``
     - small, large
     - long
     - every seed that has missed, replayed under its own name
   * - ``acq_set_ci_4k``, ``acq_set_ci_8k``
     - small
     - CI
     - 9,001 and 9,002 with the FFT size pinned to 4K and 8K
   * - ``acq_set_ci_load``
     - large
     - CI
     - 9,003 with the FFT size pinned to 4K, beside channel 1 in 4K at the 192 prefix
   * - ``acq_set_far_8k``, ``acq_set_far_8k_cluster``, ``acq_set_far_4k``
     - small
     - long
     - directed, an acquisition beyond the pull-in (`Acquisition beyond the pull-in`_)
   * - ``acq_set_ci_far_4k``
     - small
     - CI
     - the case of ``acq_set_far_4k``
   * - ``acq_set_equal_echo``
     - small
     - long
     - directed, an echo as strong as the direct path
   * - ``acq_set_metric_burst``
     - small
     - CI
     - directed, channel 0 alone at a start phase where a weak metric burst falls shortly before a true prefix peak
   * - ``acq_set_slow_seed_N``, ``acq_set_slow_sfx_seed_N``
     - small
     - long
     - the ten slowest searches of the acquisition sweep (`Slowest acquisition seeds`_)

``make dv-long`` runs the set with the rest of the long set. After ``make dv-build``, ``python3 scripts/run_dv.py --set long --only 'acq_set_*'`` runs it alone (``--only`` takes shell patterns). With ``--jobs 2`` the 24 small cases took 29 minutes on the loaded 8-core machine, 78 to 210 s each, about twice as long in 8K as in 4K.

The set was run again on the final RTL of this tree, with the path search, the wrapping delay and the acquisition's prefix check:

.. list-table:: Acquisition set on the final RTL (``make dv-long``, ``make dv-test`` for the CI cases)
   :header-rows: 1

   * - Tests
     - Cases
     - Missed
     - First output (symbols)
     - MER less the ideal receiver's (dB)
     - Window, symbols 8 to 15 (sample rms)
   * - ``acq_set_1`` to ``acq_set_24``
     - 24
     - 5 (seeds 13, 14, 16, 17 and 22)
     - 19.59 to 23.65
     - -0.75 to -0.17
     - 0.0001 to 0.0825
   * - ``acq_set_ci_4k``, ``acq_set_ci_8k``, ``acq_set_ci_load``
     - 3
     - 0
     - 20.90 to 21.99
     - -0.30 to -0.27
     - 0.0037 to 0.0054

Every case found the drawn mode and prefix. Seeds 9 and 11 now pass. At seed 11 (8K, 1,024 prefix, roll-off 220, echoes at 150, 371 and 399 samples) the acquisition leaves the windows 43.97 samples early, beyond what the discriminator pulls in from in this echo profile, and the path search now seeds it, so the windows end on the backoff. Seeds 13, 14, 16 and 22 lose 0.57 to 0.75 dB of MER over the first pattern period, all 4K with the 768 or 1,024 prefix, and seed 17 (roll-off equal to the 192 prefix, no backoff) leaves the window 0.0825 sample from the backoff. No case that passed before misses.

The figures below come from one run of the set on the RTL of commit ``ee36f29``. The acquisition and the window alignment were being changed at the time, so they are a baseline to run again, not a final result.

.. list-table:: Acquisition set on commit ``ee36f29`` (``make dv-long``, ``make dv-test`` for the CI cases)
   :header-rows: 1

   * - Tests
     - Cases
     - Missed
     - First output (symbols)
     - MER less the ideal receiver's (dB)
     - Window, symbols 8 to 15 (sample rms)
   * - ``acq_set_1`` to ``acq_set_24``
     - 24
     - 12
     - 20.53 to 24.40
     - -0.71 to -0.17
     - 0.0015 to 0.0978
   * - ``acq_set_ci_4k``, ``acq_set_ci_8k``
     - 2
     - 1
     - 20.90 to 21.39
     - -0.28 to -0.27
     - 0.0074 to 0.0259

Every case found the drawn mode and prefix with no mismatch counted. The misses are:

.. list-table:: Missed cases
   :header-rows: 1

   * - Seed
     - Size, prefix, roll-off, backoff
     - Carrier, clock, SNR
     - Expected
     - Seen
   * - 1
     - 8K, 192, 78, 46
     - +0.150, -6.17 ppm, 45 dB
     - window below 0.02 sample rms
     - 0.0263 (mean -0.0261)
   * - 2
     - 4K, 192, 77, 25
     - -0.155, -7.29 ppm, 35 dB
     - window below 0.02 sample rms
     - 0.0432 (mean -0.0431)
   * - 6
     - 4K, 512, 470, 20
     - +0.467, -9.12 ppm, 45 dB
     - window below 0.02 sample rms
     - 0.0248 (mean -0.0244)
   * - 9
     - 4K, 768, 350, 15
     - +0.205, -6.38 ppm, 45 dB
     - MER 44.20 dB less 0.5, window below 0.02 sample rms
     - 43.60 dB, 0.0246 (first window 1.68 samples off)
   * - 11
     - 8K, 1,024, 220, 16
     - +0.313, -1.68 ppm, 45 dB
     - first output within 24 symbols
     - 24.40 symbols
   * - 13
     - 4K, 1,024, 687, 8
     - -0.069, -2.29 ppm, 45 dB
     - MER 44.26 dB less 0.5
     - 43.55 dB (first window 20.5 samples off)
   * - 14
     - 4K, 1,024, 0, 4
     - -0.201, -6.08 ppm, 35 dB
     - MER 34.26 dB less 0.5
     - 33.59 dB (first window 30.1 samples off)
   * - 16
     - 4K, 768, 768, 0
     - +0.342, -4.25 ppm, 45 dB
     - MER 44.00 dB less 0.5
     - 43.43 dB
   * - 17
     - 8K, 192, 192, 0
     - -0.248, +4.81 ppm, 45 dB
     - window below 0.02 sample rms
     - 0.0978 (mean +0.0977)
   * - 18
     - 4K, 192, 82, 40
     - +0.259, -6.13 ppm, 45 dB
     - window below 0.02 sample rms
     - 0.0204 (mean -0.0202)
   * - 22
     - 4K, 1,024, 567, 62
     - -0.207, +9.17 ppm, 35 dB
     - MER 34.25 dB less 0.5, window below 0.02 sample rms
     - 33.61 dB, 0.0406 (first window 10.5 samples off)
   * - 24
     - 8K, 512, 480, 7
     - -0.076, +0.85 ppm, 35 dB
     - window below 0.02 sample rms
     - 0.0207 (mean +0.0206)
   * - 9,002 (``acq_set_ci_8k``)
     - 8K, 512, 0, 26
     - +0.088, +9.36 ppm, 35 dB
     - window below 0.02 sample rms
     - 0.0259 (mean +0.0250)

Two patterns stand out. Eight of the misses leave the window a steady 0.02 to 0.1 sample from the backoff one pattern period into the output, with almost no spread about that mean, so the window alignment had not finished or settles off the direct path. The worst is seed 17, with the roll-off equal to the 192 prefix and no backoff. In four 4K cases with the 768 and 1,024 prefixes (seeds 9, 13, 14 and 22) the first output windows were still 1.7 to 30 samples from the backoff, where the alignment had 42 to 62 samples to move at most 8 per symbol, so the first pattern period of output lost 0.6 to 0.7 dB of MER. Seed 16, with the roll-off equal to the 768 prefix and no backoff, lost 0.57 dB with its windows within 0.02 sample from the first output on. Seed 11 is 0.40 symbol over the first-output limit. Each missed seed is a directed case (``acq_set_seed_N``) and, with its set case, is listed in ``dv/known_failures.txt`` with its figure. The directed cases replay the same stimulus and gave the same figures.

The large cases (``acq_set_load_1001`` to ``acq_set_load_1003`` and ``acq_set_ci_load``) were not run on commit ``ee36f29``. On the final RTL all four pass, with channel 1 streaming 8K at the 192 prefix beside the acquiring channel and losing no symbol.

Acquisition beyond the pull-in
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The window alignment must find the strongest path anywhere within ±1,024 samples of the present window and move the windows onto its backoff, through the resampler as before. The drawn cases of the set rarely leave the windows outside the discriminator's pull-in (about ±95 samples in 8K and ±40 in 4K), so three directed cases do it on purpose. A strong late echo, or a cluster of echoes late in the clean prefix, keeps the prefix correlation going after the end of each symbol, so the refine scores peak late and the acquisition puts the windows late by much more than its lead. The direct path stays the strongest and holds two thirds of the received power, and the last echo ends inside the prefix less the roll-off and the backoff, so a window at the backoff sees no interference. The echo phases are drawn from the case's name.

.. list-table:: Cases beyond the pull-in
   :header-rows: 1

   * - Test
     - Size, prefix, roll-off, backoff
     - Echoes (samples, dB)
     - Carrier, clock, SNR
     - Acquired window (samples)
   * - ``acq_set_far_8k``
     - 8K, 1,024, 320, 64
     - 600 at -3.0
     - +0.213, -4.3 ppm, 45 dB
     - +201.76, now +162.84
   * - ``acq_set_far_8k_cluster``
     - 8K, 1,024, 256, 48
     - 671, 691 and 711 at -7.8 each
     - -0.371, +6.2 ppm, 35 dB
     - +142.74, now +147.46
   * - ``acq_set_far_4k``, ``acq_set_ci_far_4k``
     - 4K, 512, 128, 32
     - 248, 268 and 288 at -7.8 each
     - +0.142, +7.5 ppm, 35 dB
     - +71.98, now +13.91

The acquired window is the error of the first window after the acquisition, measured by the timing probe against the direct path's prefix less the backoff, positive when late. The probe records every window, including those of the fill that never reach the output, and the test pairs each with the nearest sent symbol. A case runs every check of the set and three more. The MER from one pattern period after the first output to the end of the run must also be within 0.5 dB of the ideal receiver. ``WINDOW_ALIGN`` must not be zero, and it must equal the windows' move, which is the acquired window less the mean window of the second pattern period of output, within 1 sample plus the drift at the case's clock offset over the symbols up to the first output (1.8 to 2.3 samples here). The windows drift with the clock until the estimator store fixes its frame, and ``WINDOW_ALIGN`` counts only the alignment's own steps.

The profiles were chosen with the refine model of the acquisition unit test (Acquisition page, suffix results), in a copy that takes any echoes and is not kept in the tree, and then run on the RTL, which placed the windows differently. A cluster at 580 to 620 samples with a roll-off of 256 was acquired 41 samples late and aligned, and one at 500 to 540 with a roll-off of 384 was acquired 103 samples late and aligned as well, so the discriminator's pull-in reaches further than its nominal figure in some profiles. Neither is kept.

``acq_set_equal_echo`` adds one echo of the same power as the direct path, 64 samples behind it (4K, 1,024 prefix, roll-off 128, backoff 32, carrier -0.262, +3.1 ppm, 45 dB). Its phase puts the nulls of the channel halfway between subcarriers (a spacing of 64 bins), so the deepest subcarrier is 26 dB below the direct path alone and the ideal receiver reads about 30 dB. The direct path then holds half the power, no alignment result is trusted, and the windows must stay where the acquisition put them. The case checks the mode and prefix, the first output limit, the MER of the set and from one pattern period after the first output on, ``WINDOW_ALIGN`` at 0, and the windows' move within the same allowance as above. The window against the backoff is reported only.

With the path search, the windows of the cases beyond the pull-in end on the backoff of the direct path, and ``WINDOW_ALIGN`` equals their move. The search now gives its first result from the sparse store of the first fill symbols, and the move lands in one prefix gap (Tracking page, Path search and Window alignment), so the windows are in place at the first output.

.. list-table:: Cases beyond the pull-in on this tree (small build, ``make dv-long``, one run each)
   :header-rows: 1

   * - Test
     - First output (symbols)
     - MER, ideal, first 8 symbols (dB)
     - MER, ideal, from symbol 8 (dB)
     - Window, symbols 8 to 15 (sample rms)
     - ``WINDOW_ALIGN``, moved (samples)
     - Result
   * - ``acq_set_far_8k``
     - 20.63
     - 39.55, 40.20
     - 39.96, 40.26
     - 0.0106
     - +162.746, +162.831
     - fails, first 8 symbols
   * - ``acq_set_far_8k_cluster``
     - 21.07
     - 28.86, 29.41
     - 29.13, 29.42
     - 0.0000
     - +147.596, +147.458
     - fails, first 8 symbols
   * - ``acq_set_far_4k``, ``acq_set_ci_far_4k``
     - 22.12
     - 27.56, 27.77
     - 27.69, 27.63
     - 0.0162
     - +13.992, +13.893
     - passes
   * - ``acq_set_equal_echo``
     - 21.91
     - 29.42, 29.88
     - 29.49, 29.91
     - 48.55 (acquired -48.59, not aligned by design)
     - 0, -0.035
     - passes

The earlier figures of these cases (first outputs of 22.63, 26.18 and 23.90 symbols, first 8 symbols 0.5 to 1.4 dB short) were taken before the path search worked from the sparse store, before a move landed in one gap and before the acquisition's early end. With the acquisition's two new rules the 4K case is acquired 13.9 samples late instead of 72.0, inside the coarse window's pull-in, so it no longer tests a start beyond the pull-in at the top level (Known issues). The unit tests still do (``early_4k_*`` in ``make test-align``, ``loop_move_*`` in ``make test-loop``). The two 8K cases are moved in one gap, 6.6 and 5.5 symbols before the first output, and sit on the backoff from the first output symbol, but the restart that a late move beyond the backoff asks for is followed by less than a pattern period of fill.

In ``acq_set_far_8k_cluster`` the acquisition search took about 9.7 symbols before its two rules for an early end (Acquisition page, Search time), against 4.5 for the same profile with another start phase, and it now takes 4.7. The test takes the acquired window from the first window of the channel's present schedule, which the timing probe finds from the channel reset and the epoch of each window (both recorded with the window), with the symbol numbers checked to grow. It first looked for a break in the spacing of the windows larger than the largest alignment step, which once a move landed in one gap would have taken a 150-sample move for a new schedule. ``timing_probe_schedule`` (CI) checks the rule on window lists written by hand: late and early moves of 150, 900 and 2,047 samples, a relock, a relock on the old grid, a channel reset, a mode-changing commit, a global reset with the same epoch and the wrap of the symbol number.

Slowest acquisition seeds
~~~~~~~~~~~~~~~~~~~~~~~~~

The ten searches that took longest in the acquisition unit test's sweeps (Acquisition page, sweep and suffix results) are run at the top level. Each case draws its mode, prefix, roll-off, start phase, carrier offset and the phases of its three echoes (-12, -18 and -24 dB at 0.15, 0.45 and 0.9 of the clean prefix) with the unit test's own generator, so the seed gives the same values there and here. A suffix seed is sent with the cyclic suffix. A plain seed is sent without it, with the falling taper carrying independent noise at the body's power as the unit test does. The SNR is 35 dB and the clock offset zero, as in the sweep. The backoff, which the sweep does not have, is half of what the last echo leaves of the clean prefix, at most 64 samples. The data, noise and channel are the top level's own, so the search can take a different time than in the unit test. A case checks the mode and prefix found and the first output within one pattern period plus 16 symbols, and every symbol against the model. It reports the MER and the window.

.. list-table:: Slowest seeds at the top level (small build, one run each)
   :header-rows: 1

   * - Test
     - Size, prefix, roll-off, backoff
     - Search in the sweep (symbols)
     - Search at the top level (symbols)
     - First output (symbols, limit 24)
   * - ``acq_set_slow_seed_2302``
     - 4K, 1,024, 1,024, 0
     - 6.81
     - 4.8
     - 21.91
   * - ``acq_set_slow_sfx_seed_1848``
     - 8K, 1,024, 179, 42
     - 6.80
     - 5.9
     - 21.29
   * - ``acq_set_slow_seed_1537``
     - 8K, 1,024, 928, 5
     - 6.69
     - 4.8
     - 20.18
   * - ``acq_set_slow_sfx_seed_3554``
     - 4K, 512, 426, 4
     - 6.67
     - 4.7
     - 21.68
   * - ``acq_set_slow_sfx_seed_2041``
     - 4K, 768, 768, 0
     - 6.64
     - 4.7
     - 21.80
   * - ``acq_set_slow_seed_445``
     - 8K, 256, 256, 0
     - 6.63
     - 4.8
     - 20.32
   * - ``acq_set_slow_sfx_seed_3516``
     - 8K, 1,024, 999, 1
     - 6.57
     - 4.6
     - 20.18
   * - ``acq_set_slow_sfx_seed_1169``
     - 8K, 1,024, 240, 39
     - 6.46
     - 5.5
     - 21.07
   * - ``acq_set_slow_sfx_seed_3198``
     - 8K, 256, 256, 0
     - 6.38
     - 4.5
     - 20.08
   * - ``acq_set_slow_sfx_seed_1693``
     - 8K, 192, 180, 1
     - 6.38
     - 4.4
     - 19.99

The top-level search time is read from the channel's state, sampled every 2,048 cycles, so it is good to a tenth of a symbol. All ten pass. Every one found the drawn mode and prefix, including seed 3,198, which reported the 192 prefix in the sweep. With the same draw but other data and noise, none of the searches took the extra symbol that made it slow in the sweep, so these cases show the fill and output path from a slow start rather than the slow search itself.

The transmitter's plain mode and the channel's given echo gains leave every other link as it was. ``e2e_4k_cp192`` and ``acq_set_ci_8k`` give the same beat digests with the testbench before and after these cases were added (183bf8cd7f8639b1 and 448,320 beats, 193174fc782e2b1f and 119,552 beats), and ``acq_set_ci_4k``, ``acq_set_ci_8k`` and ``acq_set_ci_load`` pass with the figures of the final RTL table above.

Checks tightened after review
-----------------------------

A review of the testbench found checks that could not fail on the fault they named, and a reading of the RTL found two faults (design review R50 and R51). Each check was rewritten or added and then shown to fail once on a deliberate fault or on the RTL before its fix, applied to a scratch copy of the RTL or to the testbench's input and never left in the product, before it passed on the product:

.. list-table::
   :header-rows: 1

   * - Test
     - Now checks
     - Deliberate fault and what the test printed
   * - ``test-chest``
     - the pass-1 valid in every cycle against the model, set exactly in the cycle a read is due and only for a valid entry that is not an outlier (1,024 and 3,072 reads in its two runs, 676 and 2,595 valid)
     - the valid raised by pass-2 reads as well: ``pass-1 valid: set with no read due`` in 14 of 16 symbols, where the old test passed
   * - ``test-align``
     - every trial of the equal-path cases ends within 0.05 sample of one of the two paths, with or without a seed first (16 trials over two seeds, 5 without a seed, worst 0.0017 sample)
     - both paths of two unseeded trials placed 0.25 sample later than the case states: ``equal paths end without a seed``, where the old test passed
   * - derotator (``test-common``)
     - the input goes idle for 16 cycles at the end, so every offered sample is compared (32,248 of 32,260, the other 12 flushed by its two resets)
     - the last 12 inputs corrupted: 12 samples over the bound, where the old test passed
   * - ``mer_threshold``
     - noise at 38 dB on a random half of the symbols, and the ``MER_LOW`` count after every symbol against the testbench's own MER of that symbol's data cells, within 1.0 dB (tighter than the specification's 1.5 dB), at thresholds below, between and above the two groups
     - expectations taken one symbol late: ``symbol 50 missing from MER_LOW``; the model's MER 4 dB high: ``symbol 41 counted in MER_LOW``
   * - ``commit_on_lock_symbol``
     - the lock symbol from the specification (the ``LOCK_CONFIRM``-th window on a link with no integer correction), and the LOCK event timed to that window's pass 2 from the sent symbols
     - the design programmed with ``LOCK_CONFIRM`` 3 while the test expects 2: ``lock declared by the pass 2 of symbol 2, the lock symbol is 1``
   * - ``mer_budget``
     - every output symbol from one pattern period on within 0.5 dB of the ideal receiver on its own data cells, as well as the run (worst symbol 0.26 dB short)
     - noise at 48 dB on one sent symbol: that symbol 1.79 dB short, where the run as a whole stayed within its allowance
   * - ``model_selfcheck``
     - also a data beat with flipped sign bits, and a symbol numbered one ahead or the same as the one before, each against its own checker after the same symbol without the fault has passed
     - the checker's 20 dB floor switched off: ``checker missed a corrupted data beat``; pairing by content without the order check: ``checker missed a symbol numbered one ahead``
   * - reset tests (``reset_global``, ``reset_channel_port``, ``reset_channel_register``, ``reset_under_traffic``)
     - in the first cycle of each reset, the symbol the stream must cut and the one a held ``tlast`` beat must finish, against the symbols the monitor closed; the beats a cut symbol let out against the model as the start of that symbol; after the reset every symbol n from sent symbol R + n or later, R being the symbol sent when the reset started; the port reset holds a beat in mid-symbol and the register reset a ``tlast`` beat
     - the port reset hidden from the core: ``expected to cut 19``; an index or sign bit flipped in a cut beat or a later symbol: that beat or symbol named; an old symbol sent again after the reset, or a count not restarted: ``symbol 18 ... matches sent symbol 23 ... but the reset ended in sent symbol 26``
   * - ``axis_backpressure``
     - the symbols missing after the random stalls and after the 24-symbol stall named and matched to ``WINDOW_DROP`` and ``BANK_COLLISION`` with ``FRAME_CUT`` at zero, and the symbols windowed before the stall began kept
     - one or two symbols hidden: ``random TREADY left symbols 21, 30, 38 missing but counted drops 2``, ``the stall dropped symbols from 49 on, so none was kept``
   * - ``axis_stall_drop_order``
     - the same link and stalls, with ``WINDOW_DROP`` and ``BANK_COLLISION`` polled four times a symbol through the 24-symbol stall and 12 symbols after it: the polled count ends at the number of symbols missing, and the k-th dropped symbol is counted after its window and within 6 symbol periods of it (22 drops, counted 1.01 to 3.01 symbol periods after their windows)
     - one drop too many in ``BANK_COLLISION``: ``the stall left symbols 50 to 70, 72 missing but counted drops 23``; the polled count one too many from mid-stall: ``the stall dropped 22 symbols but the polled count ended at 23``
   * - ``register_access``, ``state_reset_values`` (new, large), ``state_after_resets`` (new)
     - the whole ``STATE`` word of every channel against its reset value after the global reset and in the first cycle after a register and a port channel reset, the other channel's word unchanged; ``SP_PHASE`` 0 from each reset of a tracking link until FILL, below ``SP_PERIOD`` once tracking, and after a relock that outputs from the same symbol number at the same offset from the transmitter's pattern index
     - the reset of the pattern-phase register removed: the power-up value 452 (343 on channel 1) and the old found phase after every reset, in all three tests. The offset after a relock has not been shown failing on a fault.
   * - ``mismatch_then_lock``, ``mismatch_twice_then_lock`` (new)
     - a blind search with the bank at 4K and the 192 prefix while the link sends 4K with the 256 prefix at 0.3 subcarrier of carrier offset; firmware takes one or two ``MODE_MISMATCH`` interrupts in SEARCH, cancels the pending commit and commits the 256 prefix; at the matching find ``ACQ_CFO`` and ``NCO_FREQ`` within 400 of 2^16 subcarrier of the true offset, the first output within one pattern period plus 16 symbols of the commit (no earlier find can match the bank), lock, every symbol against the model and the MER within 0.5 dB of the ideal receiver
     - the RTL before the fix of R50: ``mismatch_then_lock`` read ``ACQ_CFO`` -55 against 19,661 and MER 38.64 dB against 44.26 dB, and the twice variant passed, as a fault that depends on the parity of the finds should
   * - ``test-control`` (long stall)
     - a symbol after gaps of 32,768, 65,535, 40,000 and 49,152 windows, with the pattern index from the testbench's own unwrapped model
     - the map before the fix of R51: the scattered-pilot bit missing from symbol 41,768 on
   * - ``sched_reset_order`` (new)
     - every admission of the shared FFT against the testbench's own copy of the rule, read by a probe bound into the scheduler, with channel 1 reset each time it is passed over (206 decisions, 2 of them decided by the place the reset took away)
     - the scheduler before the fix of R48: ``channel mask 2 admitted, 1 expected``

Register-file read during write
-------------------------------

The fakeregfile macros leave a read of the word written in the same cycle undefined. Their simulation models (``dv/unit/common/fakeram_models.sv``) return a random word on such a read and report at the end of a run how many each instance saw. The single-port fakeram macros have one address, so a read cannot meet a write of another port, and ``jdb_ram_sp`` never uses the read data of a write cycle. ``a_no_collision`` in ``jdb_rf_1r1w`` fails on a read of the word being written, for every array above 4,096 bits, in flops as well as with the macros, so every simulation checks it. An instance whose bypass replaces the read data asserts the wrapper's ``i_drop`` with exactly that read, and ``a_drop_with_read`` checks that ``i_drop`` only comes with a read.

.. list-table::
   :header-rows: 1

   * - Instance
     - Collisions
     - Exemption
   * - ``jdb_lock_sp`` (residue-class sums)
     - with a pattern spacing of 1 or 2
     - ``i_drop`` on a read whose class is in the add or first write stage, and ``a_drop_bypassed`` checks that the bypass takes that sum two cycles later
   * - ``jdb_out`` (output FIFO)
     - none seen, possible only on a push into a full FIFO
     - none
   * - ``jdb_align`` (replay store) and ``jdb_align_search`` (points and powers)
     - none seen
     - none

``make dv-macro`` ran the CI set once on both macro builds (57 tests on one channel, 8 on two): 55 and 8 passed, ``axis_stall_drop_order`` missed its old drop-order check (since replaced), and ``e2e_4k_sp2`` failed in its first form at the reset ``LOCK_THRESHOLD`` and passed in its final form on a second build of the same RTL. The only collisions of all these runs were the exempt reads of ``jdb_lock_sp`` in ``e2e_4k_sp2`` (263,384), whose beats and digest equal the flop build's. Whether the output FIFO filled in the stall tests was not recorded. To show that the check can fail, the RAM unit test built with ``i_drop`` tied low fired ``a_no_collision`` at its first collision. CI runs ``e2e_4k_sp2`` on the macro build (``macro.e2e_4k_sp2``). No gate-level run has used the new models.

Cover points
------------

The cover points are SystemVerilog ``cover property`` statements in small modules under ``dv/cover``, bound into the RTL modules named below in every simulation build, unit and top-level. Each point counts the cycles in which its condition holds. ``make coverage`` prints every point as ``HIT``, with its count and the tests whose data reach it, or as ``MISSED``. A missed point needs a reason in ``dv/cover/missed.txt``, or the target fails. The first five rows are the corner cases of the requirements.

.. list-table::
   :header-rows: 1

   * - Point
     - Label, bound into
     - Condition
     - Reached in
   * - roll-off equal to the prefix during the blind search
     - ``c_rolloff_eq_prefix``, ``jdb_acq``
     - the blind search finds a prefix equal to the programmed roll-off
     - ``rolloff_eq_prefix``, ``test-frontend``
   * - an exclusion band touching a continuous pilot at its edge
     - ``c_cp_beside_band`` and ``c_cp_on_band_edge``, ``jdb_map_stream``
     - in the pass-2 class stream, a kept continuous pilot next to an excluded subcarrier, and a listed pilot that is the first or last subcarrier of a band
     - ``band_edge_cp``, ``interferer_beside_cp`` (beside only), ``test-control``
   * - a map switch landing on the lock symbol
     - ``c_switch_on_lock_symbol``, ``jdb_map``
     - lock is declared by the pass 2 of the symbol on which the last commit applied on time
     - ``commit_on_lock_symbol``
   * - one channel reset mid-symbol while the other streams
     - ``c_reset_while_other_streams``, ``jdb_rx_top``
     - a port or register reset of one channel while it is out of SEARCH, so that its window is inside a symbol, and the other channel's output is inside a symbol
     - ``two_channel_isolation``
   * - a step that reverses the clock offset's sign
     - ``c_clock_offset_reversal``, ``jdb_loop``
     - in TRACK, the resampler step offset goes from beyond +5 ppm to beyond -5 ppm or back, with no acquisition in between
     - ``clock_reversal_4k`` (``clock_step_8k`` is in the long set)
   * - a window dropped for lack of room, a cut frame, a freed stale frame
     - ``c_window_dropped``, ``c_frame_cut`` (``jdb_channel``), ``c_stale_frame_freed`` (``jdb_reorder``)
     - the channel's drop and cut events, and a symbol bank freed because its frame was cut or is from an old epoch
     - ``axis_backpressure``, ``input_gap_cut``, ``relock_after_fade``, ``two_channel_isolation``, ``test-tracking``
   * - a commit that is late, cancelled, or made with the shadow locked
     - ``c_commit_late``, ``c_commit_cancelled``, ``c_commit_shadow_locked``, ``jdb_map``
     - a commit that applies late, a cancel while a commit is pending, and a commit while the old bank still drains
     - ``commit_rules``, ``test-control``, and every test for late, since the bring-up commit in SEARCH is late by definition
   * - a sample, an AXI4-Lite access and a stream handshake in the first cycle after each reset
     - ``c_sample_after_global_reset``, ``c_axil_after_global_reset``, ``c_sample_after_channel_reset``, ``c_axil_after_channel_reset``, ``c_beat_after_channel_reset``, ``jdb_rx_top``
     - in the first cycle after the global reset, a sample offered and a request on any AXI4-Lite channel, and in the first cycle after a channel reset, the same and a beat taken
     - ``reset_global``, ``reset_channel_port``, ``reset_channel_register``, ``reset_under_traffic``, and every test for an access after the global reset
   * - a beat held across a channel reset
     - ``c_beat_held_over_reset``, ``jdb_channel``
     - a channel reset starts while a beat waits for TREADY
     - ``reset_under_traffic``, ``reset_channel_port``, ``reset_channel_register``
   * - a channel reset inside a symbol
     - ``c_reset_mid_symbol``, ``c_reset_mid_output_symbol``, ``jdb_rx_top``
     - a channel reset out of SEARCH, and one while the output is inside a symbol
     - ``reset_under_traffic``, ``reset_channel_port``, ``reset_channel_register``, ``reset_burst_isolation``, ``two_channel_isolation``, ``commit_after_reset``

Coverage
--------

Every simulation build is compiled with Verilator line and user coverage (``dv/cover/cover.mk``), so the models that ``make test`` runs are the ones that collect the data. A module bound into the top of each model writes the model's points when the harness calls ``final()``, or at exit when a failing check stops the run first. A harness that runs several models one after another writes one file per model. ``make test`` gives each unit target a folder under ``build/coverage``, and the top-level runner writes one file per test under ``build/dv/coverage``. ``make coverage`` then merges the data of every unit target and of the CI set of both builds with ``verilator_coverage`` and prints line and branch coverage per RTL file and in total, the exclusions and the cover points. The merged file and an annotated copy of every source are left in ``build/coverage/merged``. ``make coverage`` fails when either total is below 90%, when a unit target or a CI test has left no data and is not on the known-issues list, when the data is older than the RTL, and when a cover point is missed without a reason. ``COVERAGE=0`` builds the models without instrumentation, which CI uses for ``make mutants``. The instrumentation does not change what the models do: ``e2e_4k_cp192`` and ``axis_backpressure`` give the same beat digests with and without it.

Only the files of ``rtl/jdb_rx.f`` and ``rtl/jdb_common.f`` count, summed over instances, builds and tests. A branch is an arm of an ``if``, ``case`` or ``?:``, and the missing ``else`` of an ``if`` counts as an arm. A line is covered when every block and arm that Verilator places on it was reached. Assertions sit inside ``ifndef SYNTHESIS`` blocks in every module and are left out. The other exclusions are in ``dv/cover/exclusions.txt``, which ``make coverage`` reads and prints with the number of points each one removes. An entry names its lines by their text, so it follows the code when lines move, and an entry that no longer matches a point is printed as ``UNUSED``.

.. list-table::
   :header-rows: 1

   * - Lines
     - Reason
   * - the bodies of ``round_x`` (``jdb_acq_corr``), ``quarter_db`` (``jdb_chest``, ``jdb_eq``), ``tap_value`` (``jdb_chest_coef``), ``scale_down`` and ``round_out`` (``jdb_chest_smooth``), ``round_gain`` (``jdb_chest_update``), ``saturate`` (``jdb_cmult``, ``jdb_cordic_rot``, ``jdb_cordic_vec``), ``align`` and ``round_value`` (``jdb_eq``), ``sat_shift``, ``sat_sub`` and ``sat_add`` (``jdb_loop``) and ``sat_offset`` (``jdb_pilot_lock``)
     - Verilator 5.052 never counts the arms of an ``if`` that end in ``return`` inside a function, so these points read zero even when they run. A four-line function of that form, driven through every arm, shows the same. The function's own block point is left out with its body.

The totals from ``make coverage``, after ``make test`` in a full CI run, are:

.. list-table::
   :header-rows: 1

   * - Measure
     - Covered
     - Total
     - Figure
   * - lines
     - 5,141
     - 5,190
     - 99.1%
   * - branches
     - 2,205
     - 2,250
     - 98.0%

Four files are below 90% in one measure:

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``jdb_map_expand``
     - 97.8%
     - 88.9%
   * - ``jdb_pilot_lock``
     - 94.8%
     - 87.5%
   * - ``jdb_chest_update``
     - 94.9%
     - 84.1%
   * - ``jdb_rf_1r1w``
     - 100.0%
     - 85.7%

The points that no test reaches are left in the figures, not excluded. Many of them are ``default`` arms of ``case`` statements, most of them in state machines. The main others, as read from the annotated sources of an earlier run, are below, for the owners of the units to close with tests:

.. list-table::
   :header-rows: 1

   * - Module
     - Not reached
   * - ``jdb_acq``
     - the refine window clipped to its largest size, which needs the clean prefix and a quarter of the roll-off to exceed 1,024 samples
   * - ``jdb_window``
     - a start that is not ahead of the sample count when the window is aligned
   * - ``jdb_track_solve``
     - every fit failure (determinant, numerator range, zero reciprocal)
   * - ``jdb_map_expand``
     - the CP reference walk restarting from the seed when the wanted position is behind it
   * - ``jdb_lock_sp``
     - the scattered-pilot search running out of positions within one period
   * - ``jdb_pilot_lock``
     - a trial that is not strong clearing the confirmation count, and loss of lock at the correction limit
   * - ``jdb_reorder``
     - the bank of a skipped pass reported as done
   * - ``jdb_halfband``, ``jdb_rf_1r1w``
     - arms fixed by parameters that no instance selects

CI time
-------

``.ci/run`` first runs ``make venv``, which makes a virtual environment in ``build/venv`` with the pinned NumPy and SciPy. The Makefile puts it first on the path of every recipe, so every Python script of the build runs from it, and a system Python marked externally managed is left alone. The make runs below ``make test`` and in the mutant copies share the same environment. It prints the wall time of every step (``TIME`` lines), and ``make dv-test`` the time of each top-level model build. The models that ``make test`` builds are the ones whose data ``make coverage`` merges, so coverage only reads them. The mutant copies build without coverage.

Every step sizes its parallel work from the machine. The targets of ``make test``, the top-level tests and the mutant rows each run one job per core that the process may use, and each model build one compile job per core, with fewer jobs when the free memory at the start is short (256 MB per top-level test, 1 GB per target or mutant row and 512 MB per compile job, against peaks of 51 MB for ``two_channel_load`` on the large build and 376 MB for one compile job of the small build). On two cores nothing runs more than two jobs. ``.ci/run`` prints the cores and free memory it found. Before, the top-level set ran two tests at a time on any machine, the targets at most four and the mutant rows four.

Runs of ``.ci/run`` on a clean clone with an empty ``HOME`` after that change, on the 8-core machine:

.. list-table::
   :header-rows: 1

   * - Commit
     - Cores
     - Beside it
     - Lint, elab, test, coverage, mutants (s)
     - Total
     - Result
   * - 100a870
     - 8
     - two layouts and the builds of several top-level models
     - 15, 21, 1,044, 9, 788
     - 1,899 s
     - 961 passed, 0 failed
   * - 54a19b4 (the RTL of this tree, later commits change documents only)
     - 8
     - two layouts and the two-core run below
     - 14, 27, 1,575, 20, 928
     - 2,586 s
     - 963 passed, 0 failed
   * - 54a19b4
     - 2 (``taskset -c 0,1``, shared with the run above and the layouts)
     - the 8-core run above and two layouts
     - 15, 41, 2,943, 9, 1,990
     - 5,020 s
     - 963 passed, 0 failed
   * - 07ac79c (the RTL and testbench of this tree except the later trace refactor of the acquisition set, documents and known-failure lines)
     - 8
     - two layouts and the top-level runs of ``make dv-long``'s acquisition cases, three at a time
     - 45, 82, 2,289, 12, 854
     - 3,282 s
     - 1,061 passed, 0 failed

The top-level models build in a few minutes because only the code where the simulation spends its time is optimized. ``dv/tests.mk`` passes ``-O2`` as Verilator's ``OPT_FAST``, which covers the eval code and the testbench's own sources, and leaves the slow-path files (start-up, constructors and the coverage set-up) at ``OPT_SLOW``, which is no optimization. Before, ``-O2`` went in ``-CFLAGS`` and so reached every file, and the one function that registers the large model's coverage points (15,756 lines in a single 3.4 MB file) took about 20 minutes to compile alone. ``--output-split`` and ``--output-split-cfuncs`` now cut that function and the other large ones into pieces, and the build uses every core (``nproc``). The unit test builds pass their level the same way.

The flags do not change what the models compute. These tests print the same beat digests and MER with the old and the new build:

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Beats and digest
     - MER
   * - ``e2e_4k_cp192``
     - small
     - 448,320, ``637c74c85b47b92b``
     - 44.11 dB, ideal 44.21 dB
   * - ``axis_backpressure``
     - small
     - 164,384, ``e6ea28da468e6d35``
     -
   * - ``two_channel_isolation``
     - large
     - 201,744, ``3c6d71bb9d9cd978`` (channel 0) and 23,352, ``e8e1f6569488e17a`` (channel 1)
     - 44.14 dB, ideal 44.30 dB (channel 0)

Build times of the two top-level models with the old flags (``-O2`` in ``-CFLAGS``, two jobs) and the new ones:

.. list-table::
   :header-rows: 1

   * - Model
     - Old, 8 cores
     - Old, 2 cores
     - New, 8 cores
     - New, 2 cores
   * - small (``NUM_CHANNELS=1``)
     - 4,071 s
     - 4,089 s
     - 781 s
     - 255 s
   * - large (``NUM_CHANNELS=2``)
     - 6,981 s
     - not measured
     - 679 s
     - 348 s

None of these builds ran on a quiet machine, and the columns ran under different loads. The old builds and the new eight-core builds ran at the same time as each other, with the old two-core build pinned to cores 2 and 3 (``taskset -c 2,3``), so that it would not share cores with the old eight-core build. The new two-core figures come from ``make dv-test`` in the CI run below, beside the unit tests. In an earlier clean-clone CI run on an 8-core machine of the same kind, the old builds took 319 s (small) and 1,369 s (large). In one run of ``axis_backpressure`` on each small build, side by side, the new build spent 38.8 s of user time against 35.9 s for the old one, so the simulation itself may be up to 8% slower. We accept that for the shorter builds.

The run below is of a clean clone with an empty ``HOME``, pinned to two cores with ``taskset -c 0,1`` on an 8-core machine (Intel Xeon Processor at 2.00 GHz, as ``lscpu`` names it). The machine was shared. Other builds, simulations, syntheses and layouts ran on it throughout and kept its load average between 30 and 48, so every figure here is several times what an idle two-core machine would take (``make lint`` took 171 s, against 5 s in an earlier run on a quieter machine).

The run closed with 839 passed and 0 failed, exit code 0.

.. list-table::
   :header-rows: 1

   * - Step
     - 2 cores
   * - lint
     - 171 s
   * - elab
     - 207 s
   * - test
     - 2,900 s
   * - coverage
     - 17 s
   * - mutants
     - 2,112 s
   * - total
     - 5,407 s (90.1 min)

The test step is the long pole, and within it ``make dv-test``: its two model builds and 50 top-level tests, two at a time, took about 2,890 s, while the unit tests and proofs beside it were done after about 2,400 s. The mutants step ran 31 rows four at a time and closed with 30 passed (28 killed and rows 1 and 24 proved) and row 28 reported as waived. The total of 90 minutes leaves a quarter of the 120-minute limit spare even on this busy machine.

The final tree (commit ``55f9236``, whose later commits change documents and the known-failures list only) was run again from a clean clone with an empty ``HOME``, pinned to cores 0 and 1 while every other process of the machine was moved to the other six cores, so the two cores were its own. Lint took 14 s, elab 27 s, the test step 2,572 s (874 passed, 0 failed, with ``acq_set_ci_8k`` reported as ``XPASS`` because it was still listed then) and coverage 8 s (98.5% of lines, 96.9% of branches). The mutants step had not finished when these figures were written. Run beside the other work on the remaining cores instead, ``make mutants`` of the same tree closed with 29 passed and 0 failed in about 16 minutes.

The release tree (commit ``74c5665``, whose later commits change documents only) ran from a clean clone with an empty ``HOME`` on all eight cores of the same machine, beside three layouts, the whole-design synthesis and the unit netlists of ``make gate-units-dv`` (load average 9 to 19). It closed with 953 passed and 0 failed, exit code 0: lint 21 s, elab 37 s, the test step 1,850 s (921 passed), coverage 9 s and mutants 1,477 s (29 rows passed, rows 1 and 24 by their proofs, and row 28 waived), 3,394 s in all. It was not repeated pinned to two cores.

Commit 82b035c, whose RTL logic is that of the release tree (later commits rename widths, tighten testbench checks and add long tests), ran from a clean clone with an empty ``HOME`` pinned to cores 0 and 1 (``taskset -c 0,1``). The layouts, the whole-design synthesis and ``make dv-long`` were held to the other six cores, but other builds and tests were not, so the two cores were shared (load average 13 to 20 over the machine). It closed with 953 passed and 0 failed, exit code 0: lint 26 s, elab 57 s, the test step 2,725 s (921 passed), coverage 17 s and mutants 2,013 s, 4,838 s (81 minutes) in all, inside the 120-minute limit with 39 minutes spare.

Commit 6671569, whose RTL is that of the tree with the mends of design review R57 to R65 (later commits add the clock-step mends R66 and R67 and two CI tests of about 70 s of CPU together), ran from a clean clone with an empty ``HOME`` pinned to cores 0 and 1, with every other process of the machine moved to the other six cores (two layouts and the builds and simulations of other branches, load average 8 to 22). It closed with 1,096 passed and 0 failed, exit code 0: lint 10 s, elab 15 s, the test step 3,431 s (1,064 passed), coverage 25 s (98.6% of lines, 97.8% of branches) and mutants 1,868 s (29 rows), 5,349 s (89 minutes) in all, inside the 120-minute limit with 31 minutes spare.

The tree with the fix of R47 (commit 37a63a2, whose later commits change documents and the gate-level scripts only) ran from a clean clone with an empty ``HOME`` on all eight cores, beside the whole-design synthesis, a gate-level simulation and, from its 21st minute, one to three layouts. It closed with 957 passed and 0 failed, exit code 0: lint 14 s, elab 17 s, the test step 2,127 s (925 passed, the four new scheduler cases among them), coverage 10 s (99.1% of lines, 98.0% of branches) and mutants 995 s (29 rows passed, rows 1 and 24 by their proofs, row 28 waived), 3,163 s in all. It was not repeated pinned to two cores.

Every time-out is set from these runs. A test or proof that runs out of its time fails, as a failure would. The run used the time-outs of the commit it cloned, 3,600 s for ``make dv-test`` and 600 s for one top-level test. ``clock_reversal_4k`` came within 20 s of the latter, so both were raised afterwards to the values below.

.. list-table::
   :header-rows: 1

   * - Time-out
     - Value
     - Measured pinned to two cores
   * - ``make dv-test`` (``scripts/run_tests.py``)
     - 4,500 s
     - 2,890 s
   * - any other target of ``make test``
     - 1,800 s
     - 651 s (``test-common``), 141 s for the ten proofs
   * - one top-level CI test (``scripts/run_dv.py``)
     - 1,200 s
     - 580 s (``clock_reversal_4k``)
   * - one proof (``formal/formal.mk``)
     - 900 s
     - 40 s (``jdb_fft_sched_bmc``), and more than 240 s when the cores were busier
   * - one unit test in a mutant copy (``scripts/mutants.py``)
     - 1,800 s
     - not timed per row in this run (``test-common``, the slowest unit test, took 651 s in ``make test``)
   * - the top-level mutant test, with its model build
     - 2,700 s
     - not timed per row in this run (row 14 and its first run on the unchanged sources both ended within 22 minutes of the step's start)
   * - one mutant proof
     - 1,800 s
     - 245 s for ``make prove-mutant-01`` run alone, unpinned, on the loaded machine

Mutants
-------

``dv/mutants/table.csv`` lists one-line faults planted on lines drawn with ``shuf`` across the units by ``scripts/mutants.py``. These are deliberate test bugs, applied to a copy of the sources and never to the product. Each row gives the old text, the new text and the test expected to catch it.

``make mutants`` first runs each test on the unchanged sources and records what it reports as failing, which is empty except for the acquisition cases on the known-issues list. A mutant is killed only by a failure, an assertion or a watchdog that this first run did not show. Row 14 changes ``jdb_out`` and has no unit test, so its test is ``dv-small-e2e_4k_cp192``: the copy is built as the small top-level model without coverage, and ``e2e_4k_cp192`` runs on it. A row whose test ``make mutants`` does not run fails the run.

A surviving row is closed either by a proof named in ``dv/mutants/proofs.txt``, which ``make mutants`` runs for that row and which must reach its ``PASS`` line, or by a waiver with its reason in ``dv/mutants/waivers.txt``. ``make prove-mutant-N`` runs eqy on the module that row N changes, the mutant against the committed sources. Row 1 has its own proof, ``make prove-mutant-01``, because two of its pair registers are equal only from a reset, which eqy cannot assume. There eqy proves every other partition and a PDR proof of both copies from one reset closes the two pair registers. Row 24 is closed by ``make prove-mutant-24`` (all 175 partitions of ``jdb_lock_trial``), and its waiver is gone. For row 28, ``make prove-mutant-28`` proves 386 of the 387 partitions of ``jdb_fft_inbuf`` and fails on ``rd_words_left_r``, whose reset value is the mutation, so row 28 keeps its waiver.

In the last full run, of 31 rows, 28 were killed (row 14 among them), rows 1 and 24 were closed by their proofs and row 28 by its waiver. Row 33 has since left the table, because the loop's earlier pull-in removed its line, so 30 rows remain. On the final tree ``make mutants`` closed with 29 passed and 0 failed: 27 rows killed (row 14 by ``e2e_4k_cp192``), rows 1 and 24 proved, and row 28 waived. Rows 35 and 36 were drawn to replace row 9, whose line the split of the acquisition removed, and each needed a sharper unit check to be killed.

Layout
------

``make pnr`` places and routes the design one layout at a time through the stock OpenROAD flow scripts on ASAP7, from synthesis to detailed route. Every layout uses the one configuration ``syn/config.mk``, which takes the module as ``JDB_TOP`` and the layout's name as ``JDB_LAYOUT``, and the one constraint file ``syn/constraint.sdc``. Every unit is clocked by ``i_clk``, so the constraints apply unchanged: a 2,441 ps clock and, on every other port, a budget of 610 ps (maximum) and 49 ps (minimum, outputs) from the neighbouring unit's flop, with the neighbours' clock tree latency of 240 ps added on both sides (inputs: 850 ps maximum and 240 ps minimum; outputs: 370 ps maximum and -191 ps minimum). The flow runs with ``NUM_CORES=2``, and each layout has its own folder under ``build/pnr``. The table of the last run is also written to ``build/pnr/pnr_summary.txt``.

The layout plan (``syn/pnr_plan.mk``, listed per unit in the README) puts every cell of the design in exactly one layout. A unit below about 40,000 cells in ``make unit-timing`` is laid out whole. A larger unit is laid out by parts: each submodule named in its ``PNR_SHELL_<unit>`` alone, and the unit's own logic as a shell, in which those submodules are black boxes whose pins become ports (``syn/pnr_shell.tcl``). For example, ``jdb_acq`` is laid out as ``jdb_acq_corr``, ``jdb_acq_metric``, ``jdb_acq_refine``, ``jdb_acq_report``, two layouts of ``jdb_acq_run`` (``LAG`` of 4,096 and 8,192, as its two instances) and a shell of 1,010 cells. A layout takes the parameters of its instance (``PNR_PARAMS_<layout>``), and a module with two differently parameterized instances gets a second layout name (``PNR_MODULE_<layout>``). The half-band filter and the Farrow resampler keep their datapath in a module of one rail, instantiated for I and for Q with the same parameters, so ``jdb_halfband`` is laid out as ``jdb_halfband_rail`` (26,226 cells, one layout for both rails) and a shell of 52 cells, and ``jdb_resampler`` as ``jdb_half_phase`` (7,684), ``jdb_farrow_rail`` (20,404) and a shell of 1,253 cells. The estimator's smoothing is laid out as ``jdb_chest_smooth_taps`` (18,646 cells, eight taps, one layout for its four instances), ``jdb_chest_smooth_lane`` (5,928, one layout for both lanes) and its shell (8,756 and 4,554 in its reciprocal). Each split was checked against the module before it, cycle for cycle in Verilator on random input with random resets (34 million cycles for the two filters, four seeds of 2 million for the smoothing), with no mismatch, and by eqy, which proved all 463 and 524 partitions of the half-band filter and the resampler and 884 of the 889 of the smoothing. The five others are four registers that the proof script matched without a one-to-one partner (the sign bits beside tap 16 and the lanes' copies of the mantissa register) and the unchanged reciprocal, whose proof was stopped after 12 minutes. The unit tests and the beat digest of ``e2e_4k_cp192`` are unchanged. The deep RAM wrappers cut out of the RAM-less layouts are laid out alone with their macros (``PNR_DEEP_RAMS``): the input buffer's (six macros), one symbol bank's (four) and the delay lines of the first four FFT stages. ``jdb_rx_top`` has no cells of its own. The shell of ``jdb_channel`` holds its own logic (about 570 cells) and a buffer on each of the 7,416 net bits that run between two of its units, as does any shell for the nets between its cut-out submodules. The cells of each module with the hierarchy kept come from ``syn/unit_hier.sh``. No optimization crosses a module boundary there, so a unit's parts add up to more than its flat count (80,240 against 59,647 for ``jdb_acq``).

Seven settings differ from a plain run of the flow:

* Die size. The flow sizes the die from the cell area at 40% utilization, which leaves too little edge for the ports of the small control units (``jdb_chan_ctrl`` has 543 port bits, mostly map table entries) and too little height for a ``fakeram7_2048x39`` macro (166.6 µm) in a small unit. ``syn/pnr_summary.py`` lowers the utilization until the core edge needs no more than six pins per micron and the macros fit in rows with their halos and a tenth to spare, for example to 5.2% for ``jdb_chan_ctrl`` and 37.8% for ``jdb_reorder``.
* Macro halo. The configuration keeps the 2 µm halo, but a layout with ``fakeram7_2048x39`` macros takes 5 µm, for the macro placement described below.
* Port delays. Every port of a unit faces a flop of another unit, which in the whole design hangs on the same balanced clock tree as the unit's own flops and macros. The constraints therefore add the tree's latency to all four port delays, so a unit is neither charged for it on the hold side of its inputs nor credited with it on the setup side of its outputs alone. The figure is the earliest flop clock of the tree that CTS built for ``jdb_reorder`` at BC (244 ps, below), rounded down to 240 ps, and it is used at WC as well, where the tree is about 160 ps later. The early figure is the safe one for hold on both sides, and the setup slack at the ports is several times that difference. An earlier set counted the 240 ps on the input minimum only, and before that every delay came from an ideal clock, which asked for hold buffers on nearly every input path of a unit with macros.
* Hold buffer budget. ``syn/pnr_hold.tcl`` raises the resizer's hold buffer budget to 100% of the instances before CTS and global route, because the skew between the flops and the macro clock pins of one unit can still need many buffers.
* Hold margin. The flow repairs hold against wire estimates and by default with no margin. The first run of ``jdb_pilot_lock`` routed cleanly but missed hold at BC by 3.4 ps (0.1 ps with the BC libraries alone), on the path from the flop ``add_class_r[5]`` of ``jdb_lock_sp`` to the write address of a ``fakeregfile_128x64`` macro, whose hold time is 50 ps. The register drives the macro's write address directly, as a RAM write port should be driven, so the fix belongs to the flow. With the 240 ps on the output minimum, an output port needs about 120 ps of hold buffers in a unit whose own tree is short, and the routed wires took back up to 25 ps of a 20 ps margin (``jdb_half_phase`` -4.9 ps, ``jdb_fft_inbuf_logic`` -6.2 ps and ``jdb_regs`` -2.3 ps at BC). ``syn/config.mk`` now sets ``HOLD_SLACK_MARGIN`` to 40 ps.
* Shell clock pins. In a shell the flow's port buffering put a buffer on the clock pin of each cut-out submodule, which had become an output port, and CTS then found the clock net already buffered and built no tree (flops of ``jdb_fft_inbuf_logic`` clocked from 94 to 426 ps, hold -282 ps). ``syn/pnr_shell.tcl`` leaves those clock pins unconnected, since in the whole design the submodule hangs on the same tree.
* Units with deep RAM macros. With ``fakeram7_2048x39`` macros in the layout, the detailed router of ``jdb_reorder`` grew by about 0.6 GB a minute in its first pass and passed 10 GB at a fifth of it, twice (below). These units are laid out without the macros (``PNR_DEEP_LOGIC`` in the plan): the RAM wrapper, or the FFT's delay line around it, is cut out to ports like a submodule of a shell. Nearly every RAM output bit then needs hold buffers for the output minimum, about two per bit, and at 40% the detailed placer could not fit them beside the pins, so these layouts get a die at 20%. The wrappers' own cells (bank decode, read-data hold and the multiplexers around the macros) are then in no layout, so the units with deep RAM macros still have no routed result as a whole (Known issues).

After route, ``syn/pnr_report.tcl`` extracts the wires with OpenRCX, counts the cells, macros and signal nets that have no wire, reports the clock insertion delay at both corners, and reads the worst setup and hold slack at the WC (slow) and BC (fast) corners together, as the flow sets them up. With both corners loaded, OpenSTA warns that the XOR, XNOR and half-adder arcs of the fast library do not match those of the slow one, so ``syn/pnr_corner.tcl`` times each corner again with only its own libraries. Each slack in the table is the worse of the two runs. The violation count is read from the router's log and must equal the number of entries in its DRC report. A layout fails on an unrouted net, a router violation, a negative slack, or a report line that is missing or cannot be parsed, and ``make pnr`` then fails.

``jdb_reorder`` and ``jdb_fft_inbuf`` were the two units that had not routed. The first run of ``jdb_reorder`` stopped in CTS when the resizer reached its default budget of hold buffers (20% of the instances) with 787 endpoints still failing, and ``jdb_fft_inbuf`` was stopped by hand after 20 minutes of detailed route, when the router's first pass had left 1,080 violations (mostly M2 end-of-line keep-out, spacing and shorts on M2 and M3) and had taken 10 GB. Two causes were found:

* Hold. Without hold repair, the clock tree that CTS builds for ``jdb_reorder`` reaches its flops from 244 ps and its macro clock pins at up to 445 ps at BC (407 to 517 ps over all sinks at WC). On the worst hold path the last wire, from a clock buffer to the clock pin in the corner of a 166.6 µm macro, takes 275 ps. With the 49 ps input minimum, 800 endpoints were within 20 ps of a hold violation at BC (389 macro pins and 411 flops), and 544 with the 240 ps minimum (372 macro pins and 172 flops). So the new input minimum removes most of the input paths, and the macro pins, which are driven by the unit's own flops, still need buffers for the skew of the tree.
* Macro placement. With a 2 µm halo the macro placer set the six ``fakeram7_2048x39`` macros of ``jdb_fft_inbuf`` side by side in two groups of three, and four of them had their pin edge against the back of the next macro across a 4 µm slot with no cell rows (six of eight in ``jdb_reorder``). Every net of those 92 pins had to leave through the slot, next to the 2,008 hold buffers of that run. A 5 µm halo leaves a 10 µm channel with cell rows.

Before the RAM-less layouts, ``jdb_reorder`` and ``jdb_fft_inbuf`` were run twice with their macros and passed global route with no overflow and no setup or hold violation on wire estimates (+308.3 and +848.9 ps setup at WC). Both times the router of ``jdb_reorder`` grew by 0.4 to 0.6 GB a minute in its first pass and was stopped at 9.9 and 10.2 GB, at 10% and 20% of the pass, with 0 violations so far. A rerun of the detailed route alone without the maze log grew the same way (3.76 GB at 10% and 9.73 GB at 20%), so the log is not the cause. Why the router's memory grows like this has not been found. The shell of ``jdb_resampler``, which has no macro, grew the same way (9.7 GB at 30% of its first pass, 1,157 violations), and was stopped.

The runs of the present queue (``make pnr`` one layout at a time at ``PNR_CORES=2``, three to four side by side beside other work) are below, every run of each layout in order. The RTL of the units that the path search, the wrapping delay, the acquisition fixes and the reset of the arithmetic valid chains changed was laid out at cdbba2c. Every other layout ran on e179579, and its synthesized logic is the same in the final RTL, whose changes to those units are in assertions only. A run stopped by the memory guard, which ends the largest detailed route when the machine's available memory falls below 1.5 GB, is no attempt at the layout. The hold margin is that of the configuration at the time of the run. The last thirteen rows are of the release queue, which ran from the commit given with each row, three layouts side by side beside the whole-design synthesis, the unit netlists of ``make gate-units-dv`` and a CI run. Of the units those rows name, only ``jdb_loop`` changed its logic after 3129996, with the alignment fix of the design review's R45 and a reset on its scan index. The commits after a37ee4c change names, comments, register layouts as structs and assertions, and an equivalence check of each changed control and map module against its earlier source passed. The rows after those ran in a later part of the queue, three side by side from the commit given with each row, beside the whole-design synthesis of the final RTL, ``make dv-long`` and a CI run pinned to two cores. ``jdb_map_stream`` ran again after the reset of its bank register, and the second run of ``jdb_map_phase`` repaired hold with a 100 ps margin (``PNR_HOLD_MARGIN_jdb_map_phase`` in ``syn/pnr_plan.mk``), because in its first run the routed wires took about 54 ps of the hold buffers that the resizer had placed on its residue outputs against global-route estimates.

.. list-table:: Layouts of this tree (``make pnr``, slack in ps)
   :header-rows: 1

   * - Layout
     - Run, hold margin
     - Cells
     - Macros
     - Router violations
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Minutes
     - Result
   * - ``jdb_half_phase``
     - 1, 20 ps
     - 9,516
     - 0
     - 0
     - +905.3
     - +55.8
     - +1,383.2
     - -4.9
     - 40.5
     - FAIL: negative hold BC slack
   * - ``jdb_out``
     - 1, 20 ps
     - 2,617
     - 2
     - 0
     - +1,044.9
     - +98.6
     - +1,136.2
     - +7.8
     - 10.7
     - pass
   * - ``jdb_reorder_logic``
     - 1, 20 ps
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - 6.5
     - fail, flow stopped in 5_1_grt: [ERROR DPL-0036] Detailed placement failed.
   * - ``jdb_fft_inbuf_logic``
     - 1, 20 ps
     - 7,679
     - 0
     - 0
     - +375.5
     - -218.9
     - +738.9
     - -282.4
     - 23.9
     - FAIL: negative hold WC slack, negative hold BC slack
   * - ``jdb_regs``
     - 1, 20 ps
     - 15,271
     - 0
     - 0
     - +968.2
     - +95.2
     - +1,092.0
     - -2.3
     - 87.2
     - FAIL: negative hold BC slack
   * - ``jdb_reorder_logic``
     - 2, 20 ps
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - 5.3
     - fail, flow stopped in 5_1_grt: [ERROR DPL-0036] Detailed placement failed.
   * - ``jdb_reorder_logic``
     - 3, 20 ps
     - 3,865
     - 0
     - 0
     - +936.0
     - +66.7
     - +1,083.4
     - +2.2
     - 18.9
     - pass
   * - ``jdb_resampler``
     - 1, 20 ps
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - 62.2
     - fail, flow stopped in 5_2_route: terminated by a signal
   * - ``jdb_half_phase``
     - 2, 40 ps
     - 9,783
     - 0
     - 0
     - +904.7
     - +74.0
     - +1,379.2
     - +16.8
     - 39.7
     - pass
   * - ``jdb_fft_inbuf_logic``
     - 2, 20 ps
     - 5,188
     - 0
     - 0
     - +789.9
     - +95.2
     - +1,015.0
     - -6.2
     - 18.8
     - FAIL: negative hold BC slack
   * - ``jdb_fft_stage0_logic``
     - 1, 20 ps
     - 1,946
     - 0
     - 0
     - +603.5
     - +92.5
     - +921.4
     - +4.5
     - 10.9
     - pass
   * - ``jdb_fft_inbuf_logic``
     - 3, 40 ps
     - 5,700
     - 0
     - 0
     - +720.1
     - +95.0
     - +983.7
     - +12.0
     - 24.6
     - pass
   * - ``jdb_fft_stage_1_logic``
     - 1, 40 ps
     - 1,860
     - 0
     - 0
     - +600.5
     - +94.6
     - +922.5
     - +27.0
     - 9.1
     - pass
   * - ``jdb_fft_stage_2_logic``
     - 1, 40 ps
     - 2,158
     - 0
     - 0
     - +342.0
     - +93.1
     - +792.2
     - +25.4
     - 9.7
     - pass
   * - ``jdb_acq_run``
     - 1, 40 ps
     - 2,905
     - 0
     - 0
     - +704.8
     - +93.6
     - +1,175.7
     - +29.1
     - 12.8
     - pass
   * - ``jdb_fft_stage_3_logic``
     - 1, 40 ps
     - 1,911
     - 0
     - 0
     - +692.2
     - +94.3
     - +963.0
     - +26.9
     - 8.9
     - pass
   * - ``jdb_out``
     - 2, 40 ps
     - 2,768
     - 2
     - 0
     - +1,044.1
     - +98.7
     - +1,135.9
     - +24.3
     - 16.6
     - pass
   * - ``jdb_fft_stage_4``
     - 1, 40 ps
     - 2,776
     - 3
     - 0
     - +809.7
     - +91.9
     - +1,222.4
     - +26.0
     - 15.0
     - pass
   * - ``jdb_reorder_logic``
     - 4, 40 ps
     - 4,359
     - 0
     - 0
     - +892.6
     - +74.0
     - +1,062.5
     - +19.8
     - 18.2
     - pass
   * - ``jdb_acq_report``
     - 1, 40 ps
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - 30.5
     - fail, flow stopped in 5_2_route: terminated by a signal
   * - ``jdb_derotator``
     - 1, 40 ps
     - -
     - -
     - 220
     - -
     - -
     - -
     - -
     - 48.6
     - fail, flow stopped in 5_2_route: terminated by a signal, router DRC report missing, router DRC violations
   * - ``jdb_fft_stage_5``
     - 1, 40 ps
     - 2,666
     - 3
     - 0
     - +1,189.5
     - +92.3
     - +1,410.4
     - +23.3
     - 17.7
     - pass
   * - ``jdb_fft_stage_6``
     - 1, 40 ps
     - 7,080
     - 0
     - 0
     - +826.5
     - +73.2
     - +1,236.7
     - +22.7
     - 35.5
     - pass
   * - ``jdb_acq_refine``
     - 1, 40 ps
     - 11,777
     - 0
     - 0
     - +474.9
     - +85.8
     - +963.9
     - +16.4
     - 44.5
     - pass
   * - ``jdb_fft_stage_7``
     - 1, 40 ps
     - 4,220
     - 0
     - 0
     - +1,122.0
     - +81.9
     - +1,374.3
     - +19.5
     - 20.8
     - pass
   * - ``jdb_fft_stage_8``
     - 1, 40 ps
     - 3,140
     - 0
     - 0
     - +755.1
     - +85.7
     - +1,188.1
     - +21.9
     - 12.6
     - pass
   * - ``jdb_fft_stage_9``
     - 1, 40 ps
     - 2,311
     - 0
     - 0
     - +1,152.8
     - +86.5
     - +1,385.3
     - +22.9
     - 9.1
     - pass
   * - ``jdb_chan_ctrl``
     - 1, 40 ps, 3129996
     - 761
     - 0
     - 0
     - +946.1
     - +96.4
     - +1,089.4
     - +34.4
     - 6.9
     - pass
   * - ``jdb_align_trust``
     - 1, 40 ps, 885fcc7
     - 5,435
     - 0
     - 0
     - +273.4
     - +94.8
     - +972.2
     - +34.1
     - 42.8
     - pass
   * - ``jdb_regs``
     - 2, 40 ps, 3129996
     - -
     - -
     - 3,372 so far
     - -
     - -
     - -
     - -
     - 97.6
     - stopped by the memory guard in detailed route, no attempt
   * - ``jdb_loop``
     - 1, 40 ps, 3129996
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - 100.6
     - stopped by the memory guard in detailed route, no attempt
   * - ``jdb_align_term_fine``
     - 1, 40 ps, a37ee4c
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - 35.6
     - stopped by the memory guard in detailed route, no attempt
   * - ``jdb_align_solve``
     - 1, 40 ps, a37ee4c
     - -
     - -
     - 4,256 so far
     - -
     - -
     - -
     - -
     - 70.3
     - stopped by the memory guard in detailed route, no attempt
   * - ``jdb_align_term_nested``
     - 1, 40 ps, 74c5665
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - 33.0
     - stopped by the memory guard in detailed route, no attempt
   * - ``jdb_fft_sched``
     - 1, 40 ps, fb9f367
     - 1,627
     - 0
     - 0
     - +784.0
     - +99.6
     - +1,010.4
     - +29.8
     - 11.3
     - pass
   * - ``jdb_map_expand``
     - 1, 40 ps, fb9f367
     - 1,513
     - 0
     - 0
     - +49.6
     - +78.1
     - +659.5
     - +30.7
     - 12.6
     - pass
   * - ``jdb_window``
     - 1, 40 ps, fb9f367
     - 2,740
     - 0
     - 0
     - +993.8
     - +102.3
     - +1,311.4
     - +28.2
     - 17.6
     - pass
   * - ``jdb_fft_tagq``
     - 1, 40 ps, 0b1866b
     - 1,781
     - 0
     - 0
     - +993.2
     - +104.1
     - +1,114.6
     - +29.2
     - 12.7
     - pass
   * - ``jdb_map_stream``
     - 1, 40 ps, 0b1866b
     - 2,176
     - 0
     - 0
     - +784.2
     - +80.9
     - +975.5
     - +30.8
     - 16.8
     - pass
   * - ``jdb_map_phase``
     - 1, 40 ps, 3c22969
     - 1,974
     - 0
     - 0
     - +758.7
     - +104.3
     - +1,194.2
     - -38.4
     - 16.1
     - FAIL: negative hold BC slack
   * - ``jdb_acq_run``
     - 2, 40 ps, c8990a4
     - 2,597
     - 0
     - 0
     - +478.2
     - +98.2
     - +1,057.7
     - +30.6
     - 36.0
     - pass
   * - ``jdb_acq_run_8k``
     - 1, 40 ps, c8990a4
     - 2,858
     - 0
     - 0
     - +655.1
     - +98.3
     - +1,145.1
     - +29.8
     - 40.2
     - pass
   * - ``jdb_map_stream``
     - 2, 40 ps, dd8fa0e
     - 2,136
     - 0
     - 0
     - +839.8
     - +89.9
     - +1,034.0
     - +27.0
     - 30.9
     - pass
   * - ``jdb_map_phase``
     - 2, 100 ps, 98605c7
     - 2,472
     - 0
     - 0
     - +713.7
     - +199.7
     - +1,171.9
     - +86.4
     - 33.4
     - pass
   * - ``jdb_derotator``
     - 2, 40 ps, c8990a4
     - 17,236
     - 0
     - 0
     - +321.7
     - +94.0
     - +1,004.4
     - +16.4
     - 142.7
     - pass
   * - ``jdb_acq_report``
     - 2, 40 ps, faf35dd
     - 22,271
     - 0
     - 0
     - +573.0
     - +92.2
     - +1,147.5
     - +9.4
     - 110.0
     - pass
   * - ``jdb_cordic_vec``
     - 1, 40 ps, faf35dd
     - 13,659
     - 0
     - 0
     - +603.8
     - +104.9
     - +1,390.5
     - +22.6
     - 77.6
     - pass
   * - ``jdb_cmult_track``
     - 1, 40 ps, 8a95ffe
     - 11,472
     - 0
     - 0
     - +187.3
     - +104.0
     - +924.9
     - +22.8
     - 44.5
     - pass
   * - ``jdb_reorder_logic``
     - 5, 40 ps, 54a19b4
     - 4,498
     - 0
     - 0
     - +889.8
     - +87.1
     - +1,064.0
     - +21.1
     - 28.9
     - pass
   * - ``jdb_fft_delay_2``
     - 1, 40 ps, 8a95ffe
     - 1,226
     - 2
     - 0
     - +1,554.7
     - +69.4
     - +1,604.8
     - +9.8
     - 46.9
     - pass
   * - ``jdb_fft_sched``
     - 2, 40 ps, 54a19b4
     - 1,614
     - 0
     - 0
     - +745.7
     - +119.7
     - +992.9
     - +25.8
     - 7.8
     - pass
   * - ``jdb_acq_run_8k``
     - 2, 40 ps, 54a19b4
     - 2,923
     - 0
     - 0
     - +611.3
     - +98.1
     - +1,116.4
     - +25.5
     - 10.0
     - pass
   * - ``jdb_window``
     - 2, 40 ps, 54a19b4
     - 2,758
     - 0
     - 0
     - +960.9
     - +98.2
     - +1,293.5
     - +10.1
     - 9.8
     - pass
   * - ``jdb_halfband``
     - 1, 40 ps, 54a19b4
     - 68
     - 0
     - 0
     - +1,125.3
     - +48.8
     - +1,174.9
     - -69.5
     - 4.4
     - FAIL: negative hold BC slack
   * - ``jdb_acq_run``
     - 3, 40 ps, 54a19b4
     - 2,912
     - 0
     - 0
     - +624.6
     - +98.6
     - +1,135.9
     - +24.5
     - 10.5
     - pass
   * - ``jdb_map_stream``
     - 3, 40 ps, 54a19b4
     - 2,187
     - 0
     - 0
     - +872.2
     - +80.7
     - +1,041.3
     - +27.0
     - 9.4
     - pass
   * - ``jdb_map_expand``
     - 2, 40 ps, 54a19b4
     - 1,506
     - 0
     - 0
     - +55.4
     - +80.0
     - +663.4
     - +27.8
     - 8.8
     - pass
   * - ``jdb_fft_stage_10``
     - 1, 40 ps, 5b234b6
     - 2,188
     - 0
     - 0
     - +786.2
     - +86.5
     - +1,212.1
     - +28.2
     - 19.7
     - pass
   * - ``jdb_pilot_lock``
     - 1, 40 ps, 5b234b6
     - 19,809
     - 2
     - 0
     - +347.8
     - +77.7
     - +920.2
     - +14.6
     - 119.5
     - pass
   * - ``jdb_fft_twiddle_13``
     - 1, 40 ps, 5b234b6
     - 16,456
     - 0
     - 0
     - +176.5
     - +84.0
     - +892.1
     - +15.6
     - 96.2
     - pass
   * - ``jdb_halfband``
     - 2, 40 ps, 8a8f4c1, die at 20%
     - 69
     - 0
     - 0
     - +1,125.5
     - +48.8
     - +1,175.2
     - -69.8
     - 4.2
     - FAIL: negative hold BC slack
   * - ``jdb_fft_stage_11``
     - 1, 40 ps, 8a8f4c1
     - 1,923
     - 0
     - 0
     - +1,142.3
     - +91.8
     - +1,373.0
     - +26.0
     - 10.1
     - pass
   * - ``jdb_fft_twiddle_12``
     - 1, 40 ps, 8a8f4c1
     - 15,302
     - 0
     - 0
     - +190.3
     - +88.1
     - +933.9
     - +15.8
     - 59.1
     - pass
   * - ``jdb_fft_stage_12``
     - 1, 40 ps, 8a8f4c1
     - 2,011
     - 0
     - 0
     - +815.9
     - +96.0
     - +1,227.0
     - +26.1
     - 11.2
     - pass
   * - ``jdb_fft_twiddle_10``
     - 1, 40 ps, dd66b9e
     - 14,820
     - 0
     - 0
     - +276.8
     - +83.5
     - +969.2
     - +16.6
     - 81.3
     - pass
   * - ``jdb_chan_ctrl``
     - 2, 40 ps, 06d0a9a
     - 768
     - 0
     - 0
     - +855.2
     - +91.0
     - +1,036.4
     - +32.0
     - 5.5
     - pass
   * - ``jdb_map_phase``
     - 3, 100 ps, 06d0a9a
     - 2,510
     - 0
     - 0
     - +717.9
     - +170.4
     - +1,179.0
     - +84.2
     - 30.9
     - pass
   * - ``jdb_halfband_rail``
     - 1, 40 ps, dd66b9e
     - 27,027
     - 0
     - 0
     - +1,006.5
     - +84.6
     - +1,309.9
     - +10.7
     - 140.3
     - pass
   * - ``jdb_acq_run``
     - 4, 40 ps, 06d0a9a
     - 2,791
     - 0
     - 0
     - +663.6
     - +99.2
     - +1,149.4
     - -24.2
     - 15.1
     - FAIL: negative hold BC slack
   * - ``jdb_acq_run_8k``
     - 3, 40 ps, 06d0a9a
     - 2,921
     - 0
     - 0
     - +594.0
     - +96.4
     - +1,115.3
     - +24.5
     - 8.6
     - pass
   * - ``jdb_acq_run``
     - 5, 100 ps, b94cb27
     - 4,106
     - 0
     - 0
     - +629.4
     - +178.6
     - +1,132.0
     - +88.1
     - 20.4
     - pass
   * - ``jdb_halfband``
     - 3, 40 ps, b94cb27
     - 67
     - 0
     - 0
     - +1,145.1
     - +48.8
     - +1,184.2
     - +38.5
     - 3.8
     - pass
   * - ``jdb_resampler``
     - 2, 40 ps, b94cb27
     - 2,509
     - 0
     - 0
     - +946.3
     - +48.8
     - +1,164.9
     - +29.2
     - 6.9
     - pass
   * - ``jdb_acq_refine``
     - 2, 40 ps, fdb9ae7
     - 13,853
     - 0
     - 0
     - +511.4
     - +81.2
     - +965.5
     - +14.6
     - 42.5
     - pass
   * - ``jdb_pilot_lock``
     - 2, 40 ps, fdb9ae7
     - 20,204
     - 2
     - 0
     - +286.9
     - +72.1
     - +904.5
     - +18.7
     - 35.6
     - pass
   * - ``jdb_cp_track``
     - 1, 40 ps, 06d0a9a
     - 25,899
     - 0
     - 0
     - +284.9
     - +79.4
     - +992.8
     - +4.8
     - 51.5 + 0.2
     - pass
   * - ``jdb_eq``
     - 1, 40 ps, 5a69d3c
     - 31,576
     - 0
     - 0
     - +208.5
     - +73.4
     - +934.1
     - +15.8
     - 97.6
     - pass
   * - ``jdb_chest_smooth``
     - 1, 40 ps, 305adab
     - 22,408
     - 0
     - 0
     - +752.7
     - +48.8
     - +1,220.5
     - +4.5
     - 24.7
     - pass
   * - ``jdb_chest``
     - 1, 40 ps, 305adab
     - 26,491
     - 8
     - 0
     - -38.3
     - +48.8
     - +855.2
     - +7.9
     - 21.5 + 24.4
     - FAIL: negative setup WC slack
   * - ``jdb_acq_run``
     - 6, 100 ps, 0df03bf
     - 4,196
     - 0
     - 0
     - +512.3
     - +160.1
     - +1,084.5
     - +84.5
     - 6.4
     - pass
   * - ``jdb_acq_run_8k``
     - 4, 40 ps, 0df03bf
     - 2,925
     - 0
     - 0
     - +631.2
     - +98.1
     - +1,129.3
     - +23.9
     - 6.3
     - pass
   * - ``jdb_channel``
     - 1, 40 ps, 305adab
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - 9.3
     - stopped in detailed route at 12.5 GB to leave the machine to the estimator, no attempt
   * - ``jdb_chest_update``
     - 1, 40 ps, 305adab
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - 17.0
     - stopped by the memory guard in detailed route, no attempt
   * - ``jdb_loop``
     - 2, 40 ps, 305adab
     - 39,901
     - 0
     - 0
     - +14.1
     - +80.2
     - +631.3
     - +6.4
     - 45.8
     - pass
   * - ``jdb_chest``
     - 2, 40 ps, ba21fe2
     - 25,892
     - 8
     - 0
     - +377.1
     - +48.8
     - +749.2
     - +7.5
     - 34.1
     - pass
   * - ``jdb_chest_update``
     - 2, 40 ps, 305adab
     - 27,211
     - 0
     - 0
     - +149.7
     - +48.8
     - +911.6
     - +2.4
     - 34.7
     - pass
   * - ``jdb_channel``
     - 2, 40 ps, ba21fe2
     - 9,631
     - 0
     - 0
     - +319.1
     - +48.8
     - +715.9
     - +48.8
     - 35.0
     - pass
   * - ``jdb_eq_derot``
     - 1, 40 ps, 6383cee
     - 21,696
     - 0
     - 0
     - +501.9
     - +72.9
     - +1,100.2
     - +11.7
     - 27.8
     - pass
   * - ``jdb_map``
     - 1, 40 ps, 6383cee
     - 48,477
     - 4
     - 0
     - +185.2
     - +48.8
     - +622.5
     - +26.7
     - 88.2
     - pass
   * - ``jdb_align_search``
     - 1, 40 ps, 6383cee
     - 65,401
     - 0
     - 0
     - +468.5
     - +69.9
     - +1,395.8
     - +35.9
     - 107.5
     - pass
   * - ``jdb_farrow_rail``
     - 1, 40 ps, 6383cee
     - 21,408
     - 0
     - 0
     - +275.8
     - +71.6
     - +978.1
     - +15.7
     - 29.1
     - pass
   * - ``jdb_chest_smooth_taps``
     - 1, 40 ps, f8a1b35
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - stopped in detailed route to leave the memory to ``jdb_align_search``, no attempt
   * - ``jdb_chest_smooth_taps``
     - 2, 40 ps, f8a1b35
     - 18,142
     - 0
     - 0
     - +135.7
     - +106.5
     - +903.0
     - +13.3
     - 18.3
     - pass
   * - ``jdb_chest_smooth_lane``
     - 1, 40 ps, f8a1b35
     - 6,336
     - 0
     - 0
     - +286.8
     - +48.8
     - +970.4
     - +30.4
     - 11.6
     - pass

The last twelve rows ran in this tree's queue, two layouts side by side at ``PNR_CORES=3`` beside other builds and two CI runs, each from the commit given. The RTL of ``jdb_acq_report``, ``jdb_cordic_vec``, ``jdb_cmult_track`` and ``jdb_fft_delay`` is unchanged in the final tree, and ``jdb_reorder_logic``, ``jdb_fft_sched``, ``jdb_acq_run_8k``, ``jdb_window``, the half-band shell, ``jdb_acq_run``, ``jdb_map_stream`` and ``jdb_map_expand`` ran on the final RTL. The routed netlists of the passing layouts other than ``jdb_fft_delay_2`` pass ``make gate-x GATE_STAGE=route``. ``jdb_fft_delay_2`` has no control output, so the X check does not apply to it and stops with "no control output". The shell of ``jdb_halfband`` (68 cells, its two rails cut out) missed hold by 66.9 ps at BC on ``o_valid``, a flop driving an output port through three hold buffers, because the resizer stopped with "unable to repair all hold checks within margin". Its clock tree reaches the flop after 29 ps, where the port delays assume the latency of a whole unit, so a shell this small needs more delay on its flop-to-port paths than the resizer placed. This was its first attempt.

The seven rows after those ran in the next part of the queue, two layouts side by side at ``PNR_CORES=3`` beside the helpers' builds and two CI runs, from 5b234b6 and 8a8f4c1 (the same RTL). ``jdb_fft_stage_10`` to ``jdb_fft_stage_12``, ``jdb_fft_twiddle_12``, ``jdb_fft_twiddle_13`` and ``jdb_pilot_lock`` pass, and their routed netlists pass ``make gate-x GATE_STAGE=route``. Their logic is that of the final tree, whose changes to ``jdb_pilot_lock`` are a named width of the same value and assertions. The detailed router of ``jdb_pilot_lock`` grew to 5.4 GB in its first pass and did not grow further. The second run of the half-band shell, on a die at 20% instead of 40%, missed hold by the same 69.8 ps on ``o_valid``, so the die size was not the cause, and the setting was taken out again. The resizer placed one to three hold buffers in each of its two repairs and then stopped with "unable to repair all hold checks within margin". In the final tree the shell no longer drives ``o_valid`` from a flop of its own: each half-band rail carries its valid beside its own stages, and the shell passes it through, so the path of both failed runs is gone. The shell and the rail have not been laid out again with that change.

``jdb_fft_delay_2`` is the first layout of a ``fakeram7_2048x39`` wrapper with its macros, the delay line of FFT stage 2 (two macros, 512 words of two samples). Its detailed router peaked at 3.6 GB and took 35 minutes over its passes, with no growth of the kind seen in ``jdb_reorder`` with its eight macros (0.4 to 0.6 GB a minute), so the growth does not come from the macros as such. The experiment on its cause (thread count, utilization, hold buffers and pin layers, one at a time on ``jdb_reorder``) has not been run.

The seven rows after those ran in the queue of the tree with the mends of design review R57 to R65, two layouts side by side at ``PNR_CORES=3`` beside the builds and top-level runs of those mends, from the commit given with each row. ``jdb_fft_twiddle_10`` and ``jdb_halfband_rail`` ran from dd66b9e, and their RTL is unchanged in the final tree. ``jdb_chan_ctrl`` (with the global reset ANDed into the datapath reset), ``jdb_map_phase`` and both ``jdb_acq_run`` layouts ran from 06d0a9a, whose logic of these units is that of the final tree. ``jdb_acq_run`` missed hold at BC by 24.2 ps on ``o_prefix``, a flop that drives an output port on a short clock tree, the path for which ``jdb_map_phase`` needs its 100 ps margin, so it repairs hold with the same margin now (``PNR_HOLD_MARGIN_jdb_acq_run``), and its second run on the final RTL, from b94cb27, passes. The routed netlists of the six passing layouts pass ``make gate-x GATE_STAGE=route``.

The last six rows finished in the same queue. The half-band and resampler shells (from b94cb27) and ``jdb_acq_refine`` and ``jdb_pilot_lock`` (from fdb9ae7) ran on the final logic of those units, and all four pass. The half-band shell now passes the rails' valid through, and its hold at BC is +38.5 ps where its two earlier runs missed by 66.9 and 69.8 ps. ``jdb_cp_track``, the shell with the level walk of its weights, ran from 06d0a9a, whose logic of the unit is final. Its flow was terminated after detailed route had written its database (51.5 minutes), and the fill cells, extraction and reports of both corners were then run from that database (0.2 minutes), which moves no cell or wire. The routed netlists of the five pass ``make gate-x GATE_STAGE=route``. ``jdb_eq`` ran from 5a69d3c with the running noise mean for cells without a noise average of their own (design review R62), whose logic is that of the final tree, and passes at both corners, as does the X check of its routed netlist.

Four runs of the same queue were stopped before their detailed route ended and are no attempt. ``jdb_loop`` from 5a69d3c and the ``jdb_chest_smooth`` shell were stopped (in detailed route and in clock tree synthesis) to free their places for the RTL of design review R66 and R67, ``jdb_loop`` with R66 and R67 but before the trim after the catch-up's mean was held at the start of its detailed route and then stopped, and the ``jdb_chest`` shell with R67 was stopped in the first optimization pass of its detailed route after 62 minutes (2,207 violations at 70% of that pass). That router held 16.9 GB, so the estimator's shell needs the machine to itself, with no second detailed route beside it.

The ten rows after those ran in the next queue, two layouts side by side from the commit given with each row, with one detailed route at a time (a later one held at its start until the running one ended) beside small Verilator builds. The ``jdb_chest`` shell at 305adab routed clean but missed setup at WC by 38.3 ps on the path from ``i_restart_symbol`` through the restart window's subtract and age compare, behind about 370 ps of hold buffers that the direct captures of the same input bits needed. The estimator now registers the loop's restart and skip and judges a pass's restart from its context registers, and the shell's second run passes with +377.1 ps. Its first run was stopped once by the memory guard and resumed from its global route, and both runs of it held 18.6 to 19.0 GB in detailed route at six threads. The ``jdb_channel`` shell's die is sized for its 10,359 port bits (0.3% utilization), its router held 14.1 GB, and it passed in 35.0 minutes alone in detailed route. ``jdb_loop``, ``jdb_chest_update`` and the smoothing's shell ran from 305adab, whose logic of those units is final, and the two run detectors from 0df03bf, with the hold after firm runs only. Every routed netlist of these rows that passes also passes ``make gate-x GATE_STAGE=route``.

The seven rows after those ran in the queue of the tree with the mend of the estimator's noise assertion, two layouts side by side at ``PNR_CORES=2`` or 3 from 6383cee and f8a1b35, whose logic of these units is that of the final tree (the later changes are an assertion, the testbench and documents), with one detailed route at a time beside small Verilator builds and a CI run. The map's shell, ``jdb_eq_derot``, ``jdb_align_search``, ``jdb_farrow_rail``, ``jdb_chest_smooth_taps`` and ``jdb_chest_smooth_lane`` pass at both corners. The detailed routers of the map's shell and of ``jdb_align_search`` peaked at 15.4 and 19.6 GB, and ``jdb_align_search`` was held for 27 minutes early in its detailed route while the map's router ran, which its 107.5 minutes include. The X check first failed on the map shell's routed netlist, with 66 unknown values on ``o_cp_rd_ref`` and ``o_cp_rd_excluded`` alone. These are the reference and exclusion bits of the pass-1 CP read, which come two cycles after ``i_cp_rd_en`` beside the index bus with no flag of their own, and the check counted them as control only because they are one bit wide. They are now named as data (``GATE_X_DATA_jdb_map``), and the routed netlists of the map's shell, ``jdb_eq_derot``, ``jdb_align_search`` and both smoothing parts pass ``make gate-x GATE_STAGE=route``. ``jdb_farrow_rail`` has only its sample bus as output, whose valid the resampler's shell carries, so the X check has no control output to check and stops with "no control output", as for ``jdb_fft_delay_2``. The first run of ``jdb_chest_smooth_taps`` was stopped in detailed route to leave the memory to ``jdb_align_search`` and is no attempt. Its second run resumed from the first run's global route, and its 18.3 minutes are those of the second run alone.

The first two runs of ``jdb_reorder_logic`` stopped in detailed placement, with the 859 hold buffers of its RAM ports at 45% utilization (the second run kept the first run's floorplan), and the first run of ``jdb_fft_inbuf_logic`` had no clock tree (shell clock pins, above). ``jdb_regs`` (87 minutes) and ``jdb_half_phase`` missed hold at BC with the 20 ps margin, and ``jdb_half_phase`` passed at 40 ps. ``jdb_acq_report`` and ``jdb_derotator`` were stopped by the memory guard at 5.3 GB each, in their first pass of detailed route. In the release queue the memory guard stopped five detailed routes (``jdb_regs`` after 98 minutes, ``jdb_loop``, ``jdb_align_solve``, and both window engines), each time while the whole-design synthesis, the unit netlists or the hierarchical Verilator build of ``make gate-units-dv`` held 10 to 18 GB, so none of them counts as an attempt. The routed netlists were checked from X as they finished (`Gate-level checks`_). Every layout of the plan not in the table has not been run on this tree (the README's layout table).

The earlier runs below were made on the RTL of commit 6e25364, before the window alignment, with a 49 ps input minimum, 2 µm halos and the die sized for the ports only. Only the second run of ``jdb_pilot_lock`` had the hold margin. ``jdb_loop``, ``jdb_chan_ctrl``, ``jdb_out`` and ``jdb_regs`` have changed since, and none of these results stands for the present constraints:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Router violations
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Minutes
     - Result
   * - ``jdb_chan_ctrl``
     - 258
     - 0
     - 0
     - +978.7
     - +22.8
     - +1,105.2
     - +33.7
     - 2.0
     - pass
   * - ``jdb_fft_sched``
     - 1,076
     - 0
     - 0
     - +919.1
     - +5.2
     - +1,068.1
     - +24.8
     - 3.6
     - pass
   * - ``jdb_window``
     - 1,875
     - 0
     - 0
     - +1,231.3
     - +5.2
     - +1,550.5
     - +20.3
     - 7.8
     - pass
   * - ``jdb_reorder``
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - 3.3
     - stopped in CTS, hold buffer budget reached
   * - ``jdb_out``
     - 2,521
     - 2
     - 0
     - +1,310.1
     - +10.6
     - +1,583.6
     - +4.0
     - 8.7
     - pass
   * - ``jdb_fft_inbuf``
     - -
     - -
     - 1,080
     - -
     - -
     - -
     - -
     - 24.5
     - stopped by hand in detailed route
   * - ``jdb_regs``
     - 13,209
     - 0
     - 0
     - +835.3
     - +29.8
     - +1,035.9
     - +22.1
     - 28.8
     - pass
   * - ``jdb_derotator``
     - 18,775
     - 0
     - 0
     - +662.0
     - +67.6
     - +1,290.0
     - +33.4
     - 16.8
     - pass
   * - ``jdb_loop``
     - 19,047
     - 0
     - 0
     - +643.6
     - +14.0
     - +973.9
     - +11.8
     - 16.8
     - pass
   * - ``jdb_pilot_lock``
     - 20,447
     - 2
     - 0
     - +359.9
     - +57.8
     - +875.3
     - +9.0
     - 20.4
     - pass
   * - ``jdb_eq_derot``
     - 24,617
     - 0
     - 0
     - +547.8
     - +54.5
     - +1,247.9
     - +23.9
     - 22.1
     - pass
   * - ``jdb_pilot_lock``, first run
     - 20,190
     - 2
     - 0
     - +404.4
     - +41.6
     - +915.8
     - -3.4
     - 16.0
     - fails hold at BC

The layouts of the plan that have not routed with the final RTL's logic, in the order they are to run:

#. The layout whose RTL this tree changed: the shell of ``jdb_align``.
#. The twiddle multipliers with ``LOG2_SIZE`` 8, 6 and 4, the shell of ``jdb_fft``, ``jdb_acq_corr``, ``jdb_acq_metric`` and the shell of ``jdb_acq``, ``jdb_track_solve``, the other parts of ``jdb_align``, ``jdb_chest_coef`` and ``jdb_regs``.
#. The other five RAM wrapper layouts, then ``jdb_reorder`` and ``jdb_fft_inbuf`` with their macros once the growth of the router's memory is understood.

Gate-level checks
-----------------

``make gate`` runs three checks on unit netlists, outside CI. ``GATE_STAGE=synth`` (the default) takes the netlist that the flow synthesizes for the unit alone, and ``GATE_STAGE=route`` the routed netlist that ``make pnr`` writes, with its clock tree, hold buffers and tie cells. Combinational cells are simulated with the ASAP7 Verilog models of the platform. The library's flop models clock through delayed nets that only their timing checks drive, and Verilator cannot read their UDP tables, so ``dv/gate/asap7_flops.v`` models the flops from their liberty functions. The RAM macros use the behavioural models of the unit tests (``dv/unit/common/fakeram_models.sv``).

* ``make gate-sim`` runs the ``jdb_fft_sched`` netlist through ``test-sched``, with the testbench's bound checkers on its ports. A shell (``dv/gate/jdb_fft_sched_shell.sv``) gives the netlist the RTL ports, so the testbench is unchanged.
* ``make gate-x`` simulates each netlist in ``GATE_X_UNITS`` (by default the units of ``make pnr``) in Icarus. Every flop starts at X, reset is held for eight cycles with every other input at zero, and every control output must be known from the last reset cycle on, for 32 cycles. A control output is any one-bit output, any output named as a valid, ready, count, state, mode or flag, and the valid and request flags inside struct ports, which the netlist flattens and ``gate.mk`` lists by bit (``GATE_X_CONTROL_jdb_regs``, for example). A netlist with nothing to check fails. That rule came late, and before it the check of ``jdb_eq_derot``, whose only outputs are structs, had nothing to check and passed. AXI payload signals (``o_axil_rresp``, ``o_axis_tuser``) are checked only while their channel's valid is asserted, as the AXI rules require. With idle inputs those valids stay low, so the payload checks never fire in this test. ``o_axis_tlast`` is reset with ``o_axis_tvalid`` and is checked as control. The testbench is written by ``dv/gate/gate_x_tb.py`` from the netlist's ports.
* ``make gate-dv`` builds the small top level with the units in ``GATE_DV_UNITS`` replaced by their netlists and runs one CI test, ``e2e_4k_cp192`` by default. It passes when the test passes and its beat digest equals that of the RTL build. ``dv/gate/gate_shell.py`` writes each unit's shell from its RTL header, and a parameter other than the one the netlist was synthesized with is an error. ``jdb_window`` stays in RTL here, because the timing probe reads two of its internal signals.

The netlist of the whole design from ``make synth`` has targets of its own. ``GATE_NETLIST`` names it and defaults to the small build's ``1_2_yosys.v`` under ``build/syn`` (``GATE_CHANNELS=2`` selects the large build).

* ``make gate-top-x`` runs the X check of ``gate-x`` on the whole netlist. Its control outputs are ``o_sample_ready``, ``o_axis_tvalid``, ``o_axis_tlast``, the AXI4-Lite ready and valid flags and ``o_irq``.
* ``make gate-top-dv`` builds the whole netlist in Verilator in place of the small top level and runs ``GATE_DV_TEST`` against the RTL build's beat digest, as ``gate-dv`` does. The timing probe is left out, because the flat netlist no longer has the signals it reads, and ``e2e_4k_cp192`` does not need it. The model is compiled at ``-O1`` to keep the compiler's memory down.
* ``make gate-units-dv`` is the same test with all 20 units as their own netlists and only the glue of ``jdb_channel`` and ``jdb_rx_top`` in RTL. Each unit is synthesized alone and whole with the parameters of its instance in the small build (``GATE_SMALL_PARAMS_jdb_loop``, for example), so the submodules that the layout plan cuts out of the larger units stay in. Verilator builds each netlist alone into a library of its own (``verilator --lib-create``, from the netlist and the cell and macro models only), and the top level links the 20 libraries through their wrappers, so that its memory is bounded by the largest unit rather than by the whole design.

.. list-table::
   :header-rows: 1

   * - Check
     - Netlists
     - RTL
     - Result
   * - ``make gate-sim``
     - ``jdb_fft_sched``, synthesized and routed
     - before the window alignment
     - ``test-sched`` 9 passed, 0 failed, with both netlists
   * - ``make gate-x``
     - synthesized: ``jdb_chan_ctrl``, ``jdb_fft_sched``, ``jdb_window``, ``jdb_reorder``, ``jdb_out``, ``jdb_fft_inbuf``, ``jdb_regs``, ``jdb_derotator``, ``jdb_loop``, ``jdb_pilot_lock``, ``jdb_eq_derot``, ``jdb_eq``, and routed: ``jdb_chan_ctrl``, ``jdb_fft_sched``, ``jdb_window``, ``jdb_out``, ``jdb_regs``, ``jdb_derotator``, ``jdb_loop``, ``jdb_pilot_lock``, ``jdb_eq_derot``
     - before the window alignment
     - every control output known, in every netlist, with ``o_axis_tlast`` checked only while ``o_axis_tvalid`` was asserted
   * - ``make gate-x``
     - ``jdb_out``, synthesized
     - 770276d
     - every control output known, ``o_axis_tlast`` included (4 outputs over 33 cycles, 92 s with the synthesis)
   * - ``make gate-dv``
     - synthesized: ``jdb_chan_ctrl``, ``jdb_reorder``, ``jdb_out``, ``jdb_fft_inbuf``, ``jdb_derotator``, ``jdb_pilot_lock``, ``jdb_eq_derot``, ``jdb_eq`` together, and routed: ``jdb_chan_ctrl``, ``jdb_out``, ``jdb_derotator`` together
     - before the window alignment
     - ``e2e_4k_cp192`` passes with both, 448,320 beats with the RTL build's digest (d442b0d2d87dec9d), in 158 s against 15 s for RTL with the eight netlists
   * - ``make gate-units-dv``
     - synthesized with the small build's parameters: ``jdb_chan_ctrl`` and ``jdb_out`` only
     - 770276d
     - ``e2e_4k_cp192`` passes, 448,320 beats with the RTL build's digest (637c74c85b47b92b), gate run 52 s, whole target 29 min at 0.7 GB
   * - ``make gate-x``
     - routed: ``jdb_chan_ctrl``, ``jdb_fft_sched``, ``jdb_window``, ``jdb_out``
     - an earlier state of this tree, whose netlists were lost with its machine
     - every control output known, ``o_axis_tlast`` checked as control (5, 4, 6 and 4 outputs over 33 cycles)
   * - ``make gate-x GATE_STAGE=route``
     - routed: ``jdb_out``, ``jdb_fft_inbuf_logic``, ``jdb_half_phase``, ``jdb_reorder_logic``, ``jdb_fft_stage0_logic``, ``jdb_fft_stage_1_logic``, ``jdb_regs``, ``jdb_fft_stage_2_logic``, ``jdb_fft_stage_3_logic``, ``jdb_acq_run``, ``jdb_fft_stage_4``
     - e179579
     - every control output known in each of 16 routed netlists (1 to 18 control bits over 33 cycles), the enables of the cut-out RAMs included
   * - ``make gate-top-x``
     - whole small build, synthesized
     - 770276d
     - every control output known (9 outputs over 33 cycles), 27 min with a peak of 7.8 GB in the Icarus compile
   * - ``make gate-top-dv``
     - whole small build, synthesized
     - 770276d
     - not built, stopped twice during verilation (after 19 and 30 min, at 7.2 GB), see below
   * - ``make gate-top-x``
     - whole small build, synthesized (725,011 cells)
     - e179579
     - every control output known (9 outputs over 33 cycles), 16 min with a peak of 7.4 GB in the Icarus compile
   * - ``make gate-top-dv``
     - whole small build, synthesized (725,011 cells)
     - e179579
     - not built, both runs ended during verilation (after 22 and 21 min, at 6.8 GB), see below
   * - ``make gate-units-dv``
     - all 20 units synthesized whole with the small build's parameters
     - e179579
     - not run, 18 of the 20 netlists made, see below

The X check first counted ``o_axis_tlast`` of ``jdb_out`` as control and failed, because that flop was not reset and stayed X until the first beat. The check was then narrowed to TVALID, which AXI4-Stream allows. Since the output register resets TLAST with TVALID, it counts as control again. The same check on the ``jdb_out`` netlist of the RTL just before that change fails at every one of the 33 cycles on ``o_axis_tlast``. To see that the gate-level test can fail, one ``AO21x1`` cell of the scheduler netlist was changed by hand to ``OA21x2``, and ``test-sched`` stopped on ``a_first_tag``.

The routed netlists of e179579 are those of the layouts that have reached detailed route on that RTL, whole units and the parts of split ones. Some layouts ran more than once under later layout settings of the plan, with the same RTL, and each routed netlist was checked. Every one passes ``make gate-x GATE_STAGE=route``. In the RAM-less layouts the enable and write enable of each cut-out RAM are outputs of the netlist and are checked as control. The routed netlists of ``jdb_chan_ctrl``, ``jdb_fft_sched`` and ``jdb_window`` from the earlier runs were lost with their machine, and those units have not been laid out again on e179579.

The whole netlist of the small build of e179579 (``1_2_yosys.v`` of ``make synth``, 725,011 cells, 70,662 flops and 58 macros) leaves reset with every control output known, but it has not run in a top-level test. Two runs of ``make gate-top-dv`` on it held a steady 6.8 GB during verilation, well below what the shared machine could give it, and had written no C++ when they ended. The first was stopped by hand after 22 minutes to free the memory for ``make gate-top-x``, and the second was ended by a signal from outside the target after 21 minutes. An attempt before them was stopped by a memory guard after 76 s, when the machine's available memory fell to 1.1 GB beside the floorplan of ``make synth``. The same target on the 770276d netlist stopped after 19 and 30 minutes at 7.2 GB. For scale, the netlist of ``jdb_halfband`` alone (about 52,000 cells) verilates with the same flags in 143 s at 1.1 GB, and ``--flatten`` gives the same figures. So the flat build is limited by time here, not by memory, and we do not know how long its verilation and C++ compile would take. The RTL build of e179579 passes ``e2e_4k_cp192`` with 448,320 beats and digest 183bf8cd7f8639b1, which a finished gate build must match.

The whole small-build netlist of 3129996 (792,450 cells) also leaves reset with every control output known: ``make gate-top-x`` checked its 9 control outputs over 33 cycles and passed, in 1,572 s of Icarus build and run.

Of the routed netlists of the release queue, those of ``jdb_chan_ctrl``, ``jdb_align_trust``, ``jdb_fft_sched``, ``jdb_window``, ``jdb_fft_tagq`` and ``jdb_map_phase`` pass ``make gate-x GATE_STAGE=route``. ``jdb_map_expand`` failed at first on ``o_excl_bit``, a one-bit output that the check counted as control. It is the data of a write into the map's exclusion memory, so it is now checked only while ``o_excl_wr`` is asserted (``GATE_X_PAYLOAD_jdb_map_expand``), and the netlist then passes. The first routed netlist of ``jdb_map_stream`` failed on ``o_cp_bank`` and ``o_word_bank``, which stayed unknown at every cycle after reset, because its pass-2 bank register had no reset. With the reset added, its second routed netlist passes, as do those of ``jdb_acq_run``, ``jdb_acq_run_8k`` and the second run of ``jdb_map_phase``.

``make gate-units-dv`` at first failed to build on e179579, because it synthesized each unit with the layout plan's cut-outs, so the netlists of ``jdb_align``, ``jdb_chest`` and the other split units lacked their submodules and had the cut-out pins as ports. It now synthesizes every unit whole. The first pass over all 20 units took 37 minutes, and the 7 split units were then synthesized again whole (``jdb_fft`` alone in 17 minutes). ``jdb_chest`` and ``jdb_align`` were stopped after about 15 minutes of synthesis to leave the machine to the layouts, so the top-level test with all 20 netlists has not been run on e179579.

On 3129996 (the RTL before the reading for release, with the same beat digest as the release tree, 448,320 beats and 07abf9a963297686) all 20 unit netlists were synthesized whole in about 2 hours, two at a time beside the layouts and the whole-design synthesis. The hierarchical Verilator build of ``make gate-units-dv`` then ran for 21 minutes and was stopped with 4 of its 20 blocks verilated: the top level took about 9 minutes and 7.6 GB, and every block, even the 761 cells of ``jdb_chan_ctrl``, took 2 to 4 minutes and about 5 GB, because each block's Verilator run reads every netlist of the file list. Two blocks at a time held 18 GB and made the memory guard stop two layouts, and the build and the gate-level run of ``e2e_4k_cp192`` would not have finished within the session, so the top-level test with all 20 netlists did not run then, because each block read every netlist.

With one library per netlist, ``make gate-units-dv`` ran on 82b035c, whose RTL is the release reading's with the reset of the map's bank register, before the fix of R47 (which changes ``jdb_fft_sched`` and ``jdb_reorder``). The 20 unit netlists were synthesized whole in 93 minutes, at most two at a time beside the layouts, about 836,500 cells in all (``jdb_chest`` 152,273 and ``jdb_align`` 148,029 the largest). Their libraries were built one at a time in about 51 minutes, the largest in 10 minutes at 3.0 GB (``jdb_chest``), and the top level in 51 s at 0.31 GB. ``e2e_4k_cp192`` passes on the gate build with the RTL build's 448,320 beats, digest 07abf9a963297686 and 1,213,112 cycles, in 4,702 s against 70.5 s for the RTL build. Verilator reports 51 ``UNOPTFLAT`` warnings at the top, because it sees each library as one block from its inputs to its outputs. The ``SP_PHASE`` field of ``STATE`` reads differently in the two builds until cycle 91,972 (0x1c4 and 0x065), because the phase register of ``jdb_lock_sp`` has no reset and shows its power-up value until the first phase report (Known issues).

Known issues
------------

Each line is a test that fails, a target that is not met, or a check that has not been built, with its reason. Tests on this list stay in the suite and are reported as ``XFAIL`` while they miss only the checks listed for them (``dv/known_failures.txt``).

Failing tests:

* ``clock_step_8k_run`` (``make dv-long``) fails its check of the timing at the FFT input over the whole run, transients included, at 0.0248 sample rms (peak about 0.38 on the second symbol after a step) against 0.02. Its stretches meet the rule at 0.0020, 0.0039 and 0.0045 sample rms, with MER within 0.07 dB of the ideal receiver. The three ``clock_step_8k`` tests hold every symbol to the 20 dB floor except the step symbol and the four after it, as the ``rate_step`` tests do, which is stricter than the Interface specification (Input samples). With that floor ``clock_step_8k`` passes on the final RTL: the symbols after its second step read 19.99, 19.96, 20.19 and 25.88 dB, because the windows up to the first landing run at the old rate, and its stretches read 0.0025, 0.0013 and 0.0028 sample rms. ``clock_step_8k_coupled`` fails the floor on symbol 571 at 19.99 dB, the one after its step symbol, in its last run before this floor.
* The twelve ``rate_step`` tests pass (`Timing probe at the FFT input`_), but ``rate_step_8k_down_late`` only by 0.03 dB of MER (43.80 against the ideal receiver's 44.27 dB over the measured pattern period). At 8K the pass-1 fits of windows that still run at the old step, up to half a sample off the store's frame, read the drift up to 0.015 sample off in either direction, so the catch-up's mean can leave 0.3 to 0.45 ppm. The trim after the mean takes at most 7/8 of the rate-restart limit (0.21 ppm at 8K), so that it never restarts the estimator, and in that case about 0.2 ppm stays with the integral, whose tracking gains work it off slowly. The error of those fits is not mended.
* The store's skip over a clock-step catch-up (design review R67) keeps every entry from before the catch-up's fit symbol but the ones that the symbol just before it wrote last. A step between the catch-up threshold and about 12 ppm at 8K with the 1,024 prefix can fall late in the window two symbols before the fit, and the entries of that window, under half of it at the new rate, are kept. The age limit is not extended over a skip, so with an age limit under twice the pattern period an entry whose pilot falls in the skip retires and restarts (the second leg of the ``+skip=1`` run of ``make test-chest``). A rate restart less than a pattern period before the fit symbol does not reach the entries whose pilot falls in the skip, because the restart symbol that closes the skip restarts only the entries of the symbol before the fit: in the third leg of that run, the pilots of symbols 16 and 17 update the entries last written by symbols 8 and 9, before the rate restart at symbol 10, and those entries keep their averages from before it. This was found by reading the restart rule, and the leg's model follows the rule, so the leg passes. No top-level test runs any of these cases, and their effect on the MER has not been measured.
* ``acq_worst_4k_m1_8k_p1`` (``make dv-long``, large build), the worst case of design review R13: 4K at the 192 prefix at -1.3 subcarriers beside 8K at the 1,024 prefix at +1.3, started together. Mode, prefix, the one integer correction of each channel and its sign are right, no window is dropped, and both first outputs come in time (21.29 and 21.45 symbols), but the MER of the 4K channel's first 8 output symbols is 43.73 dB against 44.26 dB, because two scattered-pilot phases in the store still come from windows before the pulled-in resampler step when output starts (``first_symbols_after_correction``, the same cause on one channel, is 0.48 dB short and passes). ``acq_worst_4k_p1_8k_m1`` passes since the acquisition's early end (its 8K search took 7.6 symbols before, and its 4K channel is 0.44 dB short, inside the allowance).
* A blind run that never reaches |P|/R of 0.61 loads no hold (Acquisition page, Blind search). When a long-tapered peak breaks into a weak first fragment and a firm second one, both now count as runs, and the weak fragment of the next peak can pair with the firm fragment of the one before. That spacing is short by about half the peak's width, so with a peak of 500 samples it can snap to a neighbouring candidate (256 for a true 512), where before such peaks never snapped. The mode is still right, and the refine pass's prefix check is expected to refuse the wrong prefix. This was found by reasoning about the rule. No case of ``make test-frontend``, ``make sweep-acq`` or ``test-acq-run`` shows it, and no test drives it.
* 14 of the 43 replayed acquisition seeds (``acq_seed_*``) and 1 of the 300 CI sweep cases (``acq_sweep_*``) in ``test-frontend``, see below.
* 5 of the 34 directed acquisition cases with a cyclic suffix (``acq_*_sfx``), 5 of the 300 sweep cases with a suffix (``acq_sfx_sweep_*``) and 74 of the 110 replayed suffix seeds of ``make sweep-acq`` (``acq_sfx_seed_*``) in ``test-frontend``. Most take a symbol too long or come out 1 to 21 samples beyond the late bound. In the cases traced, echoes had pulled one peak away from the next or hidden the suffix from the suffix test. The two rules that end the search sooner (Acquisition page, Search time) turned four directed cases and 24 sweep and replayed cases from misses into passes and lost none, but three directed cases now miss that passed before: ``acq_4k_l192_r192_s2680_c3_sfx`` and ``acq_4k_l192_r192_s3216_c3_sfx`` (13 and 15 samples early against 10) and ``acq_8k_l1024_r128_s0_c3_sfx`` (5.01 symbols). The directed cases draw their noise from one random stream shared in order, so a case that now ends a symbol sooner changes the noise of every later one. With the stream reseeded before each directed case in a scratch testbench, 30 of the 34 give the same lines on the design before and after the rules and four change from miss to pass, so these three are stimulus changes, not losses of the rules. ``acq_8k_l1024_r128_s3000_c1_sfx`` (20 samples late, because at 17 dB the boundary-score peak came only 10 samples before the newest-sample peak, short of the suffix test's 16) and ``acq_8k_l192_r192_s50_c1_sfx`` miss as before.
* 5 of the 24 small cases of the acquisition set (``make dv-long``) and their directed cases ``acq_set_seed_N`` (`Acquisition set`_), and 13 of the 40 new draws (``acq_set_new_*``). The MER of the first pattern period of output is 0.53 to 0.73 dB below the ideal receiver's at seeds 13, 14, 16 and 22, all 4K with the 768 or 1,024 prefix, and 0.55 to 0.69 dB at eight new draws, all 4K with the 512 to 1,024 prefix, where ``WINDOW_ALIGN`` reached its final value 3.0 to 6.1 symbols before the first output. The window is 0.0693 sample rms from the backoff at seed 17 and 0.045 to 0.096 sample at seven new draws, each with a roll-off equal to the prefix and echoes one to three samples behind the direct path, which lie inside the fine window's main lobe, so the alignment settles on their joint peak (Tracking page, Echoes next to the direct path). Placing the windows on the direct path there needs a model of two or three paths inside the main lobe. The new draws ran once on the RTL before this tree's changes and once after, and were not used to tune anything.
* ``acq_set_far_8k`` and ``acq_set_far_8k_cluster`` (`Acquisition beyond the pull-in`_). The windows, acquired 162.8 and 147.5 samples late, are moved in one gap 6.6 and 5.5 symbols before the first output and sit on the backoff of the direct path from the first output symbol, but the MER of the first pattern period of output is 39.55 dB against 40.20 dB and 28.86 dB against 29.41 dB. A late move from beyond the backoff restarts the estimator (design review R39), and the first-output limit ends FILL before a whole pattern period has been written after the restart. The cluster's first output now comes after 21.07 symbols (its search took 4.7 symbols). ``acq_set_far_4k`` and ``acq_set_ci_far_4k`` pass.
* No case of the top-level acquisition set now starts a 4K channel beyond the alignment's pull-in: ``acq_set_far_4k`` and ``acq_set_ci_far_4k`` were drawn to be acquired 72 samples late and are now acquired 13.9 samples late, since the acquisition's early-end rules. The sparse path search and the one-gap move of such a start are tested at unit level only (``make test-align``, ``make test-loop``).

Targets not met:

* Timing error at the FFT input over a whole run with two instant 20 ppm clock steps: 0.0245 sample rms in ``clock_step_8k``, 0.0246 in ``clock_step_8k_run`` and 0.0260 in ``clock_step_8k_coupled`` against 0.02 (``make dv-long`` on 918c251) (``make dv-long``). The windows of the few symbols before each correction lands carry it (peaks of 0.37 sample), and from the fifth symbol after each step the runs meet the target.
* Acquisition. Over 3,300 seeded sweep cases (``make test-frontend`` and ``make sweep-acq`` on 0df03bf), 13 miss: 10 searches take more than 5 symbols (at most 5.97), 2 boundaries are 6 and 7 samples too late against the test's bounds, and 1 angle error is 437 of 2^16. With the transmitter's cyclic suffix, 5 of the 300 sweep cases of ``make test-frontend`` and 74 of the 3,000 of ``make sweep-acq`` miss: 44 searches take more than 5 symbols (at most 6.67), 28 boundaries are 5 to 21 samples late and 9 are early beyond their bound (11 to 19 samples early). Two of them are both slow and late, and no search comes back empty. The boundary errors lie between -94 and +21 samples, the early side mostly the lead (Acquisition page, suffix results).
* Layout (`Layout`_). Of the 73 layouts of the plan and the six RAM-less ones, 53 have routed and passed with the final RTL's logic: ``jdb_chan_ctrl``, ``jdb_fft_tagq``, ``jdb_out``, ``jdb_derotator``, ``jdb_half_phase``, ``jdb_halfband_rail``, ``jdb_align_trust``, ``jdb_fft_inbuf_logic``, ``jdb_fft_stage0_logic``, ``jdb_fft_stage_1_logic``, ``jdb_fft_stage_2_logic``, ``jdb_fft_stage_3_logic``, ``jdb_fft_stage_4``, ``jdb_fft_stage_5``, ``jdb_fft_stage_6``, ``jdb_fft_stage_7``, ``jdb_fft_stage_8``, ``jdb_fft_stage_9``, ``jdb_fft_stage_10``, ``jdb_fft_stage_11``, ``jdb_fft_stage_12``, ``jdb_fft_twiddle_10``, ``jdb_fft_twiddle_12``, ``jdb_fft_twiddle_13``, ``jdb_acq_report``, ``jdb_acq_run``, ``jdb_acq_run_8k``, ``jdb_cordic_vec``, ``jdb_cmult_track``, ``jdb_reorder_logic``, ``jdb_fft_delay_2``, ``jdb_fft_sched``, ``jdb_window``, ``jdb_map_stream``, ``jdb_map_phase``, ``jdb_map_expand``, ``jdb_acq_refine``, ``jdb_pilot_lock``, ``jdb_cp_track``, ``jdb_halfband``, ``jdb_resampler``, ``jdb_eq``, ``jdb_loop``, ``jdb_chest``, ``jdb_chest_update``, ``jdb_chest_smooth``, ``jdb_channel``, ``jdb_map``, ``jdb_eq_derot``, ``jdb_align_search``, ``jdb_farrow_rail``, ``jdb_chest_smooth_taps`` and ``jdb_chest_smooth_lane``. Every unit that the mends of design review R57 to R67 and the hold after firm runs changed has routed with its new logic. Earlier changes left ``jdb_acq_metric`` and the ``jdb_align`` shell queued. ``jdb_regs`` missed hold by 2.3 ps at BC with the 20 ps margin of its run, and its run at 40 ps and three parts of ``jdb_align`` were stopped by the memory guard while other long jobs shared the machine, which is no attempt. The units with ``fakeram7_2048x39`` macros have no routed result with their macros after two attempts at ``jdb_reorder`` (the detailed router passed 10 GB at a fifth of its first pass both times). Their logic without the RAM wrappers is laid out instead, and of the RAM wrappers alone with their macros only the delay line of FFT stage 2 has routed. The other layouts have not routed with the final logic, and the whole design has not been placed. The router memory experiment has not been run.
* ``make synth`` has run for the small build only: on e179579 (725,011 cells, 70,662 flops, 58 macros, +269.5 ps), on cdbba2c (790,145 cells, 77,980 flops, 58 macros, +237.8 ps worst setup slack at WC without wires, 72 minutes of Yosys) and on 3129996, before the reading of the RTL for release (792,450 cells, 77,980 flops, 58 macros, +273.0 ps, 157 minutes of Yosys on a heavily loaded machine). The large build of the last run was stopped in ABC after 2.5 hours at 8.6 GB to leave memory to the layouts, so the large build has not been synthesized on the final RTL, A small-build run of 82b035c, the release reading's RTL with the reset of the map's bank register, gave 791,325 cells, 77,981 flops and the same 58 macros after 203 minutes of Yosys, and its floorplan timing had not finished when this was written. The tree with the fix of R47 (``jdb_fft_sched`` and ``jdb_reorder``) has not been synthesized whole, and the large build has not run on the final RTL.
* The netlists of the whole small build of e179579 and of 3129996 have passed the X check (``make gate-top-x``), but the whole flat netlist has run no top-level test. Its Verilator build was still verilating after 21 and 22 minutes when it was ended, so the top-level test ran on the small build with every unit as its own netlist instead (``make gate-units-dv``, 82b035c, passes with the RTL's beat digest). ``make gate-top-dv`` would also stop at its C++ compile, because ``dv/tests/timing_probe.cpp`` includes the DPI header that Verilator writes only for a model with DPI, and the flat netlist without the probe has none.
* A full CI run takes more than the half hour that CI aims at once coverage, proofs and mutants joined: 2,586 s on 8 cores and 5,020 s pinned to two cores shared with the 8-core run and two layouts, for 54a19b4, and 3,282 s on 8 cores for 07ac79c, whose test step grew to 2,289 s with the new cases and a loaded machine (`CI time`_). The two-core run was not repeated on 07ac79c, so its margin inside the 120-minute limit is estimated, not measured.
* The branch and line figures count Verilator's points only. Expressions inside an arm (the terms of a condition) are not measured, and the arms of an ``if`` that end in ``return`` inside a function cannot be measured with Verilator 5.052 (`Coverage`_).

Weaknesses found by review or probes:

* The pass-1 fit in ``test-tracking`` is checked against a worst-case fixed-point bound (Tracking page, Fixed-point error of the fit). The largest errors seen are about a tenth of it, and its delay part (up to about 3e-4 sample for weak pilots) is looser than the fixed 1e-4 used before, so an error below the bound, such as a small bias, would pass. The fit quality is checked to within 200, a figure with no derivation.
* The acquisition boundary tolerance in ``test-frontend`` was set from the window requirement after the first results were seen.
* The acquisition's refine window (the clean prefix and a quarter of the roll-off), its suffix test (the newest-sample peak an eighth of the roll-off after the boundary-score peak and a sixteenth after the coherence peak), the choice between the coherence and boundary-score peaks at half the prefix, and the suffix lead (3 samples, a sixteenth of the clean prefix, and an eighth of the roll-off or a sixteenth of the shorter of roll-off and clean prefix) were chosen with ``dv/unit/frontend/refine_model.py`` on the stimulus of the ``test-frontend`` sweep, three echoes at fixed relative delays and powers, and checked against that sweep. No analysis bounds how often another channel hides a suffix or shows one where there is none.
* While the estimator store holds fewer than seven (4K) or eight (8K) scattered-pilot phases, the path search takes its peak only within N/16 of the store frame's zero (about ±240 samples in 4K and ±500 in 8K), because a sparse store repeats every path N/8 away. The acquisition is assumed to leave the strongest path inside that span. A path further out is seeded onto its image, and the rule that ``o_ok`` needs half of the open subcarriers to hold an estimate keeps the loop from acting on it until the image fails the trust test and the next result reseeds (Tracking page, Path search, and design review R53). The unit test covers this with a store of one to three phases only, and the smoothing's fill of the holes at the top level is not modelled in the unit test.
* A channel whose strongest path holds less than 9/16 of the power of the estimates, such as one with an echo about as strong as it, never passes the trust test, so its windows are never aligned. ``acq_set_equal_echo`` checks at the top level that its windows then stay where the acquisition put them and that its output still meets the MER of the set.
* ``jdb_align`` is 73,960 cells and 9,462 µm² alone in ``make unit-timing`` (88,686 and 11,266 before its windows shared their engines, both runs on the same tools), and its replay store of 512 words of 39 bits adds four 128x64 register-file macros per channel in the full flow. The path search adds about 34,300 cells alone (Tracking page, Path search), and the small build of the final RTL grew by 65,134 cells over e179579. The rotator and the solve, about 15,000 cells each, were not changed. The trust test accounts for 6,772 cells and 904 µm² of the total, because the same run with ``o_ok`` taken without it reads 67,188 cells and 8,558 µm².
* The end-to-end tests check the reliability from the third pattern period on, within 3 dB of the true SNR. That is the testbench's own limit, because it runs before the steady state for which the specification gives the accuracy, while the noise averages still hold few residuals and read high (Channel estimator, equalizer and output page, Reliability accuracy). The specified accuracy is checked by the ``reliability_*`` tests only, on links with three echoes and white noise, and the 8K ones run in the long set.
* The timing pull-in margin is smallest at 4K and -10 ppm (0.41 ppm of 0.5 ppm in ``test-loop``, after the refinement by the second fit), so an unlucky noise draw could exceed it. The first fit alone read 0.68 ppm there.
* Most cases of ``test-loop`` apply the loop's outputs three symbols late while the loop is built with ``APPLY_4K`` and ``APPLY_8K`` at zero, so the loop neither subtracts what is in flight nor waits in its quiet fits. Only the six ``loop_catch`` cases of the clock-step catch-up run on a second build with the receiver's leads (3 and 2), whose model keeps the corrections in flight. Since the pull-in also places the windows, ``loop_align_4k`` settles to 0.0166 sample rms against its 0.02 (0.0015 before). The likely cause is that the proportional part corrects again what the pull's phase step already took out, which has not been checked further.
* The isolation of the channels holds only once a channel is locked. Before lock, integer corrections and the return to search take effect when pass 2 decides them, so acquisition time can depend on the other channel's load.
* The half-band filter spreads each symbol edge by up to 29.5 samples either side, so a backoff below about 30 samples relies on the acquisition's boundary lead to keep the window clear of the next symbol.
* The 240 ps clock tree latency on the port delays assumes that the clock tree of the whole design reaches every flop no earlier than the tree of ``jdb_reorder`` reaches its earliest flop at BC, and no later at WC than about 160 ps after that. That can only be checked once the whole design is laid out.
* CTS reaches the clock pins of the ``fakeram7_2048x39`` macros about 200 ps after the flops of the same unit at BC, so those units carry many hold buffers on the macro inputs (2,572 buffers for 722 endpoints in ``jdb_reorder``).
* A reading of the testbench before release fixed ten checks that could not fail or were never made (the acquisition event count, held beats under back-pressure, bank collisions and missing symbol numbers on clean links, the second commit's bank swap, a budget run that checked nothing, channel 1's output in ``isolation_compare``, unknown case names in two unit tests and the chest's last flag), and a later review of the testbench fixed seven more (`Checks tightened after review`_). These are still weaker than they look:

  * The output checker rejects a wrong data beat only through the 20 dB floor of its symbol, so a single beat that is wrong by less than about 15 dB over a cell's power (an I/Q swap, or a neighbouring cell's value) passes it and shows only in the average MER of the link tests. The figure is worked out from the 14.0 dB that a beat with flipped sign bits gave, not run.
  * ``commit_on_lock_symbol`` takes the lock symbol from the specification for a link with no integer correction only. On a link that needs one, the lock symbol would count from the first window after the correction, which no test checks.
  * ``formal/formal.mk`` matches a listed proof by name only. No proof is listed today.

* ``axis_stall_drop_order`` ties each dropped symbol to its count only in time, from the counters polled four times a symbol. The design counts a drop 1.0 to 3.0 symbol periods after its window, so a symbol counted twice and another not counted within that lag would pass. The totals over the stall are exact.
* A stall of ``tready`` of 65,536 symbols or more wraps the 16-bit symbol number between the map's pattern anchor and the next symbol, so the scattered-pilot phase after it is right only for a period that is a power of two (R51).
* A reading of the RTL for release found these, not yet changed: the output select of the RAM wrappers' macro branch (``read_r`` and the bank register) has no reset, so it stays unknown through reset while a parent's enable is unknown (``o_rdata`` carries no data until the first read in either branch). The change, a reset port connected in 14 parent instances, has passed lint, elaboration and the unit and top-level tests on a scratch copy, but it changes four layouts that have passed (``jdb_out``, ``jdb_fft_stage_4``, ``jdb_fft_stage_5`` and ``jdb_fft_delay_2``), so it waits for their next run. The loop's pacing of resampler steps (``PACE_CYCLES`` of ``jdb_loop_land``) and the parent of the Farrow rails restate latencies that the rails define, with no assertion on the alignment.
* The interface specification does not say how far the echoes may reach behind the strongest path. The estimator keeps its store across an alignment step from windows early by up to the larger of the backoff and a sixteenth of the roll-off (design review R56). The taper's part is clean for any spread that leaves the target window clean, but the backoff's part is not: with echoes filling the prefix less the roll-off and the backoff, a window the backoff early takes in up to -31.6 dB of intersymbol interference (roll-off 64, backoff 32), and those entries stay in the average. The strict rule (a sixteenth of the roll-off alone) restarted the store in ``acq_set_ci_load`` and in the 8K channels of both ``acq_worst_*`` tests and took the latter below their MER limit, so it was not kept (Channel estimator page, Restart after lock).
* A -6 dB echo inside the fine window's main lobe (1 sample in 8K, 2 samples in 4K, at one of four phases) let the discriminator settle on the echo or 4.8 samples early in a unit test of a near-echo correction that was not taken into the design (Tracking page, Echoes next to the direct path). No test of the suite drives such a channel.
* The fill of a store hole that its smoothing set leaves without enough weight (design review R65) is a linear interpolation between the nearest valid entries, so it carries a bias on a frequency-selective channel. On the 4K test link (echoes of -12, -18 and -24 dB at 14, 43 and 86 samples) the inner cells of the 8-cell PLC are -41 dB off the channel on average (-36 dB at worst), about 39 dB of MER at 45 dB SNR, and the unvisited data cells 1399 and 3947 beside an exclusion -38 dB (about 37 dB of MER), below the MER target for those cells, while the symbol MER does not move. The middle cells of a 16-cell PLC in 8K with echoes to 950 samples are about -13 dB off. The output checker measures data cells only, so no test checks the PLC values. Sets designed by least squares across the gap would bring the 4K bias to about -90 dB but need some 36 more coefficients and a longer coefficient load.
* A cell without a noise average of its own takes a running mean over the subcarriers before it (design review R62). The mean is not local, so on coloured noise it mixes distant subcarriers, and after a loss of lock it keeps the old link's level until the new averages arrive.
* The pilot lock's bin energy is scaled by a shift taken from the previous symbol's largest energy (design review R60). The first symbol after a reset still uses the largest shift, a rise of more than 24 dB between two symbols saturates the strongest bins of the second, and a fall of 40 dB or more while locked is followed at about 3 dB a symbol, so with ``LOSS_COUNT`` 4 such a fall might lose lock. None of these was run.
* The estimator decides on every beat from the live channel state whether a pilot updates the store. A return to SEARCH in the middle of the pass of a symbol that is output stops its remaining pilots from updating, so the rest of that symbol is equalized from older entries. The store is swept once the pass ends, so only that symbol is affected.
* The returns to SEARCH of ``search_return_switch`` fall in the set-up of the symbol two before the commit only at the bench's register timing of their seeds. With the pass-1 fit's level walk the present design places the return before that symbol's pass-2 start in those seeds and correctly drops the symbol, so the fault of design review R57 is exercised at the top level by ``search_return_disable`` (``ENABLE`` = 0 at 3,930 cycles after a last beat) and the long sweeps, and at unit level by ``test-control``. Loss of lock never fell in the window, because it is decided at a fixed point of the pipeline.
* A pattern with ``SP_SPACING`` 1 cannot lock, because every integer-offset trial then meets the same boosted energy, and with ``SP_SPACING`` 2 the true trial reads only about 1.6 times the mean, so ``e2e_4k_sp2`` runs with ``LOCK_THRESHOLD`` 1.25. Spacing 1 has not been run at the top level.
* The estimator drops a restart symbol once a pass lies more than the age limit or 16,384 symbols past it, whichever is less, so with an age limit above 16,384 an entry that gets no pilot for that long is no longer restarted.
* ``halving_10_stages`` to ``halving_12_stages`` clear their limits by only 0.4 to 0.7 dB, where a design limited by the FFT's rounding alone would clear them by 1 to 2 dB, so part of the loss at these schedules comes from elsewhere and has not been traced.
* The AXI4-Lite ready outputs are gated combinationally by ``i_rst_n``, so there is a path from that input port to the ``o_axil_*ready`` outputs. It meets timing with the port delays of the constraints (``make synth``).
