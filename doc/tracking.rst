Tracking
========

Every symbol of a channel lands in one of the channel's two symbol banks and then takes two passes. Pass 1 fits the symbol's common phase and delay on the continuous pilots. Pass 2 reads every subcarrier in ascending order for the derotator, estimator and equalizer. Pilot lock watches the pass-2 stream to find the integer carrier offset before lock, the scattered-pilot phase during the fill, and loss of lock afterwards. The loops run once per symbol on the pass-1 fit and steer the NCO and the resampler.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Job
   * - ``jdb_reorder``
     - two symbol banks, reservations, pass sequencer
   * - ``jdb_cp_track``
     - pass 1, per-pilot pipeline and accumulators
   * - ``jdb_track_solve``
     - 2x2 least-squares solve and fit quality, sequenced once per symbol
   * - ``jdb_track_mul``
     - pipelined signed multiplier with two partial products (latency 3)
   * - ``jdb_pilot_lock``
     - bin energy, integer offset decisions, lock watch
   * - ``jdb_lock_trial``
     - integer offset trials over one symbol
   * - ``jdb_lock_sp``
     - scattered-pilot residue sums and pattern index
   * - ``jdb_loop``
     - carrier and timing loops, correction queue and the kept corrections in flight
   * - ``jdb_loop_pull``
     - timing pull-in and clock-step catch-up decisions, reciprocal of the symbol length
   * - ``jdb_loop_align``
     - window alignment steps, the kept steps with their targets and totals, and the pass-1 jump
   * - ``jdb_loop_land``
     - landing sequence of an alignment step: skip, fractional piece and NCO phase step
   * - ``jdb_align``
     - fine-timing discriminator on the estimate stream
   * - ``jdb_align_solve``
     - residual delay of each discriminator window, sequenced once per symbol

Symbol banks
------------

Each bank holds ``N_MAX`` bins of 36 bits in one single-port RAM. The scheduler admits a frame only while ``o_bank_avail`` is high, and each admission adds a reservation. ``o_bank_avail`` is high while the reservations plus the banks that are filling or queued for their passes number fewer than two. A bank whose passes are running does not count, because its passes end about 4,500 cycles after they start and the frame's first bin leaves the FFT about 8,200 cycles after its admission. Reserving a bank at the admission instead would hold it for about 16,800 cycles in 4K, longer than two 4K windows at the 192 prefix when admissions fall 8,192 cycles apart, so windows would be dropped.

The first bin of the next frame of this channel (``tag.channel`` equal to the ``CHANNEL`` parameter, ``i_fft_discard`` low) takes a reservation and claims a free bank (bank 0 first), and every bin of the frame is written at ``bin_to_index(bin_num, mode)``. A discarded frame changes nothing. A frame that finds no reservation, or no free bank because the output held a pass back, is dropped and raises ``o_bank_collision`` and ``o_sym_done`` for its table bank.

When the last bin has been written, a frame that is cut or carries an old epoch frees its bank at once (``o_frame_cut`` if cut) and raises ``o_sym_done``. Any other frame joins the pass queue. ``o_fft_saturation`` pulses for a written frame whose last bin has ``i_fft_sat`` set.

The sequencer takes queued banks in order and runs one pass at a time. A bank whose epoch has gone stale while it waited is freed without passes. Otherwise:

#. ``o_p1_start`` with ``o_p1_tag``. Pass 1 reads the bank through ``i_p1_rd_en``/``i_p1_rd_addr`` and the data appears on ``o_p1_rd_data`` three cycles later. Pass 1 ends with ``i_p1_done``.
#. ``o_p2_start`` with ``o_p2_tag``, which is held until the next ``o_p2_start``. ``o_p2_emit`` is set if the channel is in TRACK at that moment.
#. In every cycle with ``i_p2_space_ok`` the next beat appears on ``o_p2_issue``: indices 0 to N-1 (``first`` on 0, ``last`` on N-1), then ``EST_HALF_MAX`` pad beats with indices N, N+1 and so on, wrapped to 13 bits. ``o_p2_beat`` is the same beat three cycles later with the bin from the bank (zero on pad beats).
#. ``P2_PIPE_MAX`` cycles after the last pad beat, ``o_p2_done`` and ``o_sym_done`` pulse and the bank is free.

``o_pass_busy`` is high from ``o_p1_start`` to ``o_p2_done``. ``o_sym_done`` pulses once per admitted symbol, at most once per cycle, and ``o_sym_done_bank`` gives the symbol's table bank. When a frame event and the end of a pass meet in one cycle, the end of the pass waits a cycle.

Pass 1 fit
----------

For each entry of the symbol's CP list that is not excluded we read the bin Y and the estimator store entry H at the same subcarrier and form

.. math::

   z = Y \cdot \overline{H} \cdot (1 - 2\,\mathrm{ref}), \qquad x = f / N, \quad f = k - N/2

The angle of z is the symbol's phase at that pilot against the store, in turns. We subtract the prediction and wrap the result to half a turn:

.. math::

   r = \mathrm{wrap}\bigl(\arg z - (\phi_{m-1} + p_\phi) - (\tau_{m-1} + p_\tau - \beta)\, x\bigr)

Here φ is the unwrapped phase (turns) and τ the delay (samples) of the previous symbol, p is the prediction from the loops and β is the window backoff from the tag. Pass 2 removes the backoff ramp before the store is updated, so the raw bins read here carry a ramp of -β·x turns against the store. It is taken out of the prediction only and never reaches φ, τ or the loops. With weights w = \|H\|² (zero where the store has no valid entry or reports the pilot as an outlier, as described in "Channel estimator, equalizer and output", Store) we solve the weighted least-squares fit r ≈ a + b·x:

.. math::

   \begin{bmatrix} S_0 & S_1 \\ S_1 & S_2 \end{bmatrix}
   \begin{bmatrix} a \\ b \end{bmatrix} =
   \begin{bmatrix} T_0 \\ T_1 \end{bmatrix}, \qquad
   S_j = \sum w x^j, \quad T_j = \sum w x^j r

and add the result to the accumulators: φ_m = φ_{m-1} + p_φ + a and τ_m = τ_{m-1} + p_τ + b. Pass 2 then derotates subcarrier k by exp(-j2π(φ_m + (τ_m - β) f/N)), so the store stays in the derotated domain and the residual of the next symbol is one symbol's drift.

Because pass 2 keeps the store frame fixed, τ also takes up every window alignment step, and the alignment can move the windows by up to ±1,024 samples. We therefore keep τ in signed Q13.19 samples and let the 32-bit word wrap, so it holds τ modulo 8,192 samples. Nothing is lost by the wrap. With f an integer, the derotation depends on τ - β only modulo N, and N divides 8,192 in both modes. Pass 1 forms the predicted slope τ_{m-1} + p_τ - β in 31 bits (Q13.18), which wraps in the same way, and x·2^14 is even, so a wrap moves the predicted angle at every pilot by whole turns. The prediction p_τ and the solve's b are small and never wrap. ``delay_delta`` is the difference of two wrapped words and is exact as long as the true change stays below 4,096 samples. For example, a delay that walks to -4,700 samples reads +3,492 samples, and pass 2 turns every bin exactly as it would for -4,700.

The fit quality is taken from the weighted residual left by the fit, σ² = (Q - a T_0 - b T_1) / S_0 with Q = Σ w r², in turns²:

.. math::

   \mathrm{quality} = \min\bigl(65535,\ \max(0,\ 65536\,(1 - 16\,\sigma^2))\bigr)

A symbol whose residuals are uniformly random (σ² = 1/12 turn²) reads zero.

A CP list entry that is out of order is skipped exactly as the type stream skips it ("Interface specification", Subcarriers). We keep the stream's position while walking the list. An entry above it is read and becomes the new position, and any other entry is dropped before its reads and moves the position on by one. Pass 1 and the users of the pass-2 stream therefore see the same pilots. A skipped entry is usually a data cell, and one such cell in every fit is enough to cost over 10 dB of MER.

The pilot pipeline takes one pilot per cycle and about 30 cycles of latency. Because the fit does not change when every weight is scaled by the same factor, the weights are scaled per symbol to the level of its pilots, so a weak signal or a schedule with many halving stages loses no pilot. Before the fit, a first walk of the list reads only the store and ORs together \|H\|² of every pilot that the fit will use, which gives the leading one of the largest. The weight is \|H\|² scaled by a power of two so that this largest value lands in [2^14, 2^15), and floored. For example, a symbol whose strongest pilot has \|H\| = 100 (\|H\|² = 10,000, leading one at bit 13) takes every \|H\|² times two. The top weight stays one bit below 2^15, so S_0 of 255 pilots in units of 2^-8 stays below 2^31. The angle comes from an 18-bit CORDIC after bin·conj(H), halved and rounded, has been scaled on its leading one. The terms are kept in units of 2^-8 of a weight in 25 bits and are rounded to nearest, because truncation biases the small terms of weak pilots. The solve normalizes all six sums on S_0 (which bounds the others), runs six products through one multiplier, takes the reciprocal of the normalized determinant and runs five more products for the result and the quality. A symbol with 96 pilots finishes pass 1 in about 290 cycles, of which the level walk takes the list length and about 15 cycles. Every valid bit of the pilot pipeline is reset, because a channel reset can last a single cycle and a pilot left in the pipe would otherwise enter the next symbol's sums.

The fit is ``ok`` when at least four pilots have a nonzero weight, the determinant is usable, and the phase change stays within half a turn and the delay change within two samples. When the fit fails, the accumulators follow the prediction once a fit has been ok since the last search. Before that they hold zero, so the first symbol with valid store entries after lock defines zero phase and delay. The accumulators return to zero in SEARCH.

.. list-table:: Fit result (``fit_t``)
   :header-rows: 1

   * - Field
     - Format
   * - ``phase``, ``phase_delta``
     - turns × 2^32, signed
   * - ``delay``, ``delay_delta``
     - OFDM samples, signed Q13.19, modulo 8,192 samples
   * - ``quality``
     - unsigned, as above
   * - ``ok``
     - enough pilots and a usable solve (the quality threshold is applied by its users)

Fixed-point error of the fit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The phase and delay of an ok fit differ from the same fit in double precision, on the same weights and prediction, by less than a bound that depends on the symbol's pilots. We add up three parts, each given here for the phase change a. The delay change b takes the other row of the inverse matrix, as shown.

Residuals. A residual can be off by

.. math::

   e = \frac{\operatorname{atan}(2^{-15}) + (1 + 1.5\sqrt{2})/L}{2\pi} + 2 \cdot 2^{-18} \ \text{turn},
   \qquad L = \min\bigl(2^{16},\ |Y \overline{H}| / (2\sqrt{2})\bigr)

The first part is the angle bound of the vectoring CORDIC ("Common arithmetic blocks and derotators", Accuracy) for an input of length L, whose components are each off by up to 1.5 LSB (half from the rounded product, one from the scaling shift). The two angle LSBs are the CORDIC's output and the floor of the predicted slope at the pilot. The truncation of the prediction to 18 bits does not count, because the solve's result is added back to the same truncated prediction. The solution is linear in the residuals, so these errors move it by at most

.. math::

   \Delta a_r = \sum w\, e\, \frac{|S_2 - S_1 x|}{D}, \qquad
   \Delta b_r = \sum w\, e\, \frac{|S_0 x - S_1|}{D}, \qquad D = S_0 S_2 - S_1^2

Sums. For n weighted pilots, in weight units, S_0 is exact, S_1 and T_0 are off by at most n/2 · 2^-8, and S_2 and T_1 by 0.75 n · 2^-8, because their terms are formed from the rounded S_1 term and then rounded again. The solve shifts all sums by s = 30 - lead(S_0) and keeps 24 bits, so when s is below 8 each also loses up to 2^-s. With these bounds δ on the sums,

.. math::

   \Delta a_s = \frac{S_2 \rho_0 + |S_1| \rho_1}{D}, \qquad
   \Delta b_s = \frac{|S_1| \rho_0 + S_0 \rho_1}{D}, \qquad
   \rho_0 = \delta T_0 + \delta S_0 |a| + \delta S_1 |b|, \quad
   \rho_1 = \delta T_1 + \delta S_1 |a| + \delta S_2 |b|

