Verification plan
=================

The block is verified at three levels. Units with arithmetic or rules of their own have a testbench each, checked against Python (NumPy and SciPy) or a C++ model written from their own description. The scheduler and the FIFO have SymbiYosys proofs at small sizes. The whole block runs in a C++ Verilator testbench in which a transmitter and channel model make the stimulus and one transaction-level model of the interface specification predicts every output symbol. Expected values never come from the design. Every test runs with assertions on and from random initial state (``+verilator+rand+reset+2``), and every top-level test has a cycle watchdog.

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
     - fitted phase and delay, excluded and missing pilots, bank reservation, frame filtering, pass order
   * - ``test-lock``, ``test-loop``
     - pilot lock and loops
     - C++ model of the lock rules and a closed-loop plant
     - one correction per NCO generation, interferer rejection, scattered-pilot phase, loss of lock, loop convergence through a clock-offset reversal
   * - ``test-chest``, ``test-eq``
     - estimator and equalizer
     - C++ model of the estimator rules, double-precision equalizer
     - segments, short segments, holes, aging across a symbol-number wrap, sweep from random RAM, reliability

Proofs
------

``make formal`` runs the SymbiYosys jobs listed in the Formal proofs page: order, loss and duplication in the FIFO, and admission, framing and progress in the FFT scheduler.

Top-level tests
---------------

The CI set and the long set are listed with what each checks in the testbench's README (``dv/README.md``). The CI set runs a few hundred symbols per test with small invented pilot periods, most on the small build and the two-channel tests on the large build. The long set (``make dv-long``) holds the 2,000-symbol timing run, the clock-step run and the 8K MER run, and is not part of CI.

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
     - 67.3153
     - +67.3153
     - 0.0048
     - 67.3248
     - 0.0049
   * - ``clock_step_8k``
     - 62.6546
     - +62.6542
     - 0.2405
     - 62.8362
     - 0.0008

Both tests fail the limit on the mean alone. The window sits 62.7 and 67.3 samples after the ideal start, about one backoff (64), so it starts near the beginning of the useful part rather than one backoff ahead of it. In a 40-symbol run of the 4K link (roll-off 64, backoff 32), ``ACQ_BOUNDARY`` read 30.8 samples later than the transmitter model's prefix start, so the offset comes from where acquisition places the boundary on a tapered prefix. Pass 1 defines zero delay on the first fit after lock, so the loops hold this offset, and the output slope cannot show it. The spread about the mean is the tracking error proper, and in ``clock_step_8k`` it includes the symbols across the step from +10 to -10 ppm.

Cover points
------------

Each point is covered where the named test reaches it, which the test checks and reports.

.. list-table::
   :header-rows: 1

   * - Point
     - Test
   * - roll-off equal to the prefix during the blind search
     - ``rolloff_eq_prefix``, ``test-frontend``
   * - an exclusion band touching a continuous pilot at the band edge
     - ``band_edge_cp``, ``interferer_beside_cp``
   * - a map switch landing on the lock symbol
     - ``commit_on_lock_symbol``
   * - one channel reset mid-symbol while the other streams
     - ``two_channel_isolation``, ``reset_burst_isolation``
   * - a step that reverses the clock offset's sign
     - ``clock_step_8k`` (long set), ``test-loop``
   * - a window dropped for lack of room, a cut frame, a freed stale frame
     - ``axis_backpressure``, ``input_gap_cut``, ``relock_after_fade``
   * - a commit that is late, cancelled, or applied with the shadow locked
     - ``commit_rules``, ``cancel_after_apply``, ``commit_shadow_busy``
   * - a sample, an AXI4-Lite access and a stream handshake in the first cycle after each reset
     - ``reset_global``, ``reset_channel_port``, ``reset_channel_register``
   * - a beat held across a channel reset
     - ``reset_under_traffic``, ``reset_channel_port``, ``reset_channel_register``

Mutants
-------

``dv/mutants/table.csv`` lists one-line faults planted on lines drawn with ``shuf`` across the units by ``scripts/mutants.py``. These are deliberate test bugs, applied to a copy of the sources and never to the product. Each row gives the old text, the new text and the test expected to catch it.

Known issues
------------

