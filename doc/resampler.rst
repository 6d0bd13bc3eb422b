Half-band filter and resampler
==============================

Each channel's front end starts with a half-band low-pass filter at the 409.6 Msps input rate (``jdb_halfband``) and a resampler (``jdb_resampler``) that takes the filtered stream down to the 204.8 Msps OFDM rate. The resampler first adds the half-sample phase of every filtered sample (``jdb_half_phase``), so that an 8-tap cubic Farrow interpolator works on a grid of half the input spacing. The timing loop steers the resampler through its step, one-shot phase adjustments and whole-sample skips, and from lock on all sample-clock drift and every window alignment is taken out here.

Half-band filter
----------------

The filter keeps the occupied ±96 MHz and removes everything beyond ±108.8 MHz. Without it, input at 108.8 MHz would fold onto the subcarrier at -96 MHz after the 2:1 rate change, and white input noise above the band would double the in-band noise, which costs up to 3 dB of MER.

It has 119 taps. Every even offset from the centre is zero except the centre itself, which is exactly 0.5, so only 30 coefficient pairs remain. The delay line shifts once per valid input and a cycle with ``i_valid`` low is not a sample. Mirrored taps are pre-added, each pair takes one 17 x 18 multiply, and the centre tap is a shift. The 30 products, the centre term and the rounding constant go through a five-level registered adder tree, and the last stage rounds and saturates to 16 bits.

The filter produces nothing for the first 118 valid inputs after reset, because its window is not yet full. From then on every valid input gives one output.

.. list-table:: Half-band timing
   :header-rows: 1

   * - Quantity
     - Value
   * - Output m
     - filter centred on valid input m + 59, counted from 0 after reset
   * - Latency
     - ``o_valid`` 9 cycles after the ``i_valid`` of input m + 118
   * - Coefficients
     - 18-bit signed, 18 fraction bits, ``jdb_halfband_coef_pkg``

Coefficients come from ``scripts/design_halfband.py``. It runs the Remez exchange on a 60-tap one-band prototype with its band edge at 192 MHz (twice the passband edge), and interleaves the result with the 0.5 centre tap. This is the usual construction that makes every even-offset tap other than the centre exactly zero and places the stopband edge at 204.8 - 96 = 108.8 MHz. The taps are then rounded to 18 bits.

Resampler
---------

Position
~~~~~~~~

The resampler keeps a position P in Q2.30 input samples. Output k is the input sequence interpolated at position P(k) + 3, where input 0 is the first valid input after reset, so the first output after reset (P(0) = 0) is input 3.

The Farrow runs on the grid of whole and half inputs, in which grid sample 2m is input m and grid sample 2m + 1 lies halfway between inputs m and m + 1. On this grid the output sits at 2P(k) + 6. Its window is the eight grid samples from 2 floor(P(k)) + 3 + b, where b is the first fraction bit of P(k), and mu is the rest of the fraction of 2P(k). For example, P = 10.3 gives b = 0, a window of grid samples 23 to 30 (inputs 11.5 to 15) and mu = 0.6.

Positions follow from the step and the adjustments:

* P(0) = 0.
* In the first cycle with ``i_rst_n`` high, P(1) = P(0) + S + A.
* In the cycle where output k issues, P(k + 2) = P(k + 1) + S + A.

S is ``i_step`` in that cycle. A is the sum of every ``i_phase_adj`` presented with ``i_phase_adj_valid`` since the previous update, not counting one presented in the update cycle itself, which goes to the next update. A positive adjustment samples later. The step and adjustments stay in input samples, so the loops see the same interface as with a Farrow on the input grid.

A skip K (``i_skip``, signed whole input samples, presented with ``i_skip_valid``) moves the position by whole inputs without passing through the accumulator:

* K > 0 adds K to P(k) of every output k that issues after the cycle of the skip.
* K < 0 adds a further -1 to each of the next \|K\| updates after the cycle of the skip.

A forward skip therefore only delays the next output until its pairs have arrived. A backward skip makes the next \|K\| outputs advance by one input instead of two. The window alignment uses both for the whole samples of its steps (Tracking page, Window alignment).

Pair m (whole and half sample of input m) is complete 6 cycles after input m + 4 arrives with ``i_valid``, because the half sample needs four inputs on either side. Every window lies within pairs floor(P(k)) + 1 to floor(P(k)) + 5. Output k issues in the cycle after pair floor(P(k)) + 5 is complete, or in the cycle after output k - 1 issued if that is later. It appears on ``o_valid`` exactly 12 cycles after it issues. This is the definition that the testbench's model and the timing probe use.

