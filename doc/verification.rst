Verification plan

The block is verified at three levels. Units with arithmetic or rules of their own have a testbench each, checked against Python (NumPy and SciPy) or a C++ model written from their own description. The FIFO, the FFT scheduler, the FFT tag queue, the symbol banks, the map's commit and the output register have SymbiYosys proofs. The whole block runs in a C++ Verilator testbench in which a transmitter and channel model make the stimulus and one transaction-level model of the interface specification predicts every output symbol. Expected values never come from the design. Every test runs with assertions on and from random initial state (``+verilator+rand+reset+2``), and every top-level test has a cycle watchdog.

``make test`` runs the unit tests, the proofs and the top-level CI set, and closes with ``N passed, N failed``. A test listed under `Known issues`_ is reported as ``XFAIL`` and does not fail the run, and a listed test that passes is reported as ``XPASS``.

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
     - stated error bounds on random vectors, NCO generation count, pass-2 derotation angle, RAM read-during-write and macro tiling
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
     - mode and prefix found, boundary and carrier offset within bounds, for both sizes and several prefixes and roll-offs
   * - ``test-sched``
     - input buffer and scheduler
     - behavioural model of the FFT block counter and bank reservation
     - every frame once, whole and in order at worst load, admission bound, underrun, channel reset mid-frame, bank starvation, with the proof properties as SVA
   * - ``test-control``
     - map, registers, channel control
     - C++ model of the table and commit rules
     - reset values, access errors, read-back, reference expansion, random commit, cancel and shadow-write sequences, pass-2 class stream
   * - ``test-tracking``
     - pass-1 fit and symbol banks
     - double-precision weighted least squares
     - fitted phase and delay within the fixed-point bound of each symbol, solve cycle count against a schedule model, excluded and missing pilots, saturated weights, CP list entries out of order (skipped as the type stream skips them), resets of one to eight cycles over random flop values (12 seeds in each mode), bank reservation, frame filtering, pass order
   * - ``test-lock``, ``test-loop``
     - pilot lock and loops
     - C++ model of the lock rules and a closed-loop plant
     - one correction per NCO generation, interferer rejection, scattered-pilot phase, loss of lock, loop convergence through a clock-offset reversal
   * - ``test-chest``, ``test-eq``
     - estimator and equalizer
     - C++ model of the estimator rules, double-precision equalizer
     - segments, short segments, holes, aging across a symbol-number wrap, sweep from random RAM, reliability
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

Timing probe at the FFT input
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The specification's timing target is about where the FFT window is cut, so we measure it there rather than at the output. Both Verilator builds bind a probe module (``jdb_timing_probe``) into every channel. It reads named internal signals only and adds no port or logic to the design.

For every resampler output the probe records the input position it interpolated. This is the resampler's pair count at the issue, less its ``lag`` and the six pairs up to the newest one a window can need, plus its fraction ``frac_cur_r``, the Farrow centre of 3 and the half-band's fixed delay of 59 inputs. Resampler output k is the k-th issue and the k-th derotator output after the channel reset. When a window opens with input-buffer room (``win_open``), the probe looks up the position of the window's first sample and passes the channel, the symbol number and the position (input samples since the channel reset, 30 fraction bits) to the testbench through DPI-C.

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
     - 0.0055
     - +0.0019
     - 0.0052
     - 0.0572
     - 0.0049
   * - ``mer_8k`` (45 dB, echoes to 950 samples, reported only)
     - 0.0129
     - +0.0018
     - 0.0128
     - 0.0544
     - 0.0002

Before the window alignment (Tracking page, Window alignment) ``timing_8k_2000`` read 14.2198 rms with a mean of +14.2198, a spread of 0.0060 and a peak of 14.2895, so the target was missed on the mean alone, and ``mer_8k`` read 23.8250 rms with a mean of -23.8250, a spread of 0.0151 and a peak of 23.8399. The alignment moves the windows onto the backoff during fill, and what is left is the tracking error proper. ``clock_step_8k`` and ``clock_step_8k_coupled`` stop on a symbol below the checker's MER floor before they report the probe.