where \|a\| and \|b\| are taken 2^-18 larger to cover the truncated prediction.

Solve. The products are exact. Flooring the determinant into [2^23, 2^24) and the numerators with it adds (1 + \|a\|) · 2^-23. The reciprocal is within one LSB of its mantissa (same page, Accuracy), which is at least 2^16, and adds \|a\| · 2^-16. The delay takes \|b\| in both. The output floors add 2^-32 turn to the phase and 2^-19 sample, the LSB of the delay word, to the delay. The wrap of the delay adds no error, so the delay is compared with the model modulo 8,192 samples.

The bound is the sum of the three parts. A fit that fails follows the prediction from the last result, so it keeps that result's bound. For 78 weighted pilots with estimates of 2,048 to 16,384 LSB in 4K mode, the bound is about 2.1e-5 turn and 9.0e-5 sample, and the residuals dominate. The same pilots at 1/32 and 1/128 of that level, with noise of one LSB, give 3.1e-5 turn and 1.3e-4 sample, and 2.8e-4 turn and 1.1e-3 sample, where the short CORDIC input of the weak pilots makes up most of it. ``make test-tracking`` computes the bound for every symbol from the double-precision sums of its model and checks the phase and delay against it. Over its 24 runs (1,844 fits) the largest errors were 17 % of the phase bound and 12 % of the delay bound. The quality is checked to within 200 of the model, a figure without such a derivation.

Area
~~~~

``syn/unit_timing.sh jdb_cp_track`` (the flow of ``make unit-timing``) gives 54,919 cells, 3,763 flops and 7,082 µm² with a slack of +944 ps. Before the changes below it gave 58,431 cells, 4,642 flops and 7,640 µm². To see where the cells go, we ran the script of ``syn/unit_timing.sh`` once more by hand with the hierarchy kept (``synth`` without ``-flatten``, no make target). Nothing is then optimized across module boundaries, so the totals are higher (68,945 cells before and 63,903 after):

.. list-table:: Largest consumers, hierarchy kept
   :header-rows: 1

   * - Consumer
     - Cells before
     - Cells after
     - What it does
     - Waste
   * - ``jdb_cp_track`` itself
     - 22,467
     - 21,903
     - per-pilot pipeline, with eight multipliers (two squares for the weight, the predicted slope and five term products) and about 2,000 flops
     - The prediction rode through the 12 stages of the angle pipe as 18 bits per stage, although it is constant over a pass. It is now formed two stages before the residual. The multipliers must run at one pilot per cycle.
   * - CORDIC (``jdb_cordic_vec`` and its eight stages)
     - 15,707
     - 15,707
     - angle of Y·conj(H), 25-bit x and y
     - No. Its magnitude and the gain product behind it are unused and drop out of the flat run.
   * - ``jdb_cmult``
     - 10,956
     - 10,956
     - Y·conj(H), four 18×18 products
     - No, one pilot per cycle.
   * - ``jdb_track_solve`` itself
     - 10,311
     - 6,007
     - normalization, determinant, checks and quality, 1,237 flops before and 555 after
     - Yes. It copied the six sums, which its caller holds anyway, kept six normalized copies from six shifters, and kept all six products of the first group. Two shifters now sit at the multiplier's operands, and each determinant or numerator is formed as the second product of its pair arrives.
   * - ``jdb_track_mul``
     - 5,022
     - 5,022
     - the solve's 26×24 multiplier
     - No, it already serves all eleven products of a symbol.
   * - ``jdb_recip``
     - 4,482
     - 4,308
     - reciprocals of S_0 and of the determinant
     - No, one block for both.

No register array of the unit belongs behind a RAM wrapper. The largest one is the angle pipe, 12 stages of 32 bits, which is read at one place and is far below the size from which ``jdb_rf_1r1w`` uses a macro. The solve keeps its NORM, DET and RESID states as idle cycles, so a full solve still takes 42 cycles. A copy of the ``test-tracking`` testbench that prints the fit words gives the same words on all 24 runs before and after the changes, and ``e2e_4k_cp192`` and ``reset_values_8k`` keep their beat digests (637c74c85b47b92b and f8e6174b6d094276). The figures in this section were taken before the delay moved to Q13.19 and have not been measured since. That change keeps the widths of the ramp register and of its product.

Pilot lock
----------

Bin energy. Every pass-2 beat gives the energy \|Y\|²/2^s, cut to an integer and saturated to 24 bits. Pad beats carry zero energy and no flags. All the decisions below compare energies of one symbol with each other, so we scale the energy per symbol to the level of the bins, and the decisions read the same from full scale down to bins of a few LSB. The shift s of a symbol is the smallest shift, at most 12, that brings the largest \|Y\|² of the non-excluded subcarriers of the symbol before it below 2^16. For example, continuous pilots of 8,000 LSB (\|Y\|² of 6.4·10^7) give s = 10, and pilots of 128 LSB give s = 0, where the energy is \|Y\|² itself. The largest energy then lies in [2^15, 2^16), so the level can rise by 24 dB from one symbol to the next before an energy saturates. In FILL and TRACK the shift falls by at most one per symbol, so the bins of a signal that returns after up to 8 silent symbols still fit. After reset s is 12, and at a low level the first symbol reads almost no energy and is not strong.

Integer offset. In COARSE and PILOT_LOCK, a 17-subcarrier window of energies and flags slides along the stream. When its centre c is a continuous pilot and no subcarrier in c-8..c+8 is excluded, trial d (d = -8..+8) adds the energy at c+d. After the last pad beat the trials are scanned for the best one (ties keep d = 0, then the lowest d) and tested against ``LOCK_THRESHOLD``: the best trial is strong when its energy is more than ``LOCK_THRESHOLD``/2^12 times the mean of the 17 trials. With continuous pilots boosted by 6 dB over data of the same mean power, the true trial reads about 68/20 = 3.4 times the mean, so the threshold must be set below that (the unit tests use 0x2800, which is 2.5). For a symbol of the current NCO generation:

* a strong nonzero best trial d requests one correction (``o_int_corr`` = d, positive when the pilots appear at higher indices), unless a correction was already requested in this generation;
* a strong d = 0 counts towards lock, and ``o_lock`` pulses in PILOT_LOCK when ``LOCK_CONFIRM`` consecutive symbols have counted;
* anything else restarts the count.

A symbol of an older generation still carries the last correction, so its best trial is compared with that correction. It never requests a correction or counts towards lock, and it restarts the count unless it is strong and equal to the correction. A correction beyond ``MAX_CORRECTIONS`` in one acquisition raises ``o_loss`` instead.

Scattered-pilot phase. In FILL, energy is summed per residue class k mod ``sp_spacing`` over bins that are not continuous pilots, excluded or PLC. The class with the largest sum is the boosted one. When the next symbol's class has moved by ``sp_shift`` (mod ``sp_spacing``), we step j = 0, 1, ... until ``sp_offset`` + ``sp_shift``·j ≡ class (mod ``sp_spacing``) and pulse ``o_sp_phase_valid`` with ``o_sp_phase`` = j for the symbol that ``o_p2_tag`` holds at that moment (j + 1 mod ``sp_period`` if pass 2 has moved on by one symbol). The search needs ``sp_spacing`` of at most 256 and ``sp_shift`` below ``sp_spacing``.

Lock watch. In FILL and TRACK a symbol is bad when its best trial is not d = 0, when trial 0 is not strong, or when its fit is not ok or below ``FIT_THRESHOLD``. Fit failures only count once a fit has been ok since lock, or in TRACK, because the store is still empty during the first fill symbols. ``o_loss`` pulses after ``LOSS_COUNT`` consecutive bad symbols.

Loops
-----

Both loops update once per symbol on a fit that is ok, has a quality of at least ``FIT_THRESHOLD``, and arrives in FILL or TRACK. One shared multiplier runs the products, and an update takes about 30 cycles.

The carrier loop is a proportional-integral loop on the per-symbol phase change e_c = ``phase_delta`` (turns × 2^32, wrapped to half a turn). The integral part accumulates into the NCO frequency and the proportional part is replaced on each update:

.. math::

   F \leftarrow F + \frac{K_{i} e_c}{2^{24}}, \qquad P = \frac{K_{p} e_c}{2^{24}}, \qquad
   \mathtt{o\_nco\_freq} = F + P

On ``i_acq_found`` the frequency is set to ``cfo_angle``·2^16/N and on ``i_int_corr_valid`` the loop adds d·2^32/N. Both pulse ``o_nco_step``. The NCO phase adjustment is used only by the window alignment, which moves the NCO phase with every resampler skip (`Window alignment`_).

The timing loop works on the timing error e_t = -``delay``, positive when the symbol arrives late. The loop keeps its timing words in OFDM samples Q8.24, so e_t is the fitted delay shifted left by 5 bits and saturated to ±128 samples (the alignment below also enters here). The proportional part is a one-shot phase step of the resampler and the integral part moves its step:

.. math::

   \mathtt{o\_res\_adj} = \frac{K_{p} e_t}{2^{9}}, \qquad
   I \leftarrow I + \frac{K_{i} e_t}{2^{16}}, \qquad
   \mathtt{o\_res\_step} = \mathtt{0x8000\_0000} + I + C

With ``COUPLE`` set, C = ``o_nco_freq``·``COUPLE_RATIO``/2^31 lets the step follow the carrier frequency, so that a carrier offset measured on the shared crystal is also taken out of the sampling rate. Otherwise C is zero. The timing integral stays active either way and takes up what the coupling misses.

Left to the integral alone, a clock offset of 10 ppm takes tens of symbols to acquire, and the offset still left when the first symbols are output costs about 3.9·10^6·δ² of signal power (δ the offset as a fraction). We therefore pull the step in from the measured drift. On the first fit after lock that passes the rules above, in the acquisition gear, the step is set directly from that fit's ``delay_delta`` (the drift over one symbol), taken into Q8.24 like e_t:

.. math::

   \mathtt{o\_res\_step} = \mathtt{0x8000\_0000} - \frac{\mathtt{delay\_delta} \cdot R}{2^{25}},
   \qquad R = \left\lfloor \frac{2^{32}}{N + L} \right\rfloor

The symbol length N + L is counted in output samples, and an input sample is half an output sample, which gives the factor 2^7 between the two formats. The integral is set to the new step offset less C, so the step is exactly the pulled value whether or not coupling is on. For example, at +10 ppm in 4K mode with the 192 prefix the drift is -0.0429 sample per symbol (``delay_delta`` = -22,481 in Q13.19, -719,392 in Q8.24), R = 1,001,624, and the step becomes 0x8000_0000 + 21,474 (the true offset is 21,475).

The first fill symbol finds the store empty, so its fit is not ok, and the first usable fit is measured against the store that this symbol's pass 2 wrote. Its ``delay_delta`` is therefore one symbol's drift between two windows at the nominal step. A single drift carries the noise of two fits, about 0.5 ppm rms at 4K with the testbench's 0.002 sample per fit, so the second usable fit, whose windows also ran at the nominal step, sets the step to the mean of its own product and the first one. Taking the pull on the first fit lands it one symbol earlier than waiting for two, and the refinement changes the step by a fraction of a ppm. Both updates also place the windows, with the phase steps of the clock-step catch-up below (the pull as the catch-up, the refinement as its remainder), so the first window after the landing starts in place rather than being walked in by the proportional part.

The loop reports the pull on ``o_pull_valid``, with the symbol whose window end it lands on as ``o_pull_symbol``. The estimator uses it to restart the store entries written before the new step took effect (Channel estimator page). Every later landing that moves the step by 2^10 (4K) or 2^9 (8K) or more in one go, about 0.48 or 0.24 ppm, moves the restart symbol on to the first window after it, in every gear and state, because the windows before it carry the inter-carrier interference of the rate that the loop has since corrected. The refinement of the pull, the clock-step catch-up below, its remainder and its mean are the usual cases. A catch-up in the tracking gear is the exception. From its decision until the window end after the landing of its mean (or of its remainder when no mean follows) the loop asserts ``o_skip_valid``, with the catch-up's fit symbol on ``o_skip_symbol``, and the estimator skips its store update over those windows instead of restarting the store (Channel estimator page, Skip over a clock step). The ordinary integral updates of the tracking gear move the step by far less, and the averages forget the windows they leave behind long before the moves add up. The channel control uses it to hold FILL until a whole pattern period of symbols has run with the new step (same page, Restart after lock).