Through the half-band filter, resampler input m is centred on valid channel input m + 59, so output k corresponds to channel input position P(k) + 62. After reset the first output therefore samples channel input 62. With no input gaps it appears 155 cycles after the first input, and every output appears 93 minus the fraction of P cycles after the channel input at its position (65 inputs to the end of both filters, 9 cycles in the half-band filter, 6 in the half-phase stage, one issue cycle and 12 in the Farrow).

Operation
~~~~~~~~~

A signed count holds the number of pairs received past pair floor(P) + 5 of the pending output. It starts at -6 after reset, rises with each complete pair and drops by the integer advance floor(P(k + 1)) - floor(P(k)) when an output issues. An output issues whenever the count is zero or more. The accumulator always works one output ahead, so the 34-bit add of P, S and A feeds only registers and the issue decision is a sign bit.

A forward skip of K takes K off the count in its own cycle, so the count has 14 bits and holds a skip of up to 4,095 pairs. A backward skip loads a run counter with \|K\| and sets the pending adjustment to -1. Each update while the counter is not zero starts the next adjustment at -1 instead of 0 and counts down, so the 34-bit add of P, S and A keeps its three operands.

At a step of 2.0 the advance is 2 and outputs issue every other cycle of unbroken input. In the run of a backward skip the advance is 1, and outputs issue in every cycle that brings a pair, so the count of spare pairs stays where it was. An advance of 1, when a slow clock wraps mu or after an adjustment, can put two outputs in consecutive cycles. An advance of 0 only follows an adjustment, and then two outputs need the same newest input and also issue in consecutive cycles. The grid line behind the window holds three spare pairs (``LAG_MAX``) so that such an output still finds its window after the next pair has shifted in. An assertion checks that the count never exceeds ``LAG_MAX``.

.. list-table:: Operating range
   :header-rows: 1

   * - Condition
     - Limit
   * - S + A for every update
     - 0 to 4 samples, checked by an assertion
   * - Spare pairs in use
     - at most ``LAG_MAX`` = 3, checked by an assertion (one adjustment uses at most one)
   * - Skip
     - -4,095 to 4,095 input samples and not zero, never in the run of a backward skip or in the cycle of an adjustment, checked by an assertion