The ``window_probe_*`` tests of the long set measure the first checked window over sizes, roll-offs and backoffs, and print the last one and ``WINDOW_ALIGN`` too. With a roll-off of zero the acquisition puts the window at the backoff less its boundary lead, within about 2 samples, which shows that the probe's own reference (the half-band and Farrow delays, the window schedule) is right. The acquisition now corrects the late boundary that the transmitter's cyclic suffix caused (Acquisition page), and the window alignment takes out the lead and the rest during fill, so in all 16 cases the first checked window lies within 0.13 sample of the backoff (-0.63 sample in the 8K case with the 1,024 prefix and no roll-off, whose lead is 65 samples) and the last within 0.03 sample.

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

``make dv-long`` runs the set with the rest of the long set. After ``make dv-build``, ``python3 scripts/run_dv.py --set long --only 'acq_set_*'`` runs it alone (``--only`` takes shell patterns). With ``--jobs 2`` the 24 small cases took 29 minutes on the loaded 8-core machine, 78 to 210 s each, about twice as long in 8K as in 4K.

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

The large cases (``acq_set_load_1001`` to ``acq_set_load_1003`` and ``acq_set_ci_load``) have not been run yet. The large build was still compiling when the small cases had finished, so they have no figures here.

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
     - 4,639
     - 4,688
     - 99.0%
   * - branches
     - 2,018
     - 2,069
     - 97.5%

Three files are below 90% in one measure:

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
   * - ``jdb_rf_1r1w``
     - 100.0%
     - 85.7%

The points that no test reaches are left in the figures, not excluded. Many of them are ``default`` arms of ``case`` statements, most of them in state machines. The main others, as read from the annotated sources of an earlier run, are below, for the owners of the units to close with tests:

.. list-table::
   :header-rows: 1

   * - Module
     - Not reached
   * - ``jdb_acq``
     - the refine window clipped to its largest size, which needs a prefix more than 1,024 samples longer than the roll-off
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

``.ci/run`` prints the wall time of every step (``TIME`` lines). The models that ``make test`` builds are the ones whose data ``make coverage`` merges, so coverage adds about a second. Both figures below come from clean clone runs of the final tree with an empty ``HOME`` on the same 8-core machine, and both closed with 836 passed and 0 failed. Neither ran alone: a synthesis of both builds ran beside the eight-core run, and the two-core run was pinned with ``taskset -c 0,1`` while the end of that synthesis used the machine.

.. list-table::
   :header-rows: 1

   * - Step
     - 8 cores
     - 2 cores
   * - lint
     - 4 s
     - 5 s
   * - elab
     - 7 s
     - 8 s
   * - test
     - 633 s
     - 793 s
   * - coverage
     - 1 s
     - 1 s
   * - mutants
     - 230 s
     - 540 s
   * - total
     - 875 s (14.6 min)
     - 1,347 s (22.5 min)

The test step is the long pole. Most of it is the build of the two top-level models and of the unit models, and the acquisition test's two 300-case sweeps. The two-core total is well inside the 120-minute limit, and the eight-core total within half an hour.

Mutants
-------

``dv/mutants/table.csv`` lists one-line faults planted on lines drawn with ``shuf`` across the units by ``scripts/mutants.py``. These are deliberate test bugs, applied to a copy of the sources and never to the product. Each row gives the old text, the new text and the test expected to catch it.

``make mutants`` first runs each unit test on the unchanged sources and records what it reports as failing, which is empty except for the acquisition cases on the known-issues list. A mutant is killed only by a failure, an assertion or a watchdog that this first run did not show. Of the 31 rows, 27 are killed, rows 24 and 28 are waived as equivalent with their reasons in ``dv/mutants/waivers.txt``, and row 1 survives. ``make prove-mutant-01`` proves row 1 equivalent (eqy over the correlator, and a proof from reset of the two pair-register partitions that eqy cannot close), but both waivers are taken. Row 14 names the top-level set as its test and is not run, because ``make mutants`` runs the unit tests only. Rows 35 and 36 were drawn to replace row 9, whose line the split of the acquisition removed, and each needed a sharper unit check to be killed.

Layout
------

``make pnr`` places and routes the units one at a time through the stock OpenROAD flow scripts on ASAP7, from synthesis to detailed route. Every unit uses the one configuration ``syn/config.mk``, which takes the unit's name as ``JDB_TOP``, and the one constraint file ``syn/constraint.sdc``. Every unit is clocked by ``i_clk``, so the constraints apply unchanged: a 2,441 ps clock and, on every other port, a maximum delay of 610 ps and a minimum delay of 49 ps. Each unit keeps its parameter defaults (for ``jdb_fft_sched`` and ``jdb_regs`` those of the large build), except ``jdb_loop``, which takes the parameters of its instance in ``jdb_channel`` (``PNR_PARAMS_jdb_loop`` in ``syn/Makefile``). The flow runs with ``NUM_CORES=2``, and each unit has its own folder under ``build/pnr``. The table below is also written to ``build/pnr/pnr_summary.txt``.

