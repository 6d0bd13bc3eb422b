Common arithmetic blocks and derotators
=======================================

These blocks are shared by the receiver's units: a complex multiplier, CORDIC rotation
and vectoring, a reciprocal, the RAM wrappers and the two derotators built on the
CORDIC. Every block is fully pipelined and takes a new input every cycle. A stage holds
at most one multiply or one adder of about 32 bits, so all of them close at 409.6 MHz.
The arithmetic blocks have no reset. Their valid pipelines flush within their latency
once the source holds its valid low, which it does while it is in reset. The two
derotators reset their own valid pipelines, so a channel reset drops whatever is in
flight.

Formats and latencies
---------------------

Latency is counted in cycles from an input valid to its output valid. Angles wrap, with
a full turn equal to 2 to the power of the angle width.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
     - Formats
     - Latency
   * - ``jdb_cmult``
     - a × b, or a × conj(b) with ``i_conj_b``
     - signed inputs, result shifted right by ``SHIFT``, rounded half up and saturated
       to ``OUT_W`` bits
     - 3
   * - ``jdb_cordic_rot``
     - (re + j im) × exp(+j angle)
     - signed ``WIDTH`` data, signed ``ANGLE_W`` angle, unity gain, saturated
     - (``ITER`` + 1)/2 + 2
   * - ``jdb_cordic_vec``
     - magnitude and atan2(im, re)
     - signed ``WIDTH`` data, unsigned ``WIDTH`` magnitude, signed ``ANGLE_W`` angle
     - (``ITER`` + 1)/2 + 2
   * - ``jdb_recip``
     - 1/x = ``o_mant`` × 2^-(``OUT_W`` - 1) × 2^-``o_shift``
     - unsigned ``IN_W`` input, ``o_mant`` unsigned Q1.(``OUT_W`` - 1) in [0.5, 1],
       ``o_shift`` the position of the leading one, ``o_zero`` for x = 0
     - 8
   * - ``jdb_derotator``
     - sample × exp(-j 2π phase / 2^32)
     - ``iq16_t`` in and out, rounded and saturated
     - 12
   * - ``jdb_eq_derot``
     - pass-2 bin rotation by phase, slope and backoff ramp
     - ``iq18_t`` bins, ``fit_t`` phase in turns × 2^32, delay in Q13.19 samples
       modulo 8,192
     - 15
   * - ``jdb_ram_sp``, ``jdb_rf_1r1w``
     - single-port RAM, one-read one-write register file
     - registered read data, held until the next read
     - 1

Accuracy
--------

The complex multiplier is exact: its output equals the rounded and saturated integer
result. The other bounds below are per output component against double-precision
arithmetic on the same integer inputs, where |v| is the input magnitude in LSBs. The
unit test checks every bound on random and full-scale vectors, and the last column gives
the worst error it saw.

.. list-table::
   :header-rows: 1

   * - Block and parameters
     - Bound
     - Worst seen
   * - ``jdb_cordic_rot`` 18/18/16
     - \|v\| × (atan(2^-(``ITER`` - 1)) + 2^-(``WIDTH`` + 1)) + 1 LSB
     - 6.04 LSB at \|v\| = 2^17 √2
   * - ``jdb_cordic_rot`` 16/20/18
     - same formula
     - 0.84 LSB
   * - ``jdb_cordic_vec`` 18/18/16, magnitude
     - \|v\| × 2^-(``WIDTH`` + 1) + 1 LSB
     - 0.68 LSB
   * - ``jdb_cordic_vec`` 18/18/16, angle
     - atan(2^-(``ITER`` - 1)) + 1/\|v\| rad + 1 angle LSB
     - 11 angle LSB at \|v\| ≥ 256
   * - ``jdb_recip`` 32/18
     - 1 LSB of ``o_mant``
     - 0.79 LSB
   * - ``jdb_derotator``
     - \|v\| × 1.83e-5 + 1 LSB
     - 0.93 LSB
   * - ``jdb_eq_derot``
     - \|v\| × 1.25e-5 + 1 LSB
     - 2.27 LSB at full scale

Two of these deserve a note. With the default 16 iterations the rotator's residual
angle is about 3e-5 rad, which is already comparable to one LSB of an 18-bit angle,
so a full-scale 18-bit vector can be off by several LSBs. Users that need better take
``ITER`` = 18 and ``ANGLE_W`` = 20, as both derotators do. The vectoring angle of a short
vector is limited by the few guard bits below the data LSB (5 for 16 iterations), so
the angle of a vector of length 256 is good to about 1e-4 rad. Where a precise angle of
a small vector matters, scale the vector up before the CORDIC.

CORDIC pipeline
---------------

Both CORDICs carry x and y with two integer guard bits and log2(``ITER``) + 1 fraction
bits below the data LSB, and the angle with log2(``ITER``) + 2 fraction bits. The rotator
first turns the input by a multiple of 90 degrees, so the residual angle lies within
±45 degrees. The vectoring block turns inputs in the left half-plane by a half turn and
starts its angle at π. Each of the next (``ITER`` + 1)/2 stages does two iterations, and
the last stage multiplies by the inverse CORDIC gain, a constant computed at
elaboration, then rounds and saturates. The arctangent table is also computed at
elaboration from the parameters.