The nominal step is 2.0 (``32'h8000_0000``) and ±10 ppm with loop corrections stays far inside these limits. Adjustments of ±2 samples are accepted at a step of 2.0.

Datapath
~~~~~~~~

The half sample between inputs m and m + 1 is the sum over k = 0 to 3 of g_k (x[m - k] + x[m + 1 + k]). It takes four pre-adds, four 17 x 18 multiplies, two adder levels and a rounding stage per rail, and saturates to 16 bits like the filter output. Its line is cleared by reset, so the first pairs see zeros ahead of input 0 and pairs start with input 0. The whole sample is delayed to match, and both enter the grid line as one pair.

The half-band filter, the half-phase stage and the Farrow end in the same scaling function (``scale_sample`` in ``jdb_sample_pkg``). It takes a sum that already holds its rounding constant, drops the guard bits and saturates to 16 bits.

Sub-filter m of the cubic Farrow structure is symmetric about the window centre for even m and antisymmetric for odd m. The four tap pairs are therefore pre-added for m = 0 and 2 and pre-subtracted for m = 1 and 3, and each sub-filter takes four multiplies per rail instead of eight. Horner's rule then evaluates ((v3 u + v2) u + v1) u + v0 with u = mu - 1/2, one multiply or one add per stage. Every value carries four fraction bits below the output LSB in 23 bits, which holds the worst-case sums for full-scale input with one bit to spare. mu is truncated to 16 bits, a timing granularity of 7.6e-6 input sample.

.. list-table:: Resampler pipeline, by cycle after issue
   :header-rows: 1

   * - Cycle
     - Stage
   * - 1
     - window select from the grid line by lag and b, u = mu - 1/2
   * - 2
     - pre-add and pre-subtract of tap pairs
   * - 3
     - 16 coefficient multiplies per rail
   * - 4, 5
     - sub-filter sums v0 to v3
   * - 6 to 11
     - Horner, alternating multiply and add
   * - 12
     - round and saturate to 16 bits, ``o_valid``

Coefficients
~~~~~~~~~~~~

``scripts/design_farrow.py`` designs both tables into ``jdb_farrow_coef_pkg``. The half-phase taps g_k make the response 2 sum g_k cos((k + 1/2) w) flat across ±96 MHz in the minimax sense, solved as a linear programme, and are rounded to 18 bits with 17 fraction bits. Four pairs leave a peak deviation of -71 dB, where three would leave -54 dB.

The Farrow's 16 free coefficients are then fitted on 300 frequencies across ±96 MHz of the half-spaced grid and 201 values of mu. Because of the symmetry, the even sub-filters fit cos(w mu) and the odd ones sin(w mu) as two separate real least-squares problems. Lawson's reweighting over mu then minimises the worst band-averaged error power, and the result is rounded to 18 bits with 16 fraction bits.

A cubic in mu over one input sample cannot reach -60 dBc peak error at 96 MHz. Even the best cubic approximation of exp(j w mu) there is off by about 2 J4(w/2), or -56.5 dB, whatever the taps. On the half-spaced grid w is halved and this bound falls by about 24 dB, so the peak error is now set by the half-phase taps.

Modules
-------

Both filters keep their datapath in a module of one rail, instantiated once for I and once for Q with the same parameters. The unit modules around them hold only the control that both rails share, so each part is small enough to be laid out on its own.

.. list-table:: Module structure
   :header-rows: 1

   * - Module
     - Contents
   * - ``jdb_halfband``
     - fill count after reset, number format of the rails
   * - ``jdb_halfband_rail``
     - delay line, pre-adds, 30 multiplies, adder tree, rounding and saturation, output valid beside each stage
   * - ``jdb_resampler``
     - position accumulator, issue control, skips, mu delay, ``jdb_half_phase``, number format of the rails
   * - ``jdb_half_phase``
     - half sample of both rails, whole sample delayed to match
   * - ``jdb_farrow_rail``
     - grid line, window select, sub-filter products and sums, Horner, rounding and saturation

The rails take ``GUARD`` and ``ACC_W`` from their unit module, where the coefficient check reads them. Each half-band rail carries the output valid beside its own stages, while ``jdb_resampler`` delays ``o_valid`` and mu to match the Farrow rails.

Measured figures
----------------

Every figure below comes from ``make test-resampler``. The coefficient figures are computed from the committed packages, and the simulation figures from the half-band filter and resampler chained as in a channel. The Farrow figures are for the half phase and the Farrow together, against exact interpolation of the half-band output, over either parity of the window and every mu. The simulated input is 48 tones within ±95 MHz at 70 % of full scale plus three tones at 112, -150 and 190 MHz, together 20 dB below the in-band power. Input valid is low on 15 % of cycles at random and in six bursts of 10 to 60 cycles per segment, and every segment starts with a reset under traffic. The error is measured against the in-band tones alone, evaluated in double precision at the exact channel input positions P(k) + 62.

.. list-table:: Coefficient figures
   :header-rows: 1

   * - Figure
     - Value
   * - Half-band stopband peak beyond ±108.8 MHz
     - -66.3 dB
   * - Half-band passband peak deviation within ±96 MHz
     - 4.9e-4 (0.004 dB)
   * - Half-band passband error power, before equalization
     - 1.1e-7 of signal
   * - Folded white noise at 45 dB in-band SNR
     - 3.5e-12 of signal
   * - Half-phase peak deviation across ±96 MHz
     - -71.2 dB
   * - Farrow error power across ±96 MHz, worst mu (limit -60 dBc)
     - -74.3 dBc
   * - Farrow error power across ±96 MHz, averaged over mu
     - -78.2 dBc
   * - Farrow peak error, any frequency and mu (limit -60 dBc)
     - -68.9 dBc

The passband ripple is smooth across many subcarriers, so the one-tap equalizer removes it along with the channel. Its 1.1e-7 is an upper bound on what remains after equalization.

.. list-table:: Simulation figures (limit -55 dBc)
   :header-rows: 1

   * - Segment
     - Step
     - Adjustments (samples)
     - Error
   * - Nominal
     - 2.0 exactly
     - +0.372, -0.813
     - -68.9 dBc
   * - Fast clock
     - 2.0 (1 + 10 ppm)
     - -0.45 and +0.125 in consecutive cycles
     - -69.9 dBc
   * - Clock step
     - 2.0 (1 - 10 ppm), then 2.0 (1 + 10 ppm)
     - +1.37
     - -69.3 dBc
   * - mu sweep
     - 2.0 (1 + 300 ppm)
     - -1.6, +0.999
     - -68.9 dBc
   * - Skips
     - 2.0 (1 + 10 ppm)
     - -1.75, +0.4 and skips of +1, -1, +37, -45, +600, -300, -7, +1, -2 inputs
     - -68.5 dBc
   * - Skips, slow clock
     - 2.0 (1 - 10 ppm)
     - +1.75 and skips of -500, +4,095, -4, -3,000 inputs
     - -68.3 dBc

In every segment the testbench also checks the following:

* The half-band output matches a double-precision convolution with the committed taps to within 1 LSB, with the 9-cycle latency.
* The resampler output matches a double-precision Farrow of the committed tables to within 2 LSB. The Farrow runs on the same half-band output with half samples computed in the RTL's integer arithmetic.
* Every output issues exactly in the cycle that the position definition gives, and no complete window is left without an output.

One more segment drives a full-scale square wave with a -2.0 sample adjustment, so that both filters saturate and the zero-advance case occurs repeatedly.