Three settings differ from a plain run of the flow:

* Die size. The flow sizes the die from the cell area at 40% utilization, which leaves too little edge for the ports of the small control units (``jdb_chan_ctrl`` has 543 port bits, mostly map table entries). ``syn/pnr_summary.py`` lowers the utilization of such a unit until the core edge needs no more than six pins per micron, for example to 5.2% for ``jdb_chan_ctrl`` and 22.4% for ``jdb_window``.
* Hold buffers. The minimum input delay of 49 ps is counted from an ideal clock, while a unit with RAM macros has 250 to 500 ps of clock insertion delay at its flops and macro pins, so most input paths need hold buffers. The first run of ``jdb_reorder`` stopped in CTS when the resizer reached its default budget of hold buffers (20% of the instances) with 787 endpoints still failing. ``syn/pnr_hold.tcl`` raises the budget to 100% before CTS and global route. ``jdb_chan_ctrl``, ``jdb_fft_sched``, ``jdb_window`` and ``jdb_out`` ran before that change, and none of them reached the default budget (at most 443 hold buffers, in ``jdb_out``), so the budget did not limit them.
* Hold margin. The flow repairs hold against wire estimates and by default with no margin. The first run of ``jdb_pilot_lock`` routed cleanly but missed hold at BC by 3.4 ps (0.1 ps with the BC libraries alone), on the path from the flop ``add_class_r[5]`` of ``jdb_lock_sp`` to the write address of a ``fakeregfile_128x64`` macro, whose hold time is 50 ps. The register drives the macro's write address directly, as a RAM write port should be driven, so the fix belongs to the flow, and ``syn/config.mk`` now sets ``HOLD_SLACK_MARGIN`` to 20 ps. Only the second run of ``jdb_pilot_lock`` has used it. The other units in the table ran with no margin.

After route, ``syn/pnr_report.tcl`` extracts the wires with OpenRCX, counts the cells, macros and signal nets that have no wire, and reads the worst setup and hold slack at the WC (slow) and BC (fast) corners together, as the flow sets them up. With both corners loaded, OpenSTA warns that the XOR, XNOR and half-adder arcs of the fast library do not match those of the slow one, so ``syn/pnr_corner.tcl`` times each corner again with only its own libraries. Each slack in the table is the worse of the two runs. At WC the two runs agree. At BC the corner alone is mostly the lower, by up to 31 ps in setup and 4.5 ps in hold, so the joint analysis alone would have been slightly optimistic there. The violation count is read from the router's log and must equal the number of entries in its DRC report. A unit fails on an unrouted net, a router violation, a negative slack, or a report line that is missing or cannot be parsed, and ``make pnr`` then fails.

The runs below used the RTL before the window alignment. Of the units in the table, ``jdb_loop``, ``jdb_chan_ctrl``, ``jdb_out`` and ``jdb_regs`` have changed since and were not laid out again.

Results of ``make pnr`` at 2,441 ps (cells after route, without fill and tap cells, slack in ps):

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

Every routed unit has no net left unrouted. ``jdb_fft_inbuf`` was stopped by hand after 20 minutes of detailed route, when the router's first pass had left 1,080 violations (mostly M2 end-of-line keep-out, spacing and shorts on M2 and M3) and its second pass had not yet reduced them. Its six ``fakeram7_2048x39`` macros set a die of 231 µm square at 40% utilization, and the router took 10 GB. ``jdb_reorder`` has not been run again since the hold buffer change. A separate run of its CTS with that change inserted 2,696 hold buffers and closed hold, but its eight macros would need a larger die still, and it was left out to avoid that memory on the shared machine.

The seven units past about 40,000 cells in the ``make unit-timing`` table (``jdb_map``, ``jdb_resampler``, ``jdb_halfband``, ``jdb_cp_track``, ``jdb_acq``, ``jdb_fft`` and ``jdb_chest``) and the whole design have not been placed and routed. None of them has been split into its submodules or run at a reduced size, so ``PNR_UNITS`` in the ``Makefile`` lists only the units below that size.