The iteration stages of both blocks are one module, ``jdb_cordic_chain``, which strings
``jdb_cordic_stage`` instances together. Its ``VECTORING`` parameter chooses whether each
step drives the angle or y towards zero, and nothing else differs. The rotator leaves
the chain's final angle unused and the vectoring block its final y.

Reciprocal
----------

The reciprocal normalizes x = m × 2^e with m in [1, 2) over three stages (leading zero
bytes, byte shift, then bit shift and exponent). A 256-entry table indexed by the eight
mantissa bits after the leading one gives a 12-bit seed y0, equal to one over the middle
of its interval. One Newton-Raphson step y1 = y0 (2 - m y0) follows over three stages
with one multiply each. The step always lands slightly low, so the final rounding adds
a quarter LSB on top of the usual half. The result is clamped to 1.0, and when 1/m lies
within half an LSB of 0.5 the output is exactly 0.5. The seed table is the generated
package ``jdb_recip_seed_pkg``, written by ``scripts/gen_recip_seed.py``.

Derotator
---------

The NCO holds minus the accumulated phase in 32 bits. A valid sample is rotated by the
phase accumulated before it, and the phase then advances by ``i_freq``. A phase
adjustment given with ``i_phase_adj_valid`` is added once in the same cycle, so it
applies from the next sample on. The top 20 bits of the phase drive an 18-iteration
rotator. The accumulator starts half an angle LSB up, so taking the top bits rounds the
angle to nearest. ``o_nco_gen`` counts ``i_freq_step`` pulses. It is delayed by the same
12 cycles as the samples, so every output sample shows the generation in force when it
entered, and a sample entering with ``i_freq_step`` still carries the old generation.
All NCO state returns to zero phase and generation 0 on reset.

Pass-2 derotator
----------------

At ``i_p2_start`` the block captures the mode and backoff from ``i_p2_tag`` and the phase
and delay from ``i_fit``. A beat in the same cycle as ``i_p2_start`` already uses the new
values. For subcarrier k, with f = k - N/2, the bin is turned by

   -(phase / 2^32 + delay × f / (N × 2^19)) + backoff × f / N turns.

We hold the angle in turns × 2^32. At capture, D = backoff × 2^19 - delay and the
negated phase are formed, and the angle of each beat is -phase + D × f', where f' is f
in 8K and 2f in 4K, a 13-bit value taken straight from the index bits. D is formed in
32 bits and wraps modulo 8,192 samples like the delay. A wrap changes D × f' by a
multiple of 2^32, a whole number of turns, so the rotation is exact for a delay of any
size. D × f' is needed modulo 2^32 only, so it is split into two narrow multiplies
(19 × 13 and 14 × 13) in one stage, and two further stages add the phase and the upper
partial product into a 20-bit angle. An 18-iteration rotator follows. Because the angle
comes from the index of each beat, gaps in the stream and the order of the beats do not
matter. Pad beats leave with a zero bin, and every other beat field and ``o_info`` pass
through unchanged, 15 cycles later.

RAM wrappers
------------

In simulation and by default both wrappers are flop arrays. With ``JDB_ASAP7_MACROS``
defined, an array of more than 4,096 bits is tiled onto ASAP7 macros, and smaller
arrays stay in flops.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Depth
     - Macro
   * - ``jdb_ram_sp``
     - over 256
     - ``fakeram7_2048x39``
   * - ``jdb_ram_sp``
     - 256 or less
     - ``fakeram7_256x32``
   * - ``jdb_rf_1r1w``
     - over 64
     - ``fakeregfile_128x64``
   * - ``jdb_rf_1r1w``
     - 64 or less
     - ``fakeregfile_64x64``

The array is split into banks in depth and columns in width. The upper address bits
select the bank through its enable, and a registered bank index picks the read data.
The macros drive their output on every enabled cycle and not at all when disabled, so
the wrapper keeps a copy of the last read and shows it until the next one. This keeps
the flop behaviour exactly, where a write or an idle cycle leaves the read data
unchanged. In the register file a read of the word being written in the same cycle is
undefined in the macro, where the flop model returns the old word. An assertion flags
such a read for every array that maps to a macro, in flops as well. An instance whose
bypass throws that read data away asserts ``i_drop`` with the read, which exempts it,
and every other instance ties ``i_drop`` low. ``syn/jdb_fakeram_stubs.v`` declares the macros as black boxes
for Yosys runs that do not read their Liberty files.

Verification
------------

``make test-common`` builds each block in Verilator with assertions on and runs it
against double-precision or exact integer models written from the definitions above.
The CORDICs and the multiplier are run at two parameter sets each, and the RAM wrappers
with flops and with macro models that scramble their output between reads. The pass-2
derotator runs 16 symbols in both modes, with delays of a few samples, full-range words,
delays of 200 to 900 samples, and four such delays moved by whole multiples of N beyond
the word's range, which the model takes unwrapped.