Each line is a test that fails, a target that is not met, or a check that has not been built, with its reason. Tests on this list stay in the suite and are reported as ``XFAIL`` (``dv/known_failures.txt``).

Failing tests:

* ``commit_on_lock_symbol``: MER 43.84 dB against 44.34 dB for the ideal receiver, at the 0.5 dB limit.
* ``int_offset_edge``: MER 43.67 dB against 44.27 dB at a carrier offset of +0.50 subcarrier, 0.1 dB outside the limit.
* ``interferer_beside_cp``: MER 26.94 dB against 29.66 dB with a tone 25 dB above data beside a continuous pilot.
* ``relock_after_fade``: MER 43.49 dB after re-lock against 44.19 dB. The cause has not been found.
* ``reset_burst_isolation``: channel 0 MER 43.68 dB against 44.19 dB while channel 1 is reset eight times.
* ``mer_register_45db``: over 40 symbols from one pattern period after the first output, the ``MER`` register reads 42.94 dB on average against 43.93 dB measured by the testbench on the same symbols, and 11 symbols are outside the 1.0 dB tolerance (worst -5.42 dB, the last at the 34th symbol). The low readings come in three of the eight scattered-pilot classes, the first ones estimated after the pattern phase is found. Their residual starts about 10 dB above the noise and falls by about 1.2 dB per pattern period, the (7/8)² decay of an error in the time average at ``EST_AVG_TRACK`` = 3. What puts the error into those first estimates has not been found.
* ``mer_register_35db``: the same at 35 dB, 33.79 dB against 33.91 dB, 4 of 40 symbols outside 1.0 dB (worst -1.26 dB, the last at the 8th symbol).
* Mutant row 1 survives ``test-frontend``. The changed write condition of the correlator's packed delay line is not seen by the acquisition test.
* Mutant row 12 survives ``test-lock``. Extra reads of the scattered-pilot sum register file cannot be seen by the unit test, and no equivalence proof was run.

Targets not met or not measured:

* Farrow error: the error power averaged across ±96 MHz is -65.7 dBc at the worst fractional position, but the peak error at the band edge is -53.6 dBc against the -60 dBc target. A cubic-in-mu Farrow cannot go below about -56.5 dB there (Half-band filter and resampler page).
* Acquisition search at the register reset values takes up to 5.01 symbols at the worst start phase against a budget of 5 (``test-frontend`` allows 6). Over other seeds, 7 of 94 roll-off-equal-to-prefix cases miss on angle, boundary or detection.
* Of the long set (``make dv-long``), only ``timing_8k_2000`` has been run on the current design: it passes with 0.0049 sample rms timing error and a worst common phase of 0.0028 rad over 1,992 symbols. The clock-offset step, the 8K MER run with four exclusion bands and the 400-symbol two-channel load have not been run.
* ``make synth`` has not completed on the full design. The hierarchical flow stopped with a Yosys crash in ``opt_clean``, and the flat run of the small build was stopped after an hour in technology mapping. ``make pnr`` and the gate-level checks have not been run.
* Coverage (lines, branches and the cover points above) is not collected yet.
* Proofs cover the FIFO and the FFT scheduler only. The tag queue, the output FIFO and the symbol bank reservations have assertions but no proof.
* A full CI run took 23 minutes on an 8-core machine, over the 10-minute aim, and will take longer on 2 cores. Elaboration of the flattened design alone takes about 7 minutes.

Weaknesses found by review or probes:

* The pass-1 fit tolerances in ``test-tracking`` were widened from 5e-5 to 1e-4 sample after a noisy 8K symbol reached 7.5e-5. No fixed-point analysis backs either figure.
* The acquisition boundary tolerance in ``test-frontend`` was set from the window requirement after the first results were seen.
* The reliability check of the end-to-end tests (mean within 3 dB of the true SNR) is the testbench's own limit, because the specification does not bound it. ``reset_values_8k`` passes it with a mean error of -2.99 dB.
* The FFT saturates with an interferer 20 dB above data at the recommended 4K schedule, so the end-to-end tests use 15 dB. Which interferer level the block must take has not been specified.
* The clock-offset reversal is tested in the loop unit test with coupling off only.
* The timing pull-in margin is smallest at 8K and +10 ppm (0.38 ppm of 0.5 ppm in ``test-loop``), so an unlucky noise draw could exceed it.