Gate-level checks
-----------------

``make gate`` runs three checks on unit netlists, outside CI. ``GATE_STAGE=synth`` (the default) takes the netlist that the flow synthesizes for the unit alone, and ``GATE_STAGE=route`` the routed netlist that ``make pnr`` writes, with its clock tree, hold buffers and tie cells. Combinational cells are simulated with the ASAP7 Verilog models of the platform. The library's flop models clock through delayed nets that only their timing checks drive, and Verilator cannot read their UDP tables, so ``dv/gate/asap7_flops.v`` models the flops from their liberty functions. The RAM macros use the behavioural models of the unit tests (``dv/unit/common/fakeram_models.sv``). The checks below ran on netlists of the RTL before the window alignment, as the layout did.

* ``make gate-sim`` runs the ``jdb_fft_sched`` netlist through ``test-sched``, with the testbench's bound checkers on its ports. A shell (``dv/gate/jdb_fft_sched_shell.sv``) gives the netlist the RTL ports, so the testbench is unchanged.
* ``make gate-x`` simulates each netlist in ``GATE_X_UNITS`` (by default the units of ``make pnr``) in Icarus. Every flop starts at X, reset is held for eight cycles with every other input at zero, and every control output must be known from the last reset cycle on, for 32 cycles. A control output is any one-bit output, any output named as a valid, ready, count, state, mode or flag, and the valid and request flags inside struct ports, which the netlist flattens and ``gate.mk`` lists by bit (``GATE_X_CONTROL_jdb_regs``, for example). A netlist with nothing to check fails. That rule came late, and before it the check of ``jdb_eq_derot``, whose only outputs are structs, had nothing to check and passed. AXI payload signals (``o_axis_tlast``, ``o_axil_rresp``) are checked only while their channel's valid is asserted, as the AXI rules require. With idle inputs those valids stay low, so the payload checks never fire in this test. The testbench is written by ``dv/gate/gate_x_tb.py`` from the netlist's ports.
* ``make gate-dv`` builds the small top level with the units in ``GATE_DV_UNITS`` replaced by their netlists and runs one CI test, ``e2e_4k_cp192`` by default. It passes when the test passes and its beat digest equals that of the RTL build. ``dv/gate/gate_shell.py`` writes each unit's shell from its RTL header, and a parameter other than the default is an error. ``jdb_window`` stays in RTL here, because the timing probe reads two of its internal signals.

.. list-table::
   :header-rows: 1

   * - Check
     - Netlists
     - Result
   * - ``make gate-sim``
     - ``jdb_fft_sched``, synthesized and routed
     - ``test-sched`` 9 passed, 0 failed, with both netlists
   * - ``make gate-x``
     - synthesized: ``jdb_chan_ctrl``, ``jdb_fft_sched``, ``jdb_window``, ``jdb_reorder``, ``jdb_out``, ``jdb_fft_inbuf``, ``jdb_regs``, ``jdb_derotator``, ``jdb_loop``, ``jdb_pilot_lock``, ``jdb_eq_derot``, ``jdb_eq``, and routed: ``jdb_chan_ctrl``, ``jdb_fft_sched``, ``jdb_window``, ``jdb_out``, ``jdb_regs``, ``jdb_derotator``, ``jdb_loop``, ``jdb_pilot_lock``, ``jdb_eq_derot``
     - every control output known, in every netlist
   * - ``make gate-dv``
     - synthesized: ``jdb_chan_ctrl``, ``jdb_reorder``, ``jdb_out``, ``jdb_fft_inbuf``, ``jdb_derotator``, ``jdb_pilot_lock``, ``jdb_eq_derot``, ``jdb_eq`` together, and routed: ``jdb_chan_ctrl``, ``jdb_out``, ``jdb_derotator`` together
     - ``e2e_4k_cp192`` passes with both, 448,320 beats with the RTL build's digest (d442b0d2d87dec9d), in 158 s against 15 s for RTL with the eight netlists

The X check first counted ``o_axis_tlast`` of ``jdb_out`` as control and failed, because that flop is not reset and stays X until the first beat. AXI4-Stream allows an unknown TLAST while TVALID is low, so the check was narrowed to the valid-qualified rule above. To see that the gate-level test can fail, one ``AO21x1`` cell of the scheduler netlist was changed by hand to ``OA21x2``, and ``test-sched`` stopped on ``a_first_tag``.

