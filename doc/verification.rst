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
   * - an AXI4-Lite access in the first cycle after each reset
     - ``reset_under_traffic``
   * - a beat held across a channel reset
     - ``reset_under_traffic``

Mutants
-------

``dv/mutants/table.csv`` lists one-line faults planted on lines drawn with ``shuf`` across the units by ``scripts/mutants.py``. These are deliberate test bugs, applied to a copy of the sources and never to the product. Each row gives the old text, the new text and the test expected to catch it.

Known issues
------------

This list is filled in with what the last run showed.