The pull-in and its refinement happen once per lock and are always on in the acquisition gear. Until the gear changes, the integral then holds its value and only the phase steps work on what timing error is left. Integrating that error would push the step off again by several ppm. The tracking gear runs the normal second-order loop from the pulled value. R comes from a restoring division of one bit per cycle, which restarts on ``i_acq_found`` with the found mode and prefix and finishes 33 cycles later, long before the first fit. The product uses the shared multiplier, so an update takes one cycle more.

In the tracking gear the loop catches up when the clock steps. A usable fit that follows a fit of the symbol just before it, and whose drift d, taken without the phase step and the alignment that landed on its symbol, exceeds 1/16 sample per symbol (6.8 ppm at 8K with the 1,024 prefix, 14.6 ppm at 4K with the 192 prefix) moves the integral by the same product as the first pull-in, relative to the step in use, instead of its normal integral update. Its correction lands D symbols later like any other (see below), and until then every window still drifts by d. The fit also measures its window at the middle, half a window after the window start that the correction must put in place. The phase step of that update is therefore

.. math::

   e_t + \Bigl(D + \frac{N}{2(N + L)}\Bigr)\, d

in place of the proportional part, so that the first window after the landing starts in place at the new rate. The second term is the pull product shifted right by 33 - log2 N instead of 25.

The clock may have stepped in the middle of the fit's symbol, or in the symbol before, whose fit then stayed under the threshold. Either way d is only part of the new drift. The next usable fit therefore adds the remainder. The integral moves by the product of its drift d' less that of the first, and its phase step is e_t - d + (D + N/2(N + L))·d', where e_t is already taken without the first phase step in flight. The term -d is there because one window after the first landing runs with the first correction only.

The windows that d' is measured on still run at the old step, and the inter-carrier interference of the whole clock step (about -23 dB at the 4K band edge and -17 dB at the 8K band edge for 20 ppm) makes a single drift read up to about 1 ppm off. With D of 2 or more, the fit after the remainder, whose windows also precede the first landing, therefore moves the step to the mean of the two drifts, d̄ = (d' + d'')/2. Its integral moves by the product of d̄ less that of d', and its phase step is

.. math::

   e_t - d - d' + \Bigl(D + \frac{N}{2(N + L)}\Bigr)\, \bar{d}

The rule is the same for every update of the sequence. The phase step places the first window after its own landing for the drift it now takes, and takes off the drift of each earlier update once, because the window after each earlier landing runs with the corrections landed so far only. The fits after the mean, up to the one whose window follows the first landing (D - 2 fits, or D - 1 after the remainder when D is below 2), make no timing update, because their errors are already accounted for. A fit in the remainder's place whose drift spans more than one symbol, after a cut frame, takes no remainder. A fit in the mean's place takes no mean when its drift spans more than one symbol or when its window already follows the first landing, because the fits before it were not usable. Such a fit makes no timing update, and what the catch-up left is taken by the next catch-up after the hold or by the integral. For example, in ``rate_step_4k_up`` the remainder's drift read 0.0900 sample for a clock step of 0.0860 sample per symbol, 0.9 ppm too much, and the mean of 0.0865 left 0.1 ppm.

The drifts of the catch-up are read on windows that run at the old step and sit up to about half a sample away from the frame of the estimator store, and at 8K with the 1,024 prefix they read up to about 0.015 sample off. In ``rate_step_8k_up_early`` the remainder's and the mean's drifts read 0.1855 and 0.1888 sample while the windows moved by 0.1841 and 0.1843, so the mean left 0.0029 sample per symbol (0.31 ppm). The proportional part alone holds such a drift at about 0.03 sample, and the integral would take many tens of symbols to remove it. The first fit whose window follows the mean's landing therefore trims the step. For a mean from the fit of symbol m that is the fit of m + D + 1. Its window sits in place, and its drift reads the residual to about 0.0003 sample. The drift starts at the middle of the window before the landing, whose second half still ran at the remainder's step, so the trim takes that share of the mean's change off it:

.. math::

   d_t = d - \frac{N}{2(N + L)}\,(\bar{d} - d')

The integral moves by the pull product of d_t, limited to seven eighths of the rate restart's limit (896 at 4K and 448 at 8K, about 0.42 and 0.21 ppm), so that the trim never restarts the estimator and leaves room for the coupled term's change. A larger residual is left to the integral. The phase step is e_t + (D + N/2(N + L))·d_t, as for the catch-up, and the D fits after the trim make no timing update. A fit in the trim's place whose drift spans more than one symbol takes no trim and makes its normal update. Only a mean is followed by a trim, because without a lead nothing in flight is taken out of the drift. In ``rate_step_8k_down_late`` the mean left 0.43 ppm and the trim took 0.21 ppm of it, and the windows from the recovery count went from 0.0303 to 0.0147 sample rms.

Every phase step of the sequence is limited to the 0.875 sample of a single resampler adjustment, which a 20 ppm step never reaches (at most about 0.7 sample at 8K with the 1,024 prefix). The integral holds for eight fits from the catch-up (``REPULL_HOLD``), and no further catch-up is allowed in that time, nor while the remainder, the mean, the trim or the quiet fits of the pull-in are still to come. In steady tracking the drift is a few thousandths of a sample, so the rule never fires on noise. A fit after a symbol without a pass (a cut frame) measures the drift of two or more symbols, which a residual clock offset of a few ppm can push over the threshold, so such a fit never starts a catch-up and takes its normal update. For example, a step from -10 to +10 ppm at 8K with the 1,024 prefix gives a drift of about 0.18 sample per symbol.

Counted from the symbol in which the step falls (symbol k), the windows of k + 1 and k + 2 are the first two that both run entirely at the new rate. By the fit of k + 2 at the latest the loop therefore has the whole drift, in the catch-up itself or in its remainder, as long as the whole drift is over the threshold. That correction lands at the window end of k + 2 + D, and the window of k + D + 3 is the first in place at the new rate. That is the fifth symbol after the step at 8K (D = 2) and the sixth at 4K (D = 3). The mean lands one symbol later and only corrects the step by the noise of one drift, and the trim lands D + 1 symbols after the mean. When the step falls early in symbol k, the fit of k already catches up and the window of k + D + 2 is in place. A step whose drift stays under the threshold, below 6.8 ppm at 8K with the 1,024 prefix, is left to the proportional and integral parts.

The carrier loop has no pull-in, because its frequency starts from the acquisition's fractional estimate rather than from zero.

The gear changes from acquisition to tracking once ``GEAR_COUNT`` fits have arrived since lock. The gear is held while an update runs, so every update uses the gains of the gear in effect when its fit arrived. With ``GEAR_COUNT`` = 5, the fifth fit after lock is still taken with the acquisition gains and the sixth with the tracking gains. The prediction for pass 1 is the last ok fit's ``phase_delta`` and ``delay_delta``, so each symbol's residual is the change in drift between two symbols. Everything returns to nominal (step 2.0, frequency zero, gear 0, prediction zero) on channel reset and when the channel enters SEARCH.

When a correction lands
~~~~~~~~~~~~~~~~~~~~~~~

The fit of a symbol arrives at a time that depends on the shared FFT, because the frame may wait for the other channel's frames before admission. If a correction went to the front end as soon as it was computed, it would land on a different sample, and sometimes a different symbol, whenever the other channel's load changed. We therefore tie every correction to the channel's own symbol count. The update of the fit of symbol s is placed in a four-entry queue with the target s + D, where D is 3 in 4K mode and 2 in 8K mode (parameters ``APPLY_4K`` and ``APPLY_8K`` of ``jdb_loop``). At ``i_window_end`` (the last sample of a window written to the input buffer) for a symbol number that has reached the target, the new frequency, the new step and the phase step all take effect together. They therefore land in the gap before the next window and never split a symbol between two timings. The window symbol number comes from ``i_window_symbol``.

D is set by the longest path from a window end to its fit. A 4K frame is reported ready N/2 - 64 samples, or 3,968 cycles, before its window ends, and waits at most 12,288 cycles for admission (the scheduler bound). Its last bin leaves the FFT 8,237 + 4,095 cycles after its first sample went in, and pass 1 then takes a few hundred cycles. The fit therefore arrives at most about 20,900 cycles after the window end. An 8K frame is ready 8,064 cycles before its window end and reads for twice as long, which comes to the same figure. That is less than three 4K symbols at the 192 prefix (25,728 cycles) and less than two 8K symbols (33,536 cycles). A late alignment step that lands in the gap of one of those symbols shortens it by at most 2(L/2 - 32) cycles, 128 at the 192 prefix (Window alignment below), which both bounds still clear. A fit can only come later when the output holds pass 1 back. Its correction then lands at the first window end after it is ready, which still depends only on the channel's own input and output.

Before lock nothing is queued. The acquisition frequency and integer corrections reach the NCO in the cycle of ``o_nco_step``, because the generation count must mark the first sample at the new frequency.

Because D symbols always pass before a correction takes effect, the fits of the next D symbols still measure the error it will remove. Each update therefore first subtracts what is in flight. The loop keeps the frequency change and phase step of its last four updates with their targets. For the fit of symbol m, every kept update with a target of m or later has not reached that symbol's window, so its phase step (divided by 2^7) is taken off e_t, and its frequency change times N + L is taken off e_c. This makes the gains behave as if the correction landed on the next symbol. With ``APPLY_4K`` and ``APPLY_8K`` both zero (the unit testbench, which applies every correction before the next fit) nothing is subtracted.

The queue, the kept updates and the kept alignment steps (below) are packed arrays of registers. Written as unpacked arrays indexed by their pointers, they elaborated in Yosys as memories with a port for every access: the kept updates with 13 write ports, the kept alignment steps with 39 read and 12 write ports, and the two per-step prediction arrays with 16 and 8 read ports (``proc`` on ``jdb_loop`` alone, as ``make elab`` runs it). The queue was a plain memory with one read and one write port. Packed, ``jdb_loop`` elaborates with no memory at all, and ``make test-loop`` prints the same figures as before. ``make elab`` of the small build counted 18 memories with 78 read and 49 write ports before and counts 13 with 13 and 7 after, one read port each, none of them in the loop.

Window alignment
~~~~~~~~~~~~~~~~

The fit measures delay only against the estimator store, whose frame is fixed by the first store symbol, so the loops hold the windows wherever the acquisition put them. The alignment discriminator (``jdb_align``) measures once per symbol where the strongest path sits in the store frame, as an offset ε in OFDM samples (signed Q12.20, positive when the windows are late, saturated to ±2,047). The loop moves the resampler until the windows sit on the programmed backoff of that path. The window start in the channel's own sample count never moves, and the resampler absorbs the shift as it absorbs the drift. Inside the loop, ``jdb_loop_align`` issues the steps and keeps them for the fits and the prediction, and ``jdb_loop_land`` hands each step to the resampler when it lands.

Because pass 2 keeps the store frame fixed, ε does not shrink as the windows move. It is a target, and the loop keeps the total A it has issued since lock. A measurement with ``o_ok`` set, in FILL or TRACK, issues a step from the remainder r = ε - A. Steps are taken from FILL on, so that the windows are in place before the output symbols that the MER and timing checks count:

.. list-table:: Alignment step
   :header-rows: 1

   * - Remainder
     - Step
   * - \|r\| up to 2^-8 sample
     - none
   * - 2^-8 to 1 sample
     - r/4, which averages the measurement noise over a few symbols
   * - below -1 sample (windows early)
     - r, down to -2,047 samples
   * - 1 sample to L/2 - 32 (windows late)
     - r
   * - above L/2 - 32
     - L/2 - 32 (64 samples at the 192 prefix, 480 at the 1,024 prefix)

L is the prefix found by the acquisition. Steps, remainders and totals are Q12.20, like ε, so a target of up to about 1,100 samples is held exactly. Every step lands in the gap after one window, so a move that fits one gap is issued whole, and a late move of S samples takes ⌈S/(L/2 - 32)⌉ gaps. For example, windows that are 100.5 samples late at the 192 prefix get 64 samples on the first measurement, 36.5 on the next, and then quarters of what is left. At the 1,024 prefix the same windows get all 100.5 samples at once, and early windows always do.

A step is tied to a window end like every other correction. The measurement of symbol s names the window end of symbol s + D_A, with D_A = 4 in 4K and 2 in 8K (parameters ``ALIGN_4K`` and ``ALIGN_8K``). The measurement comes after pass 2, which starts once the fit is in (at most about 20,900 cycles after the window end, see above) and takes 128 setup cycles, N + 8 beats and the estimator and discriminator pipelines. With the discriminator's 94 cycles that comes to about 25,300 cycles in 4K, too close to three 4K symbols at the 192 prefix (25,728 cycles), so we wait four (34,304). In 8K it comes to about 29,400 cycles, less than two 8K symbols (33,536). A step whose window end has already passed, because the output held a pass back, is moved to the next window end, and targets always increase, so at most one step lands on a window end.

At its window end the step goes to the resampler after the loop's own phase step, in two parts. The move in input samples is minus twice the step. Its nearest whole number K goes to the resampler as a skip, and the rest, at most half an input sample, as one phase adjustment. The resampler takes a skip outside its fractional position (Resampler page). For K > 0 (windows early) it drops K input pairs. No output issues until K more pairs have arrived, so the skip costs input cycles but no output samples. For K < 0 (windows late) the signal must be delayed against the window schedule. The input cannot be held back, so the delayed samples come from the gap itself. The next \|K\| outputs each advance by one input sample instead of two, which delays the signal by half an output sample per output, and they issue one per cycle at the input rate. Each adjustment and skip waits 12 cycles and then three resampler outputs after the previous one, and a backward skip also waits for its \|K\| outputs. No accumulator update therefore takes two of them, and the step plus the adjustment stays within the resampler's 0 to 4 input samples.

With an unbroken input the sequence ends

.. math::

   T(S) \approx \begin{cases} 2S + 16 & \text{for a late step } S > 0 \\ 19 & \text{for an early step} \end{cases}

output samples after the window end, within the gap of L samples before the next window. A late step of L/2 - 32 therefore leaves 48 samples of the gap spare for the output bursts. A larger late step would need output samples that the gap does not have. An output that holds its position instead of advancing one input would give twice the delay per output, but the Farrow line would then need one spare pair for every sample of delay, up to 1,024 per rail. An early step lands in one gap whatever its size, so it is limited only by the 13-bit skip, and we clamp it at 2,047 samples (a skip of 4,094) because the remainder can reach 2,048. The window schedule could also take the whole part of a late step by opening the next window earlier, which allows nearly L samples, but that shortens the symbol by two cycles per sample moved. The input-buffer room rule has only 224 cycles of margin at the worst load (Acquisition page, both channels in 8K at the 192 prefix, 12,544 cycles against 12,320). The backward skip shortens its symbol by at most 2(L/2 - 32) cycles, 128 at the 192 prefix, or about 130 with the loop's phase step and the fractional piece, and the window start in the channel's own count still never moves. An early step lengthens its symbol by K cycles, which only adds slack. Input gaps stretch the landing in cycles but not in output samples, because a 12-cycle wait then spans fewer outputs, so the unbroken input is the worst case. An assertion (``a_align_before_window``) checks that the sequence has ended when the next window opens. In ``make test-loop`` the late steps ended at least 48 output samples before the window with an unbroken input and 54 with input gaps, at both prefixes, and the early steps at least 173 before it at the 192 prefix and 1,005 at the 1,024 prefix.

A step that lands at the window end of symbol T moves the delay of symbol T + 1 and every later symbol by -step. Three things take it into account:

* The prediction ``o_pred_delay`` is the drift alone, plus the jump for a pass 1 whose window follows a landing, so the fit's residual stays within its two-sample rule. Each kept step also holds the total issued up to and including it. Because targets increase, the newest kept step with a target before symbol q gives the total landed ahead of the window of q, and a pass 1 gets that total less the one of the previous pass 1. A symbol without a pass in between (a cut frame) and a pass held back by the output, while later windows go by, therefore lose no jump. The prediction for every kept step is ready in a register, so a pass 1 only adds a 16-bit compare and a mux ahead of the fit's first adder. The drift is taken from each ok fit as ``delay_delta`` plus the same difference.
* The timing error becomes e_t = -``delay`` - A(m), where A(m) is the sum of the steps with a target before symbol m. The loop finds it as A less the steps still in flight for m, which it reads from its last eight steps while it subtracts its own corrections in flight. The proportional and integral parts therefore only ever see the drift.
* The pull-in's drift is taken without the steps that landed since the previous pass.

The fitted delay wraps modulo 8,192 samples (Pass 1 fit) and A(m) does not. e_t is therefore formed in 37 bits (Q13.24), where -``delay``·2^5 - A(m)·2^4 wraps exactly as the fitted delay does, and only then saturated to the loop word. The difference is always small, so e_t is right wherever the fitted delay has wrapped. For example, after a total A(m) of +1,100 samples, windows that have drifted 0.01 sample late read a fitted delay of -1,100.01 samples, and e_t is +0.01 sample. The prediction stays in Q13.19, and a jump enters it shifted right by one bit, so the prediction wraps with the fitted delay. The drift and the jump of one pass both wrap at 128 samples in Q8.24, which leaves their difference exact while the drift itself stays under 64 samples.

The estimator store needs no correction for a step, because pass 1 carries the jump into the fitted delay and pass 2 turns the bins after the landing into the frame of the entries written before it. A step that lands in FILL restarts the estimator only when the windows before it may have taken in intersymbol interference, which the averaging would keep for many pattern periods. Steps land in order, so the windows sat at the remainder r the step was issued from (positive when late). They count as outside when r > M or r < -max(M, R/16), with M the window backoff of the current table bank (``backoff``), at least one sample, and R its roll-off (``rolloff``). Late windows reach into the next symbol as soon as they pass the backoff. Early windows stay clear of the previous symbol while they keep the prefix less the roll-off and the delay spread. The spread is not known, but the last sixteenth of the roll-off taper is clean for any spread the configuration allows (Channel estimator page, Restart after lock, derives it and discusses the early margin of the backoff). For example, with a backoff of 32 samples, windows 14 samples late are moved without a restart, and with a backoff of 8 they restart. With the 1,024 prefix, a roll-off of 687 and a backoff of 8, windows 35 samples early keep the store, and without roll-off they restart. Of a far correction in whole steps, every step from beyond the margin restarts, and the last ones, inside it, do not. The loop therefore gives the estimator and channel control one restart symbol (``o_restart_symbol``, valid once the pull-in has been taken), which is the later of the first symbol after the pull-in's landing and the first symbol whose window follows the last landing from outside. Up to the tracking gear, a pilot treats its entry as not fresh when it was last written before that symbol (Channel estimator page, Restart after lock), and channel control counts its FILL wait of one pattern period from it, with the same first-output limit. A step that keeps the store leaves the restart symbol where it was, so it costs no fill symbol. In TRACK a large step is not expected. If one lands, the output goes on and the store refreshes by its normal averaging.

Windows that the acquisition leaves beyond the discriminator's pull-in are found by the path search from the sparse store of the first fill symbols (`Sparse store`_). The first fill symbols write only the continuous pilots, which give the search its scale. The first symbol that holds a scattered-pilot phase gives a result, the update of the next symbol seeds d (`Seeding`_), and the windows pull in and pass the trust test over the following four to six symbols, once half of the open subcarriers hold an estimate. The step then lands D_A symbols later. In ``make test-align`` the seed came in the update of the second or third symbol after the first store of continuous pilots, and ``o_ok`` on the path from the fourth to the ninth, at the 192 and 1,024 prefixes alike, because the discriminator counts symbols and not samples. The loop's landing and the restart that a step from outside the prefix asks for still follow, so whether the first pattern period of output is on the backoff depends on them as well. With a print of every discriminator result added to a scratch copy of ``jdb_align`` and the ``make dv-long`` cases below, the first two fill symbols gave no search result (continuous pilots only, the first without a scale), and the first result was offered in the update of fill symbol 4 in every case. ``o_ok`` was set on the path in fill symbol 5 (``acq_set_2``, 4K, 192 prefix), 7 (``acq_set_far_4k``, 4K, 512 prefix, seeded in fill symbol 4), 6 (``acq_set_14``, 4K, 1,024 prefix, 62 samples early), 7 (``acq_set_1``, 8K, 192 prefix), 6 (``acq_set_far_8k``, 8K, 1,024 prefix) and 6 (``acq_set_far_8k_cluster``). In 8K the coarse window had already walked d to within 16 samples of the far paths on the stores of continuous pilots, so no seed fired. In ``acq_set_far_4k`` (windows 72 samples late) the windows now sit on the backoff from the first output symbol (0.009 sample at most from the backoff, against 72 samples before), and the first 8 output symbols measure 27.13 dB against the ideal receiver's 27.54 dB, where they measured 26.15 dB. In ``acq_set_far_8k`` and ``acq_set_far_8k_cluster`` the windows were already on the backoff at the first output, and their first 8 output symbols (39.00 dB against 40.23 dB, and 28.91 dB against 29.42 dB) are unchanged to 0.01 dB. Their loss is not in the window position at the first output.

The windows move against the signal, and the NCO does not, so a step of S samples would also turn the symbols that follow by c·S/N turn for a carrier offset of c subcarriers. A step landed in one gap can be large enough for that to reach half a turn (480 samples at 4K turn the symbols by 0.94 turn at c = 8), where the pilots of pass 1 straddle the wrap and the fit fails for as long as the turn stays. ``jdb_loop_land`` therefore moves the NCO phase with every skip by F·K/2 (``o_nco_adj``, F the NCO frequency in use and K the skip), a shift-and-add of one bit of K a cycle that ends 14 cycles after the skip. What is left is the turn of the fractional piece and of the loop's own phase step, below c·1.2/N turn. ``make test-loop`` checks every NCO phase step against F·K/2 at a carrier of 5.19 subcarriers.

Everything returns to zero on channel reset, on leaving FILL and TRACK, and on an acquisition result. The loop reports the total that has landed as ``o_align_total`` (OFDM samples, signed Q12.20, positive when the windows have moved earlier), and firmware reads it as ``WINDOW_ALIGN``.

Window alignment, discriminator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The loops hold the windows where the first store symbol found them, and the acquisition places that point a few to tens of samples off the direct path. ``jdb_align`` measures where the strongest path sits in the channel estimate, so that the timing loop can move the windows onto it. It reads the estimator's output stream (``est_value`` and ``est_valid`` beside ``est_beat`` and ``est_info``), which is in the store frame. Pass 2 has removed the backoff ramp and the tracked delay, so a window that starts exactly the backoff before the direct path sees the direct path at delay zero. A window that is late by ε samples sees the estimate turn as exp(+j2π f ε/N) with f = k - N/2, the same sign as the pass-1 delay, and ``jdb_align`` reports ε in OFDM samples as a signed Q12.20 value. ε does not change when the loop moves the resampler, because pass 2 keeps the store frame fixed. A phase slope or power centroid cannot be used here, because the echoes inside the prefix pull both by many samples.

Every valid estimate of a symbol is turned back by the current estimate d and summed over a window of half-width F with a weight w(x), x = f/F:

.. math::

   G = H_s\, e^{-j2\pi f d/N}, \quad A = \sum w G, \quad B = \sum w x G, \quad
   S_j = \sum w x^j

.. math::

   \delta = \frac{N/F}{2\pi} \cdot
   \frac{\mathrm{Im}\{\overline{A} B\}\, S_0^2}{|A|^2 \,(S_0 S_2 - S_1^2)}

Im{conj(A) B} is proportional to the slope of the power of the windowed impulse response at d, so d + δ moves towards the nearest peak. For a single path at d + δ the result is exact to first order. S_1 and S_2 come from the same weights as A and B, so missing subcarriers do not bias it, and an echo outside the main lobe only enters through the window's sidelobes (`Echoes next to the direct path`_ covers one inside it). Only subcarriers that are not excluded and have a valid estimate count. Pad beats never do.

.. list-table:: Windows
   :header-rows: 1

   * - Window
     - Half-width F
     - Weight
     - Step in at or below
     - Fall back above
   * - 0 (coarse)
     - N/128
     - (1 - x²)²
     - 8 samples
     -
   * - 1 (mid)
     - N/32
     - (1 - x²)²
     - 2 samples
     - 16 samples
   * - 2 (mid)
     - N/8
     - (1 - x²)²
     - 0.5 sample
     - 4 samples
   * - 3 (fine)
     - N/2, the whole band
     - 1 - x²
     -
     - 1 sample

For a single path a window keeps the sign of its residual out to roughly three quarters of N/F, so the coarse window covers the ±60 samples the unit test starts from and the fine window only about ±1.5 samples. All four windows are summed in every symbol at the same d. After the last beat we start from the window in use, fall back while its residual is above its fall-back limit, then step in while its residual is at or below its step-in limit, and d moves by the residual of the window where this stops. A window needs a weight sum S_0 of at least F/32, which a store that holds only one scattered-pilot phase (every eighth subcarrier) still gives. A window with less weight falls back, and only the coarse window may be passed over on the way in. A finer window that is far from its path can settle on a sidelobe, so it must never be reached past a middle window that could not measure. When the chosen window has no weight, d and the stage stay as they are. Each residual is formed in Q8.24 and saturates at ±128 samples, and d is held in Q12.20 and saturates at ±2,047 samples.

We use four windows where three were planned. An echo inside a window's main lobe pulls that window's answer towards it, and every window must leave the next finer one well inside its pull-in. With the 4K link echoes (14, 43 and 86 samples at -12, -18 and -24 dB) the coarser windows are pulled by several samples, so two middle windows, each four times finer than the one before, bridge the gap to the fine window. The step-in limits lie above the bias that these echoes leave in each window. Because all windows see the same symbol, the next window takes over in the same symbol instead of after a count of quiet symbols, and a window that has handed over is no longer consulted, so its bias does no harm. The fine window uses 1 - x², which gives the edges of an exclusion band inside the band less weight against the whole than (1 - x²)² does. The echoes leak into the fine window mainly through those edges.

A converged fine window is only trusted when the path it sits on holds at least 9/16 of the power of the estimates:

.. math::

   \frac{|A|^2}{S_0^2} \ge \frac{9}{16} \cdot \frac{E}{C}, \quad E = \sum |G|^2

with A and S_0 of the fine window and E summed over the C estimates that count. For a single path \|A\|²/S_0² equals E/C less the noise power, and with the link echoes of the unit test the left side is about 0.92 of E/C. No other path can be as strong as one that holds more than half of the power, so a window that sits on a weaker echo or on a sidelobe of the direct path fails the test. ``o_ok`` then stays low, and the loop does not move the windows. The stage and d follow the rules above either way, and the path search below may then move d. For example, with a -6 dB echo 120 samples behind the direct path, a fine window settled on the echo reads 0.20, and one on the direct path reads 0.80.

The rule was one half at first. With two paths of equal power, a fine window converged on either of them reads 0.497 to 0.502 (46 symbols of ``equal_8k`` and ``equal_4k``, seed 1), because the other path leaks into it through the exclusion edges with a random phase. At one half such a window would be trusted now and then, on whichever path it happens to sit. At 9/16 it never is, and the single-path and echo cases lose nothing. The testbench found this, and ``jdb_align_trust`` forms the right side as 9 S_0² E with one more small product and one more pipeline stage.

The result of a symbol leaves as one pulse on ``o_valid`` exactly 94 cycles after the cycle that takes its last estimate beat. The next symbol's first beat must not arrive before that pulse, because it is turned by the new d, and an assertion checks this. In the channel the gap is at least ``P2_PIPE_MAX`` cycles plus pass 1. d returns to zero, the coarse window is used again and the path search forgets its results on channel reset and whenever the channel is not in FILL or TRACK. The path search also forgets its results and its scale on the first beat of a symbol whose ``i_p2_tag.epoch`` differs from that of the symbol before, so that nothing measured before a relock can seed d, and that symbol starts again from the coarse window at the same d. Without the second part a fine window settled on the old path can stay on a sidelobe of a new path a few samples away, with the search result of the new path too near d to seed (``relock_epoch_4k``, seed 1, after the early seed had brought the old path in before the relock). A symbol only counts when the channel runs from its first beat to its result, so a restart drops the symbol in flight.

.. list-table:: Outputs of ``jdb_align``
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``o_valid``
     - one-cycle pulse per symbol, 94 cycles after its last estimate beat
   * - ``o_symbol``
     - ``i_p2_tag.symbol`` of the measured symbol
   * - ``o_offset``
     - d after the update or the seed, OFDM samples, signed Q12.20 (±2,048), positive when the windows are late, saturated to ±2,047
   * - ``o_stage``
     - window in use: 0 coarse, 1 either mid window, 2 fine
   * - ``o_ok``
     - the fine window is in use, its residual is at most 1/16 sample, it passes the trust test and at least half of the open subcarriers hold an estimate (`Seeding`_), so the loop can act on the result. Never set on a symbol that seeds d.

The unit takes one beat per cycle. The rotation uses ``jdb_cordic_rot`` with an 18-bit angle, and the weights are formed from f² in Q1.16. Every term is rounded on its own, so a window sum is an exact integer that does not depend on the order in which its terms arrive. We use that to run the four windows on two term engines (``jdb_align_term``, a weight, four products and the three moments each). The fine window has one engine to itself and takes every beat. The three nested windows share the other. Window 2 takes its beats as they pass, and the rotated estimates inside window 1 (N/16 of them, 512 words of 39 bits in a ``jdb_rf_1r1w``) are written to a store on the way. Once the stream has left window 2 the store is read back twice, for window 1 and then for window 0, which takes N/16 + N/64 cycles against the 3N/8 beats still to come. The sums, residuals and outputs are therefore the same as with one engine per window, bit for bit. The replay relies on every index arriving in order, which pass 2 guarantees and an assertion checks.

The energy E and the count C are summed beside the fine window. ``jdb_align_solve`` then takes each window through a fixed 30-step schedule with one multiplier, 18-bit mantissas and ``jdb_recip``. A new window starts every 15 steps while the one before waits for its reciprocal, and the latency does not depend on the data. The solve also hands the mantissas and exponents of \|A\|² and S_0² of the fine window to ``jdb_align_trust``, which forms both sides of the trust test with two products of 18-bit mantissas and compares them, well before the fine window's residual is out.

Path search
^^^^^^^^^^^

The coarse window pulls in from roughly ±95 samples in 8K and ±40 in 4K for a single path, and less with echoes, intersymbol interference or an exclusion band at the band centre (which leaves the N/32 window, roughly ±24 samples). Beyond that the fine window settles on a wrong peak, which the trust test turns down. ``jdb_align_search`` therefore looks for the strongest path over -1,024 to +992 samples in every symbol, in both sizes and for every prefix. It reads the same beats as the windows, before the rotation by d, so its answer is in the store frame like ε.

The stream is cut into runs that start every 512 subcarriers. A run has 64 points, one estimate each in 4K and the sum of two adjacent estimates in 8K, so there are 8 runs in 4K and 16 in 8K, and the points are N/4,096 subcarriers apart in both sizes. A point is the sum of the estimates in it that count, and zero when none does. It counts when every estimate in it counts, and it holds an estimate when at least one does. A point is open when none of its subcarriers is excluded, and a run is open when at least 32 of its points are. A run is full when at least 32 of its points count and at most one in eight of its open points is missing, and sparse when at least 8 of its points hold an estimate. Every sparse run is added to P, and a full run is always sparse. Excluded subcarriers therefore never count against a run, only open ones that the store has not filled yet. For example, a 24 MHz channel at the band centre (960 subcarriers in 8K, 480 in 4K, the rest excluded) leaves two open runs in 8K and one in 4K, and each is full once the store is. With 56 counted points of 64 as the rule, as it was at first, such a channel never gave a result. For the 64 candidates ε_c = 32 m_c samples, m_c = -32 to 31, the search forms

.. math::

   X_j(c) = \sum_{i=0}^{63} x_i\, e^{-j2\pi i m_c/128}, \quad
   P(c) = \sum_{j \text{ sparse}} |X_j(c)|^2

The phase table is the same in both sizes because of the point spacing, and the phase of each run's start drops out of \|X\|². The main lobe of a run is ±64 samples, so a path is at most 16 samples from the nearest candidate, which sees it at most 3.9 dB down. The result is valid when the points have a scale (below), at least one run and at least half of the open runs are full (8 of the 15 open runs of the 8K link band, 4 of 7 in 4K), or else sparse, and the peak is decisive, at least twice the mean of P (32 P_max ≥ Σ P). ε* is the delay of the peak. With enough full runs the peak is taken over all 64 candidates. Otherwise the store is sparse, and the peak is taken over the first N/256 candidates of the order below (m = -8 to 7 in 4K, -16 to 15 in 8K, so ±N/16 samples), for the reason given in `Sparse store`_. The total always covers all 64. The candidates are taken in the order m = 0, -1, 1, -2, 2, and so on, and a later one must be strictly larger to take the peak, so of two equal powers the one nearer zero wins.

For example, the 8K link echoes (124, 374 and 748 samples behind the direct path at -12, -18 and -24 dB) give a clear peak at the candidate nearest the direct path, and with two equal paths 300 samples apart the noise decides on which of the two the peak falls.

With the points N/4,096 subcarriers apart, P repeats every 4,096 samples. A path in the span with echoes up to 1,024 samples behind it therefore never aliases into the span.

.. list-table:: Path search
   :header-rows: 1

   * - Item
     - Value
   * - span and spacing
     - -1,024 to +992 samples, 64 candidates 32 samples apart, in 4K and 8K
   * - runs
     - 64 points from each 512 subcarriers (4K: 64 estimates, 8K: 64 pairs), 8 (4K) or 16 (8K) per symbol
   * - open run
     - at least 32 of its 64 points without an excluded subcarrier
   * - full run
     - at least 32 of its points count, and at most one in eight of its open points is missing
   * - sparse run, added to P
     - at least 8 of its points hold an estimate
   * - valid result
     - a scale from an earlier symbol of the same epoch, at least one and at least half of the open runs full, or else sparse, and 32 P_max ≥ Σ P
   * - peak
     - over all 64 candidates with enough full runs, else over m = -N/512 to N/512 - 1 (±N/16 samples)
   * - ties
     - the candidate nearer zero, then the negative one
   * - result ready
     - about 530 cycles after the last point of the last run (subcarrier 7,807 in 8K, 3,647 in 4K), at most about 150 cycles after the last beat

Inside the search each point is scaled to 10 bits by a shift per symbol. The shift comes from the largest part of every counted estimate of the symbol before (doubled in 8K for the pair), and puts it one bit below the top, so a point only saturates when the estimates more than double from one symbol to the next. A symbol without any counted estimate keeps the shift. The first symbol after a restart or of a new epoch has no scale and gives no result, whatever its store holds. In the channel this costs nothing, because the continuous pilots of the first fill symbols set the scale before any scattered-pilot phase is in the store. A run is written to one half of a double-buffered point store (128 words of 20 bits, a ``jdb_rf_1r1w`` that stays in flops). Once its last point is in, the run is replayed 8 times, each replay feeding 8 lanes, while the next run arrives in the other half. A lane is a 7-bit phase index that steps by its candidate's m, a 128-entry cosine table of 10 bits (read twice, for the cosine and the sine), four 10x10 products and a pair of 27-bit accumulators. At the end of a replay the eight sums are cut to 16 bits (X/2^10) and go one per cycle through one squarer, and \|X\|² is added to P(c), which sits in a second ``jdb_rf_1r1w`` (64 words of 35 bits). The 8 replays take 512 cycles, exactly the run period at one beat a cycle. With beats back to back a run therefore ends in the cycle in which the one before issues its last point, and its replay follows without a gap. An assertion checks that a run never ends earlier. A run that is not sparse is replayed, but its powers are not added. The first sparse run of a symbol writes P instead of adding to it, and the last run always writes P back, so the peak and the total are kept as P is written, and no memory is scanned.

The points and the table were 12 bits at first. Synthesized alone as in ``make unit-timing``, that search came to 43,748 cells, over the size of a layout, and 10 bits brought it to 34,313. With 10 bits, the first symbol after a restart, which then took the largest shift, was searched at 2 to 3 bits and once picked a candidate 6 % weaker than the model's best (``echoes_4k``, seed 1). That symbol now gives no result, and with it the scale of every later symbol comes from a symbol before it.

Sparse store
""""""""""""

The map marks scattered pilots only once pilot lock has found their phase, so the first fill symbols write the continuous pilots alone, and from then on every symbol adds one scattered-pilot phase. With spacing 8 and shift 1 a store that has seen k such symbols holds k consecutive residues of the subcarrier index mod 8. A run of such a store has the missing points at zero, so its transform is the profile convolved with the transform of the residue pattern, which repeats every N/8 samples (512 in 4K, 1,024 in 8K). A path at ε therefore also shows at ε ± N/8 (and further multiples), with a power relative to the path of

.. math::

   \left| \frac{1}{k} \sum_{r=0}^{k-1} e^{j 2\pi r q/8} \right|^2

for the image q N/8 away. For the nearest images that is 0, -0.7, -1.9, -3.7, -6.4, -10.2 and -16.9 dB for k = 1 to 7. Up to six phases the images are nearly as strong as the path, so only the span can tell them apart, and a sparse symbol takes its peak within ±N/16 of the store frame's zero. The continuous pilots, about 70 (4K) and 140 (8K) subcarriers apart in the link tables, hold one or two points of a run at most and do not qualify it on their own. A profile over the band from them alone would have a main lobe of about a sample and need hundreds of candidates, so the search does not use them separately.

A run of one phase holds 8 points in 4K. In 8K a point holds an estimate when either estimate of its pair does, which gives 16 per run. A 4K store becomes full at seven phases (images -16.9 dB), and an 8K store at eight, because a full 8K point needs both estimates of its pair. The first symbol after a restart or of a new epoch has no scale (below). In the channel the continuous pilots of the first fill symbols give the scale, so the first symbol that holds a scattered-pilot phase already gives a result.

The sparse search needs the strongest path within about N/16 - 32 samples of the store frame's zero (224 samples in 4K, 480 in 8K), so that neither it nor the image of an echo reaches the edge of the span. The acquisition leaves the windows at most about 72 samples (4K) and 202 samples (8K) from the path in the acquisition set. The image of an echo D samples behind a path at ε lies at ε - D + N/8. In ``acq_set_far_4k`` (72 samples late, echoes at 248, 268 and 288 samples and -7.8 dB) the images fall at 296 to 336 samples, outside the span. In ``acq_set_far_8k`` (202 late, -3 dB at 600) the image falls at 626. In ``acq_set_far_8k_cluster`` (143 late, three echoes of -7.8 dB at 671 to 711) the images fall at 456 to 496 samples, at the edge of the span and 3 dB below the direct path in total, and the search picks the direct path in every trial of the unit test (``make test-align``). A path further out than the span is found as its image. Where the store holds one to three phases the image holds 64 % or more of the power of the path, so the fine window on it would pass the trust test. The coarse window is pulled onto the nearest image of such a path in the same way, with or without the search, so the rule adds no new failure.

Seeding
^^^^^^^

Each search result is kept for the next symbol, in one of two slots chosen by the parity of the symbol. The result of symbol s therefore uses the search of symbol s - 1, however the beats and gaps fall, and a symbol that never finished leaves its slot empty.

A seed moves d to ε*, returns the stage to the coarse window and leaves ``o_ok`` low. It needs all of the following:

* a valid result from the search of symbol s - 1, and that search must have started after the last seed, restart or new epoch, so after a seed the result of the next symbol never counts;
* one of these three, with distances from d as it stood before the symbol's update:

  * a fine window that settled on a path (in use, residual at most 1/16 sample) that fails the trust test, and ε* more than 20 samples from d,
  * a fine window that has not settled, and ε* at least 48 samples (4K) or 112 samples (8K) from d,
  * four results in a row without a settled fine window since the start, the last seed or the last settled fine window, and ε* at least 32 samples from d.

A trusted result is never reseeded. The first case catches a window that converged on an echo or a sidelobe and acts on the first valid result. The second is the early seed. Its distance lies beyond the coarse window's pull-in of about 40 (4K) and 95 (8K) samples, so a window that the coarse window can bring in is left to it, and a far start is seeded by the first result it is offered. The third catches a window that is lost far from every path, where nothing settles, with ε* between 32 samples and the early distance from d. Its distance is one candidate spacing. With 64 samples at first, a 4K path 72 samples from d was offered as the candidate at 64 and never seeded, beyond the coarse window's pull-in of about 40 samples (``acq_set_far_4k``). A path lies at most 16 samples from its nearest candidate, so a settled fine window on the path that the search ranks first is never reseeded by the first case. That case takes 20 samples rather than 32, because a fine window can also settle on a sidelobe about ten samples from a path, with the search result less than a candidate spacing from d, and no other case would then move it. The distances and the counts sit in registers that settle long before the update, so the decision adds a few gates to the cycle that writes d and the latency stays 94 cycles.

Before this rule a seed fired whenever the result was not trusted and ε* lay more than 32 (8K) or 24 (4K) samples from the updated d. A search result that differed from a correct pull-in, such as a comparable echo or the result of a symbol from before a relock, could then reseed d while the fine window was still converging, and the two fought.

The early seed and the sparse search go together. The first symbol whose store holds a scattered-pilot phase gives a result, the next symbol's update seeds d, and the windows pull in over the following four to six symbols. The wait for eight results without a settled fine window, which the rule used before the early seed, put ``o_ok`` on a far path by about the fourteenth symbol of a full store. It is four results now, because the early seed takes every start beyond the coarse window's pull-in, and what is left are the starts between the pull-in and the early distance (for example a 4K path 41 to 48 samples off, offered as the candidate at 32). The coarse window also brings some far starts in on its own, in steps of up to 128 samples where its residual saturates, and then no seed fires at all.

``o_ok`` also needs at least half of the open subcarriers of the symbol to hold an estimate. A fine window on the image of a path beyond the sparse span would pass the trust test while the store holds one to three phases (`Sparse store`_), and this rule holds ``o_ok`` until the store holds four phases, when the image holds at most 43 % of the power. The rule does not enter the seeding, so a fine window that settled on a path and passes the trust test is not reseeded while ``o_ok`` waits. In the early cases of the unit test ``o_ok`` came later than that in every trial, so the rule costs nothing there. At the top level the smoothing fills some holes beside each pilot, so the count is reached one or two phases earlier.

The outcomes are then these:

* One path that holds at least 9/16 of the power and lies within the span: the windows converge on it, the result is trusted and the loop moves the windows onto its programmed backoff. From a start up to 1,000 samples off with a full store ``o_ok`` is set on the path by the eighth symbol (``wide_*`` and ``gapless_*``, seeds 1 and 2), and within about six symbols when the path lies inside the coarse window's pull-in.
* An echo as strong as the direct path: neither holds 9/16 of the power, so ``o_ok`` never rises, the loop never moves the windows, and they stay where the acquisition put them (``WINDOW_ALIGN`` stays 0). d is seeded at most once, onto the path that the search ranks first, or the windows bring it onto one of the two paths by themselves. It then stays there, because a settled fine window is only reseeded by a result at least 32 samples away, and the search keeps ranking the same path first, which with equal powers is the one nearer its candidate. d can also stay between the two paths, when the fine window settles on the noise there and ε* lies within 32 samples of d. In ``equal_8k`` and ``equal_4k`` every start of seeds 1 and 2 ended on one of the two paths with ``o_ok`` low.
* An echo stronger than the direct path and holding 9/16 of the power: the windows are aligned to the echo.
* A narrow channel (24 MHz at the centre of the band): the search finds the path from the open runs, and the windows end on it. The fine window then spans only the channel, so its noise is several times that of a full band, and the unit test allows 0.01 sample.

Echoes next to the direct path
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The fine window spans the whole band, so its main lobe is a little over one sample wide on each side of the path. An echo closer than about two samples falls inside it, and the window settles on the peak of the two paths together instead of on the direct path. The windows then sit that much off the backoff, late or early depending on the echo's phase. For one echo at -12 dB the largest offset over its phase is:

.. list-table:: Fine window offset from one echo at -12 dB
   :header-rows: 1

   * - Echo delay (samples)
     - Largest offset (samples)
   * - 1
     - 0.126
   * - 2
     - 0.018
   * - 3
     - 0.004
   * - 4
     - 0.003

The figures come from the discriminator's formula in double precision on the 4K and 8K link bands, which give the same offsets because both bands cover the same share of the sample rate. With all three link levels (-12, -18 and -24 dB) in phase at three samples the offset is 0.007 sample.

We keep the discriminator as it is. No window over the band can tell such an echo from the direct path, and placing the windows on the direct path itself would need a model of the channel inside the main lobe. The cost is small, because the windows stay within a fraction of a sample of the backoff. With the roll-off filling the prefix and no backoff, a late window takes in the start of the next symbol's taper, where the taper carries almost no power.

Seed 17 of the top-level acquisition set showed this (8K, 192 prefix, roll-off 192, backoff 0, echoes at 1, 3 and 3 samples). The windows settled 0.0825 sample late, steady from the first output, with the MER within 0.14 dB of the ideal receiver. The fine window had converged, and the loop had landed exactly the offset it reported (one step of 3.031 samples, then a remainder inside the dead band). On the same stimulus we found:

.. list-table:: Seed 17, window at the FFT input over output symbols 8 to 15
   :header-rows: 1

   * - Channel
     - Window mean (samples)
     - Fine window model (samples)
   * - as drawn
     - +0.0825
     - +0.0745
   * - as drawn, roll-off 0
     - +0.0756
     - +0.0745
   * - 1-sample echo only
     - +0.0679
     - +0.0723
   * - 1-sample echo turned by half a turn
     - -0.0609
     - -0.0546
   * - 1-sample echo turned by a quarter turn
     - -0.1062
     - -0.0930
   * - no echoes
     - -0.0054
     - 0

The window follows the 1-sample echo's phase as the model predicts, and the taper and the probe play no part. In a run outside the suite with every echo drawn nearer than three samples moved to three, seed 17 settled 0.0029 sample early, and seed 16 (4K, roll-off equal to the 768 prefix, echoes at 1, 1 and 2 samples) moved from 0.0172 to 0.0043 sample late. The acquisition set keeps its draws, so seed 17 stays on the known-issues list with this cause. With the acquisition's early end the same case settles 0.0693 sample late.

A correction needs a model of the paths inside the main lobe, and we studied two. A two-path Gauss-Newton fit beside the fine window could not find an echo nearer than about 1.25 samples, because with the slope terms any small delay explains the estimates equally well, and from the joint peak its step diverged (worst offset still 0.263 sample, in a double-precision model). A second-order Prony fit over seven sub-bands of half-width N/8, with a common mask for the exclusions and the PLC, corrects one echo from 0.5 to 2 samples at -6 to -20 dB to within 0.0013 sample in a unit test at 45 dB. It was built and tested but not taken into the design, because the draws that miss have two or three paths within three samples of the direct one (seed 17: 1, 3 and 3 samples; seed 16: 1, 1 and 2), which a second-order fit cannot model. Its residual test turns those channels down, so it would change none of them. A third-order fit gives 0.0027 sample on seed 17's channel and 0.0095 on seed 16's from one symbol at 45 dB in the model, but needs a 3x3 complex solve, the roots of a cubic and the path amplitudes to turn down a spurious root, and it has not been built. Seven of the forty new draws of the acquisition set miss the window limit for this reason (verification plan, Known issues).

Verification
^^^^^^^^^^^^

``make test-align`` drives ``jdb_align`` with estimate streams of the 4K and 8K links (band edges and one exclusion band as in the link tables), random gaps, stray pad beats, random values on excluded and missing entries, and the next symbol as soon as the result is out. A double-precision model in the testbench forms every window's sums at the delay the unit turned by, then the residuals, the stage rules and the seeding, and it computes P(c) of every symbol in double precision from the same estimates. Per symbol the checks are:

* every sum within Σ w (1 + 5·10^-5 \|H\|) + 0.5 + 3.1·10^-5 \|H\| over the window's terms (rounding, rotation and weight quantization), and every weight sum within 4·2^-16 per term;
* every residual within k (10^-4 (N/F)(1 + \|B\|²/\|A\|²) + 2·10^-4 \|δ\|) of the same formula applied to the unit's own sums, with k = max(1, S_0²/(c (S_0 S_2 - S_1²))) and c = 5 for the fine window and 7 for the nested ones. The solve forms the spread S_0 S_2 - S_1² from mantissas normalized on S_0, so its relative error grows as the band narrows. For a full band k is 1, and for the 24 MHz channel about 44;
* ``o_offset`` within the bound that the chosen window's sums carry into its residual, and ``o_stage``, ``o_ok``, ``o_symbol`` and the latency exactly. The stage rules run on the unit's own residuals, which the line above has checked, so that a residual within its bound of a limit cannot split the model from the unit. The trust test is formed from the model's own fine window and estimates (within 1 % of the threshold either answer is taken);
* the search result exactly once per finished symbol (and once for the half of a symbol after a restart, which must give none, and for the symbol before a new epoch either its own or none), its validity as the model's (either answer within 5 % of the decisive rule, none without a scale), and its candidate the model's best, or, when the model's second best is within 5 % of its best, within one candidate of the best or the second best itself;
* the result offered to the seeding rule in the cycle that writes d (found and ε*) exactly that of the symbol before, and none across a restart or a new epoch;
* results from partly filled stores, within ±N/16 where the model says the store is sparse (``filling_*``), and from the first store of one scattered-pilot phase (``early_*``);
* a seed exactly when the model's rule gives one (either answer within 0.01 sample of a distance), and then ``o_offset`` equal to ε* and ``o_stage`` coarse. From each start at most one seed in the far, wide, gapless, narrow, equal, early and relock cases, exactly one from ±1,000 samples in 8K, none in ``pullin_*``, in the early cases none after the third symbol, and after a relock none within 48 samples of the path before it and nearer it than the new path;
* ``o_ok`` never set with ``o_offset`` more than 0.5 sample from the direct path, nor on a store in which fewer than half of the open subcarriers hold an estimate, and never in the ``equal_*`` cases, where a d that was seeded must end within 0.05 sample of one of the two paths;
* from the sixth symbol after a restart (the ninth in the early cases, the fourteenth in the far, wide, gapless, between, narrow and relock cases, counted from the relock), ``o_ok`` set and ``o_offset`` within 0.002 sample of the true delay without echoes and 0.005 with them (0.01 in ``narrow_*``), except in the ``equal_*`` cases.

.. list-table:: Discriminator tests (``make test-align``, seed 1)
   :header-rows: 1

   * - Test
     - Stimulus
     - Worst error after settling (samples)
     - Settled by symbol
     - Search results, seeds
   * - ``single_8k``, ``single_4k``
     - one path at nine offsets across ±60 (8K) and ±30 (4K) samples with random fractions, 45 dB
     - 0.00007, 0.00011
     - 3, 3
     - 63 and 63 of 72, no seed
   * - ``noise35_8k``, ``noise35_4k``
     - the same at five offsets, 35 dB
     - 0.00017, 0.00017
     - 4, 3
     - 35 and 35 of 40, no seed
   * - ``echoes_8k``, ``echoes_4k``
     - the three echoes of the link scenario at random phases (8K: 124, 374 and 748 samples, 4K: 14, 43 and 86), 35 dB
     - 0.00028, 0.00284
     - 4, 5
     - 63 and 63 of 72, no seed
   * - ``exclusion_8k``, ``exclusion_4k``
     - echoes, a second exclusion band, a narrow one holding the centre, 5 % missing estimates and two leading symbols without any valid estimate, 35 dB (8K) and 45 dB (4K)
     - 0.00088, 0.00235
     - 4, 5
     - 35 and 35 of 50, no seed
   * - ``filling_8k``, ``filling_4k``
     - echoes at nine offsets, the first symbol without valid estimates, then a store that fills one scattered-pilot phase (every eighth subcarrier, from a random one) per symbol, 35 dB
     - 0.00040, 0.00271
     - 5, 5
     - 72 and 72 of 90, 54 and 45 of them within ±N/16, no seed
   * - ``restart``
     - the channel leaves FILL in the middle of the fifth symbol, which must give no result, and the estimate starts again from zero
     - 0.00004
     - 3
     - 30 of 36, no seed
   * - ``far_8k``, ``far_4k``
     - the direct path 96 to 144 samples late, beyond the pull-in, with one echo at -6 dB 120 samples behind it, so that the windows start within 24 samples of the echo, 35 dB, 6 (8K) and 8 (4K) starts
     - 0.00061, 0.00070
     - 7, 7
     - 90 of 96 and 120 of 128, 6 and 8 seeds, at most one a start
   * - ``wide_8k``, ``wide_4k``
     - one path at about -1,000, -300, +300 and +1,000 samples (8K) or -400, -150, +150 and +400 (4K) with random fractions, 35 dB
     - 0.00022, 0.00028
     - 6, 6
     - 68 and 68 of 72, 2 and 2 seeds, one from each ±1,000 start
   * - ``wide_echoes_8k``, ``wide_echoes_4k``
     - the same with the three link echoes
     - 0.00036, 0.00260
     - 6, 7
     - 68 and 68 of 72, 3 and 2 seeds
   * - ``gapless_8k``, ``gapless_4k``
     - the link echoes at about -1,000 and +1,000 samples (8K) or -400 and +400 (4K), beats back to back as pass 2 sends them and the next symbol right after the result, 35 dB
     - 0.00024, 0.00241
     - 6, 8
     - 34 and 34 of 36, 2 and 2 seeds
   * - ``equal_8k``, ``equal_4k``
     - the direct path 126 to 174 samples late (8K) or 51 to 99 (4K) and a second path of equal power 300 (8K) or 150 (4K) samples behind it, 35 dB
     - no ``o_ok`` allowed, none set, every start ends within 0.00068 and 0.00139 of one of the paths
     -
     - 60 and 60 of 64, 4 and 2 seeds, at most one a start
   * - ``pullin_8k``, ``pullin_4k``
     - one path 66 to 90 samples (8K) or 30 to 40 (4K) off, both signs, inside the coarse window's pull-in, 35 dB
     - 0.00019, 0.00029
     - 4, 3
     - 36 and 36 of 40, no seed allowed, none
   * - ``between_4k``
     - the link echoes with the direct path 48 to 80 samples off, both signs, 35 dB
     - 0.00268
     - 5
     - 68 of 72, no seed
   * - ``near_seed_4k``
     - one path 56 to 80 samples off, both signs, with a -3 dB echo 96 samples behind it, 35 dB, so that the search offers the candidate 32 or 64 samples from d
     - 0.00158
     - 8
     - 68 of 72, 1 seed
   * - ``narrow_8k``, ``narrow_4k``
     - one path at about ±300 (8K) or ±150 (4K) samples, only 960 (8K) or 480 (4K) subcarriers at the centre outside the exclusions, 35 dB
     - 0.00389, 0.00284
     - 5, 5
     - 34 and 34 of 36, no seed
   * - ``relock_8k``, ``relock_epoch_4k``
     - one path at about ±300 (8K) or ±150 (4K) samples, then in the seventh symbol a restart at its 16th beat (8K) or a new epoch (4K), after which the direct path is 96 to 144 samples late with a -6 dB echo 120 samples behind it
     - 0.00037, 0.00054
     - 5, 6 after the relock
     - 42 and 42 of 46, 3 and 2 seeds, none to the old path
   * - ``early_8k_192``, ``early_8k_1024``, ``early_4k_192``, ``early_4k_1024``
     - starts at about ±202 samples (8K: the link echoes, and the acquisition set's -3 dB echo at 600 samples, 45 dB) and ±143 samples (8K: three echoes of -7.8 dB at 671, 691 and 711 samples), or ±72 samples (4K: the link echoes, and three echoes of -7.8 dB at 248, 268 and 288 samples), 35 dB unless given; symbol 0 holds the continuous pilots of the link tables only, symbol 1 adds 1, 2, 4 or 8 scattered-pilot phases from a random one and every later symbol one more; a symbol period of 2 (N + L) cycles for the 192 and 1,024 prefixes
     - 0.00045, 0.00035, 0.00264, 0.00188
     - 7, 7, 8, 8
     - 216 of 240 (8K) and 144 of 160 (4K), every first store of one phase among them, 102 and 56 within ±N/16; 23, 24, 2 and 2 seeds, in symbol 2 or 3
   * - ``image_4k``
     - one path at about ±300 samples, beyond the sparse span, with a store that keeps 1, 2 or 3 phases, 35 dB
     - no ``o_ok`` allowed, none set, d ends on the image 512 samples away
     -
     - 54 of 60, all on the image, 6 seeds

A symbol counts as settled when ``o_ok`` is set and the error is within the limit from that symbol on, counted from the start or the relock (from symbol 0, the store of continuous pilots, in the early cases). Every search result was on the model's best candidate. The first symbol of each start gives no search result. In the early cases the 4K starts at ±72 samples were mostly brought in by the coarse window without a seed, and ``o_ok`` came on the path from symbol 4 to 9 over both seeds; in 8K every start but two was seeded in symbol 2 or 3, and ``o_ok`` came from symbol 5 to 7. A far start without a seed is one that the coarse window brought in on its own. With beats back to back a run ends in the cycle in which the one before issues its last point, and the ``gapless_*`` cases check that the replay goes on without a gap. A build with the clear on a new epoch tied off failed ``relock_epoch_4k`` in both starts, because the old path's result was offered to the seeding rule in the first symbol of the new epoch. ``make test-align`` runs seeds 1 and 2 side by side, and the table gives seed 1. The whole target took about five minutes of wall time on a machine loaded with other builds.

Register fields
---------------

All fields are live settings, used from the cycle after they are written.

.. list-table:: Loop, lock and loss fields
   :header-rows: 1

   * - Field
     - Format
     - Meaning
   * - ``CAR_KP``, ``CAR_KI`` (each gear)
     - unsigned 16 bits, gain × 2^24
     - frequency change per symbol for a phase change of one turn × 2^32. A gain of 2^24/(N+L) (1,820 at 8K with the 1,024 prefix) removes a measured frequency error in one symbol.
   * - ``TIM_KP`` (each gear)
     - unsigned 16 bits, gain × 2^16
     - fraction of the measured timing error removed by the one-shot resampler step (65,535 removes all of it)
   * - ``TIM_KI`` (each gear)
     - unsigned 16 bits, gain × 2^16
     - step change (Q2.30) per symbol for a timing error of one OFDM sample × 2^24. A gain of 2^23/(N+L) (910 at 8K with the 1,024 prefix) changes the step by the drift that error would cause per symbol.
   * - ``GEAR_COUNT``
     - unsigned 8 bits
     - fits after lock before the tracking gains apply
   * - ``COUPLE``
     - 1 bit
     - enables the coupled step term
   * - ``COUPLE_RATIO``
     - signed Q2.30
     - sample rate over center frequency, positive when the carrier offset and the clock offset (a resampler step above 2.0) have the same sign (0x15D8_67C4 is 204.8 MHz over 600 MHz)
   * - ``LOCK_THRESHOLD``
     - unsigned Q4.12
     - best trial over the mean of the 17 trials (0x4000 is 4.0)
   * - ``LOCK_CONFIRM``
     - unsigned 4 bits
     - consecutive zero-offset symbols for lock, 0 counts as 1
   * - ``MAX_CORRECTIONS``
     - unsigned 8 bits
     - integer corrections per acquisition, 0 for no limit
   * - ``FIT_THRESHOLD``
     - unsigned 16 bits
     - lowest fit quality that the loops use and the lock watch accepts
   * - ``LOSS_COUNT``
     - unsigned 4 bits
     - consecutive bad symbols for loss of lock, 0 counts as 1

.. list-table:: Outputs to the front end and status
   :header-rows: 1

   * - Signal
     - Format
   * - ``o_nco_freq``
     - turns × 2^32 per OFDM sample, signed
   * - ``o_res_step``
     - input samples per output sample, unsigned Q2.30 (nominal 0x8000_0000)
   * - ``o_res_adj``
     - input samples, signed Q2.30, positive samples later
   * - ``o_int_offset``
     - sum of the corrections in subcarriers, signed, saturated to -16..15
   * - ``o_sp_phase``
     - pattern index j of the symbol in ``o_p2_tag``

Verification
------------

``make test-tracking`` runs the pass-1 fit against a double-precision weighted least-squares model in the testbench, in 4K and 8K mode. Each run has 96 pilots with random references, 10 % excluded pilots carrying random bins, 10 % missing store entries, ten symbols with a drifting phase that wraps past half a turn, a symbol with no valid store entries, a symbol with a poor prediction and a noisy symbol. The delay then walks as the window alignment would move it, with the prediction carrying every jump: to +700 samples and back to -700 in jumps of 16 to 64 samples a symbol, then in jumps of about 1,000 samples until the delay word has wrapped past -4,096, then three symbols of drift alone. One symbol of the walk has no valid store entries and follows the prediction. The last four symbols take the estimates and bins to 1/8, 1/32, 1/64 and 1/128 of the walk's level with noise of one LSB, as an FFT schedule with 10 to 12 halving stages and an input 12 dB weaker give them. The phase and delay must lie within the bound of the fixed-point section above, the delay modulo 8,192 samples, and ``delay_delta`` within the bounds of both fits of the model's change. The quality must be within 200 and ``ok`` the same.

``make test-lock`` drives ``jdb_pilot_lock`` with pass-2 streams built from an OFDM symbol's bins in 4K mode: continuous pilots and scattered pilots boosted by 6 dB, PLC, data cells of 4,000 LSB rms unless a case says otherwise, guard and in-band exclusions and noise at 30 dB, with random gaps between beats and random values on idle beats. Symbols are windowed two ahead of pass 2, so two symbols of the old NCO generation follow every correction. A testbench model of the rules above predicts every symbol's correction, lock and loss. The cases are:

.. list-table:: Pilot lock tests
   :header-rows: 1

   * - Test
     - Checks
   * - ``lock_int_p049``, ``_m049``, ``_p050``, ``_m050``
     - a residual offset of ±0.98 and ±1.0 subcarrier (carrier offset ±0.49 and ±0.5 read with the wrong sign) gives exactly one correction of ±1, then lock after ``LOCK_CONFIRM`` zero readings
   * - ``lock_int_slow_gen``
     - the NCO generation moves on only several symbols after the correction, and no second correction is requested
   * - ``lock_int_sweep``
     - every true offset from -8 to +8 is corrected once and locks
   * - ``lock_cw_exclusion``, ``_shift``
     - a tone 25 dB above data in an exclusion band four subcarriers above a continuous pilot never wins (the testbench first checks that it would win without the exclusion rule)
   * - ``lock_pilots_only``, ``_shift``
     - noiseless symbols with energy only at the continuous pilots, true offset 0 and +5, so every other trial sums to exactly zero: one correction (none at 0), lock, and no loss while tracking
   * - ``lock_sp_phase_a`` to ``_d``, ``_late``
     - scattered-pilot phase at a random pattern start for several spacings, shifts and periods, found on the second fill symbol and equal to the pattern index of the symbol in ``i_p2_tag``, also when the search ends after pass 2 has moved on
   * - ``lock_sp_last_bin``
     - the boosted class is decided by the last subcarrier of the symbol
   * - ``lock_loss_fit``, ``lock_loss_energy``
     - ``LOSS_COUNT`` - 1 bad symbols do not lose lock, ``LOSS_COUNT`` do, with failed fits or with the signal gone
   * - ``lock_level_64``, ``_32``, ``_16``, ``_4``, ``_2``
     - data cells of 64 down to 2 LSB rms in magnitude, which 12 halving stages give with the input about 16 to 46 dB below full scale, true offset +3: one correction and lock, the scattered-pilot phase on the second fill symbol, no loss over ``LOSS_COUNT`` + 2 tracking symbols, and loss after ``LOSS_COUNT`` silent symbols

``make test-loop`` runs ``jdb_loop`` in closed loop with a symbol-rate model of the NCO and resampler, at 8K with the 1,024 prefix unless a case says otherwise. The loop outputs reach the model three symbols after the symbol they were measured on, while the loop is built with ``APPLY_4K`` and ``APPLY_8K`` at zero, so its catch-up uses D = 0 and takes no mean. A second build with the receiver's leads (3 and 2) runs the ``loop_catch`` cases, where the loop's own queue holds each correction and the model reaches the next symbol. There the testbench also models the in-flight compensation from the last four updates, checks the loop's frequency, step and phase step against the equations as each update ends, and checks that each lands unchanged at the window end of its target and nothing lands in between. The first fit after lock is measured against the window before it, as the first usable fit is in the receiver. After every fit the frequency, step and phase step must match the equations above within 2, 3 and 1 LSB, and fits that are not ok, below ``FIT_THRESHOLD`` or before fill must change nothing.

.. list-table:: Loop tests
   :header-rows: 1

   * - Test
     - Checks
   * - ``loop_steps``
     - ``i_acq_found`` sets the frequency to ``cfo_angle``·2^16/N in 4K and 8K, an integer correction d adds d·2^32/N, and each pulses ``o_nco_step`` once
   * - ``loop_gear``
     - the gear shifts after ``GEAR_COUNT`` fits, no update before fill, and SEARCH returns everything to nominal
   * - ``loop_track_p10``, ``_m10``
     - ±10 ppm and a carrier offset, coupling off: RMS timing error below 0.02 sample over the last 100 of 300 symbols, carrier error below 0.002 turn per symbol, and timing error never over one sample
   * - ``loop_clock_reversal``
     - the same with the clock offset stepped from +10 to -10 ppm at symbol 200 of 400, with the catch-up, its remainder, the quiet fits and the held integral in the testbench model, and exactly one catch-up
   * - ``loop_catch_8k_part``, ``_8k_whole``, ``_4k_part``, ``_4k_whole``
     - the receiver's leads, the clock offset stepped by 20 ppm at symbol 200 of 400 inside the drift of one fit, which sees 0.5, 0.2, 0.8 and 0.5 of it, at 8K with the 1,024 prefix and at 4K with the 192 prefix, with every fit usable from the step to three symbols past the checked one: every fit against the model with the mean of two drifts, exactly one catch-up and one mean, seven symbols after the step the step within three standard deviations of the mean's noise of the clock (0.46 ppm at 8K and 0.99 ppm at 4K for 0.002 sample per fit), RMS timing error below 0.02 sample over the last 100 symbols and never over one sample
   * - ``loop_catch_8k_cut``, ``_8k_cut_remainder``
     - the ``_8k_part`` step with symbol 202, where the mean would be, or symbol 201, where the remainder would be, without a pass: the fit after it takes neither, and then exactly one catch-up and no mean, with the step seven symbols after the step within three standard deviations of one drift's noise of the clock (0.92 ppm), or a second catch-up after the hold with its mean, and the step 14 symbols after the step within the mean's bound
   * - ``loop_rate_restart_8k``, ``_4k``
     - the clock offset stepped from +10 to -10 ppm at symbol 200 of 300, at 8K with the 1,024 prefix and at 4K with the 192 prefix: after every fit the restart symbol against the testbench model of the rate restarts (the alignment cases use the same model), a restart within three symbols of the step, and none from symbol 60 to the step
   * - ``loop_coupled_p10``, ``_m10``
     - coupling on with the carrier offset that the ±10 ppm crystal causes: the coupled term carries the clock offset and the timing integral stays within 10 % of it
   * - ``loop_pull_p10``, ``_m10``, ``loop_pull_4k_p10``, ``_m10``
     - ±10 ppm at 8K with the 1,024 prefix and at 4K with the 192 prefix: from the update on the second fit after lock, which refines the pull of the first, to the end of 60 symbols, the step stays within 0.5 ppm of the plant's clock
   * - ``loop_align_8k``, ``loop_align_4k``
     - windows late by 14.22 samples at 8K with the 1,024 prefix and +5 ppm, and early by 6.3 samples at 4K with the 192 prefix and -5 ppm, with measurement noise of ±0.01 sample, one measurement in ten not ok, six stale measurements whose window end has passed and two symbols without a pass: every adjustment, skip and NCO phase step (F·K/2 at a carrier of 5.19 subcarriers) after a window end against a testbench model of the alignment rules and of the loop (pieces exact, phase step within 1 LSB, step and frequency as above), each gap driven by a cycle model of the resampler's issue rule, at least three resampler outputs between adjustments and the whole run after a backward skip, all before the next window, the prediction, ``o_align_total`` and the restart symbol exact, the windows within 0.02 sample RMS of the offset over the last 20 of 70 symbols, and zero after SEARCH
   * - ``loop_align_8k_inside``, ``loop_align_4k_inside``, ``loop_align_4k_beyond``
     - the same with backoffs of 32, 8 and 4 samples: the steps from inside the margin never move the restart symbol and the two inside cases must see no restart, and the beyond case must restart at the symbol after its landing. The fits of ``loop_align_4k_beyond`` after the two symbols without a pass see three symbols of drift, over 1/16 sample, which must not start a catch-up
   * - ``loop_align_far_8k``, ``_far_8k_gaps``, ``_far_4k``, ``_far_4k_gaps``
     - the same with offsets of +1,100.37 and -1,023.61 samples at 8K with the 1,024 prefix (±5 ppm) and -48.71 and +47.29 samples at 4K with the 192 prefix (-2 and +5 ppm), backoffs of 128, 0, 0 and 16 samples, FILL until symbol 12 in 8K and 14 in 4K, so that the move lands in one early gap or in late gaps of L/2 - 32 samples before TRACK (at 4K a few quarter steps too, which must not move the restart symbol). The fitted delay is Q13.19 and goes past ±128 samples, so e_t and the prediction are checked across the range where the old Q8.24 word wrapped. The plain cases add a second resampler output in the cycle after every adjustment, and the ``_gaps`` cases give one output in six cycles on average with a stall of 2,400 cycles in every gap
   * - ``loop_move_{4k,8k}_{192,1024}_{late,early}_{half,far}`` and their ``_gaps`` copies
     - moves of ±L/2 and ±(L - backoff) at both sizes and prefixes at ±2 ppm, with unbroken input and with input gaps: the move lands in ⌈S/(L/2 - 32)⌉ gaps when late and in one when early, the first window after it within one sample of the target, the last 20 windows within 0.02 sample RMS, and every landing ends before the next window (late moves at least 48 outputs before it, 54 with gaps)
   * - ``loop_align_early_limit``, ``loop_align_4k_early_kept``, ``loop_align_8k_late_beyond``
     - an early step clamped at 2,047 samples, early windows inside the larger of the backoff and a sixteenth of the roll-off that keep the store, and late windows beyond the backoff at 8K that restart it
   * - ``loop_align_relock``
     - a relock with the window symbols at 40,000 (8K, 1,024 prefix) and at 65,000 (4K, 192 prefix), long after the steps of the first lock: the first step measured after the relock must land on the window end D_A symbols later, the pieces and ``o_align_total`` follow the testbench model at every window end, the total is zero out of lock, and it ends equal to the new offset. Symbol numbers run on through a relock, so a bound taken from the last target before the clear would hold the step back until the count wraps