The netlist of the whole design has not been simulated, neither in a top-level test nor from X, and no unit past about 40,000 cells has a gate-level run.

Known issues
------------

Each line is a test that fails, a target that is not met, or a check that has not been built, with its reason. Tests on this list stay in the suite and are reported as ``XFAIL`` (``dv/known_failures.txt``).

Failing tests:

* ``first_symbols_after_correction``: MER 43.55 dB against 44.19 dB over the first 8 output symbols of a link that locks after one integer correction. Fill waits until a pattern period of symbols has run with the pulled-in resampler step, but the correction delays the lock by three symbols, so the wait ends early to keep the first valid symbol within its limit (21.86 symbols against 24). Three scattered-pilot phases in the store then still come from windows at the nominal step when output starts. Pulling the step on the first usable fit after lock instead of the second would land it one symbol earlier.
* ``clock_step_8k`` and ``clock_step_8k_coupled`` (``make dv-long``): one symbol falls below the checker's 20 dB floor (in both, symbol 566 at 20.0 dB before rounding, the symbol of the -10 to +10 ppm step). The instant step falls inside that symbol, so its two parts are sampled at different rates and it carries about -21 dB of inter-carrier interference before any correction can land. The re-pull of the tracking gear (Tracking page, Loops) sets the step from the second fit after the step, which shortens the time the following symbols carry that interference, but no loop can reach the symbol of the step itself. Because the test stops at that symbol, it reports no timing figure for the run.
* ``clock_step_8k_run`` (``make dv-long``): the same steps with the per-symbol floor at 15 dB, so the run reaches its end. Only the step symbol reads below 20 dB (19.96 dB), lock holds and no symbol is missing, but the timing error at the FFT input over the run is 0.1068 sample rms (peak 0.71, mean -0.004) against 0.02. Each instant 20 ppm step moves the windows by about 0.18 sample per 8K symbol until the re-pull lands about four symbols later, and those symbols dominate the rms. The figure for a steady clock is that of ``timing_8k_2000``.
* 34 directed acquisition seeds (``acq_seed_*``) and 2 of the 300 CI sweep cases (``acq_sweep_*``) in ``test-frontend``, see below.
* 16 of the 34 directed acquisition cases with a cyclic suffix (``acq_*_sfx``) and 47 of the 300 sweep cases with a suffix (``acq_sfx_sweep_*``) in ``test-frontend``. Most have a roll-off above three quarters of the prefix, where the suffix correction overshoots, or are cases where the correction does not apply (the 192 prefix with a roll-off of 64 at 17 dB, and roll-offs below half the prefix with echoes), so the boundary stays late (Acquisition page, suffix results).
* ``acq_set_ci_8k`` (``make dv-test``): seed 9,002, 8K with the 512 prefix and no roll-off. The window at the FFT input is 0.0259 sample rms from the backoff over output symbols 8 to 15 against 0.02 (mean +0.0250).
* 12 of the 24 small cases of the acquisition set (``make dv-long``) and their directed cases ``acq_set_seed_N`` (`Acquisition set`_, Missed cases). The window is 0.0204 to 0.0978 sample rms from the backoff against 0.02 at seeds 1, 2, 6, 9, 17, 18, 22 and 24. The MER of the first pattern period of output is 0.57 to 0.71 dB below the ideal receiver's at seeds 9, 13, 14, 16 and 22. The first output comes after 24.40 symbols against 24 at seed 11.
* Mutant row 1 survives ``test-frontend``. ``make prove-mutant-01`` proves it equivalent to the product (eqy, and a proof from reset of the two pair-register partitions), but both waivers are taken.

Targets not met:

* The large cases of the acquisition set (``acq_set_load_*`` and ``acq_set_ci_load``) have not been run.
* Acquisition. Over 3,300 seeded sweep cases (``make test-frontend`` and ``make sweep-acq``), 29 miss: 19 searches take more than 5 symbols (at most 6.81), 6 boundaries are 1 to 6 samples too early and 2 are 6 to 7 samples too late against the test's bounds, 1 angle error is 437 of 2^16, and 1 search reports a 192-sample prefix for a 256-sample one. With the transmitter's cyclic suffix, 47 of the 300 sweep cases of ``make test-frontend`` and 476 of the 3,000 of ``make sweep-acq`` miss, against 239 and 2,369 before the acquisition corrected for the suffix (Acquisition page, suffix results).
* ``make pnr`` has routed nine of the 12 units in its list without a failure, ``jdb_pilot_lock`` on its second run (`Layout`_). The runs used the RTL before the window alignment, and ``jdb_loop``, ``jdb_chan_ctrl``, ``jdb_out`` and ``jdb_regs`` have changed since without a new layout. ``jdb_reorder`` and ``jdb_fft_inbuf`` have not been routed, and ``jdb_eq`` was not reached in the time of the run. The seven units past about 40,000 cells and the whole design have not been placed, and ``make synth`` stops after the floorplan's first step.
* The gate-level checks have run on unit netlists only (`Gate-level checks`_). The netlist of the whole design has not been simulated.
* A full CI run takes 14.6 minutes with eight cores, over the 10-minute aim of the first CI steps but within the half hour set once coverage, proofs and mutants joined (`CI time`_).
* The branch and line figures count Verilator's points only. Expressions inside an arm (the terms of a condition) are not measured, and the arms of an ``if`` that end in ``return`` inside a function cannot be measured with Verilator 5.052 (`Coverage`_).

Weaknesses found by review or probes:

* The pass-1 fit in ``test-tracking`` is checked against a worst-case fixed-point bound (Tracking page, Fixed-point error of the fit). The largest errors seen are about a tenth of it, and its delay part (up to about 3e-4 sample for weak pilots) is looser than the fixed 1e-4 used before, so an error below the bound, such as a small bias, would pass. The fit quality is checked to within 200, a figure with no derivation.
* The acquisition boundary tolerance in ``test-frontend`` was set from the window requirement after the first results were seen.
* The thresholds of the acquisition's suffix check (an eighth and a quarter of the roll-off apart, a dip of a sixteenth of the roll-off and six standard deviations, and no dip test for a roll-off of 64 or more with a shift within 32 samples) and its suffix lead were chosen against the ``test-frontend`` sweep and tightened until the plain cases of ``make sweep-acq`` were unchanged. No analysis bounds how often a channel outside these sweeps takes echoes for a suffix.
* The reliability check of the end-to-end tests (mean within 3 dB of the true SNR) is the testbench's own limit, because the specification does not bound it. ``reset_values_8k`` passes it with a mean error of -2.99 dB.
* The discriminator of the window alignment (``jdb_align``) pulls in from about ±95 samples in 8K. Beyond that, or from about 40 samples in 4K with a backoff (a 4K case with a roll-off of 96 and a backoff of 48 read -19.1 for a window 42 samples late before the acquisition corrected for the suffix), it can settle on a wrong peak with ``o_ok`` set and move the windows further late. The acquisition now leaves the first windows within a few samples, so no test reaches this, but nothing in the design detects it.
* ``jdb_align`` is large for what it does (87,885 cells and 11,191 µm² alone in ``make unit-timing``, close to ``jdb_fft``), because each of its four windows keeps its own sums and its rotator runs on every beat.
* The timing pull-in margin is smallest at 8K and +10 ppm (0.38 ppm of 0.5 ppm in ``test-loop``), so an unlucky noise draw could exceed it.
* The isolation of the channels holds only once a channel is locked. Before lock, integer corrections and the return to search take effect when pass 2 decides them, so acquisition time can depend on the other channel's load.
* The half-band filter spreads each symbol edge by up to 29.5 samples either side, so a backoff below about 30 samples relies on the acquisition's boundary lead to keep the window clear of the next symbol.
* ``o_axis_tlast`` of ``jdb_out`` is not reset and stays X after reset until the first beat. AXI4-Stream allows this while ``o_axis_tvalid`` is low, and ``make gate-x`` checks it only then.
* The minimum input delay of the constraints is counted from an ideal clock, so a routed unit with RAM macros carries hold buffers on nearly every input path (2,008 in ``jdb_fft_inbuf``). Whether the whole design needs them depends on the clock insertion delay of the units that drive those inputs, which has not been measured.
* The AXI4-Lite ready outputs are gated combinationally by ``i_rst_n``, so there is a path from that input port to the ``o_axil_*ready`` outputs. It meets timing with the port delays of the constraints (``make synth``).
