Design review
=============

The architecture was reviewed before design work by reviewers who had only the requirements and the architecture description. They worked concrete cases through it and reported the faults they could show. A second reading of the same plan later added the cases R16 to R21, and the changes made for synthesis, isolation and timing closure were read the same way (R22 to R26). The window alignment after lock and the changes around lock and re-enable were worked through the same way, partly by the tests that first showed the cases (R27 to R33). R34 is a case that the acquisition's sweep with the cyclic suffix showed. R35 and R36 came from the long clock-step runs and the reliability analysis. The path search over the whole prefix and the changes that came with it (wrapping delay, restart after a large landing) were read the same way before they were built, by a reviewer who had no part in them (R37 to R44). R45 and R46 were found in a reading of the whole RTL before release, each with a unit test that fails without its fix. R47 came from a new top-level test of the acquisition's worst case in R13. The early path search, the landing of a move in one gap, the restart margin and the acquisition's early end were read before they were built by a reviewer who had no part in them (R52 to R56). Each row gives the failing case, its severity, the fix now in the design, the test or run that covers it, and that test's result. The results of ``make test`` come from its CI run on commit 74c5665, whose logic is that of this tree except that ``jdb_map_stream`` now resets its pass-2 bank register. The long runs and ``make sweep-acq`` are those recorded in the verification plan and on the design pages, all made before the reading for release and some earlier still, so each such result says which RTL it ran on. A covering test named here that is still on the known-issues list in the verification plan does not yet show the fix working.

.. list-table::
   :header-rows: 1
   :widths: 4 31 7 26 15 17

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - R1
     - Spacing 128, shift 1. The window numbers symbols from its own count, so unless acquisition starts on a pattern boundary every expected scattered pilot is a data cell, and the estimator divides data by pilot references.
     - Serious
     - After lock, pass 2 sums energy per residue class modulo the spacing, takes the boosted class, confirms its shift on the next symbol and sets the map's pattern phase.
     - ``sp_phase_random`` (several seeds)
     - passes (``make test``)
   * - R2
     - Carrier offset +0.49 subcarrier wraps to an integer offset of +1. Symbols already in flight still read +1 and each asks for another correction, so the offset oscillates.
     - Serious
     - The NCO generation travels in the frame tag. Pilot lock applies one correction per generation and reads older symbols with the correction subtracted.
     - ``int_offset_edge`` (±0.49 and ±0.5 subcarrier, correction counter read back)
     - passes (``make test``)
   * - R3
     - A commit applies at symbol S while S-1 and S-2 are still in the FFT or a symbol bank. Firmware then rewrites the old bank, now the shadow, and S-2 leaves under a half-changed exclusion mask.
     - Serious
     - Per-bank in-flight counts. The commit stays pending and the shadow refuses writes until the old bank's count is zero.
     - ``commit_shadow_busy``
     - passes (``make test``)
   * - R4
     - A commit inserts a continuous pilot low in the list, and the tracker compares every later pilot with another subcarrier's channel. A change of CP LFSR does the same.
     - Serious
     - Pilot references are read from the estimator store at the pilot's own subcarrier. List entries carry reference bits expanded by the map. Entries without a valid estimate get zero weight.
     - ``commit_cp_list_locked``
     - passes (``make test``)
   * - R5
     - Loss of lock and relock within a pattern period, power-up with random RAM, a symbol-number wrap or a long output stall leave entries that look young but were measured against another reference.
     - Serious
     - A valid bit per entry. The store is swept on reset, loss of lock and mode change, and pass 2 invalidates aged entries as it passes.
     - ``relock_after_fade``, ``reset_under_traffic``, unit test ``test-chest``
     - all three pass (``make test``)
   * - R6
     - A CW interferer 25 dB above data, four bins from a continuous pilot inside an exclusion band, wins the trial at +4.
     - Serious
     - Continuous pilots with any excluded subcarrier within ±8 are left out of every trial.
     - ``interferer_beside_cp``
     - passes (``make test``)
   * - R7
     - An input underrun after cut-through start lets the FFT overtake the writer. The padded frame keeps a matching tag and pass 1 kicks both loops with a smeared spectrum.
     - Serious
     - Cut flag in the frame tag. The bank is freed without passes, the loops skip the symbol and the drop is counted.
     - ``input_gap_cut``
     - passes (``make test``)
   * - R8
     - 8K, 1,024 prefix, clock offset stepping from +10 to -10 ppm. Drift changes by 0.184 sample per symbol and a fit against the state at lock passes its one-sample range.
     - Serious
     - Incremental detector against the prediction from the previous symbol, with unwrapped accumulators.
     - ``clock_step_8k`` (long run, ``make dv-long``)
     - passes in ``make dv-long`` before the path search
   * - R9
     - 8K with echoes to 950 samples and one exclusion band. Held or mirrored edge values cost 1.8e-6 to 8.6e-6 of signal power against a total allowance of 3.86e-6.
     - Serious
     - One-sided coefficient sets chosen by distance from the edge, exact for delays up to the prefix, as banked tables.
     - ``e2e_4k_cp192`` (MER), ``mer_8k`` (long run, ``make dv-long``)
     - ``e2e_4k_cp192`` passes (``make test``), ``mer_8k`` passes in ``make dv-long`` before the reading for release
   * - R10
     - Writing bin k at address k outputs the upper half of the band first.
     - Minor
     - Subcarrier k is FFT bin (k + N/2) mod N.
     - ``e2e_4k_cp192`` (order check against the model)
     - passes (``make test``)
   * - R11
     - A commit pending across the search, or across a symbol-number wrap.
     - Minor
     - Modular comparison within half the range, a cancel bit, and a commit pending during search applies at the first windowed symbol with the late flag.
     - ``commit_rules``
     - passes (``make test``)
   * - R12
     - Many channel resets within one FFT latency could bring a stale frame's epoch back.
     - Minor
     - A channel reset marks that channel's tag-FIFO entries for discard.
     - ``reset_burst_isolation``
     - passes (``make test``)
   * - R13
     - The acquisition budget was optimistic. The worst case, 4K beside 8K with an integer offset of ±1, is about P + 15.4 symbols.
     - Minor
     - Corrected budget with bounded search and confirmation counts.
     - ``e2e_4k_cp192`` (acquisition time reported and checked)
     - passes (``make test``) on one 4K channel. The worst case of the row, 4K beside 8K with an integer correction, is not run as one test
   * - R14
     - A 2,000-symbol run at 8K with the 1,024 prefix is 37 million cycles, too long for every landing.
     - Minor
     - Short top-level tests in CI with small invented pilot periods, long runs under their own target.
     - Cycle counts printed by every top-level test
     - no test (the counts appear in the log of every CI test)
   * - R15
     - Acquisition memory was understated.
     - Minor
     - Corrected to about 280 kbit per channel with 24-bit samples.
     - Memory table of the Design description
     - no test
   * - R16
     - A 4K channel loses lock at symbol 500 while 501 and 502 are still in flight. The sweep ends before 502 reaches pass 2, which writes its pilots back as valid, and the channel relocks three samples away with stale entries in the store.
     - Serious
     - Loss of lock bumps the epoch, so every frame in flight is freed as stale without passes. The sweep waits until the running pass ends.
     - ``relock_after_fade``
     - passes (``make test``)
   * - R17
     - W = 8 with subcarriers 1000 and 1006 excluded leaves a segment of five bins. The one-sided set for bin 1003 reads past bin 1005, into the excluded bin and the next segment.
     - Serious
     - Segments shorter than 2W + 1 bypass smoothing and use each bin's own time-averaged estimate. The minimum is given on the Channel estimator, equalizer and output page.
     - Unit test ``test-chest`` (five-bin segment), ``short_segment``
     - both pass (``make test``)
   * - R18
     - The 2:1 rate change has no low-pass filter before it, so input at 108.8 MHz lands on the subcarrier at -96 MHz and white input noise doubles the in-band noise, about 3 dB of MER.
     - Serious
     - A half-band low-pass filter at 409.6 Msps ahead of the Farrow, passing ±96 MHz and stopping beyond ±108.8 MHz. Its residual folding has its own entry in the MER budget.
     - Unit test ``test-resampler`` (stopband check), ``e2e_4k_cp192`` (MER)
     - both pass (``make test``)
   * - R19
     - A channel reset clears the in-flight counts while one of its frames is in the FFT. The frame is later discarded and counted down, so the count goes to -1 and the next commit never applies.
     - Serious
     - Frames discarded by a channel reset never count down. An assertion checks that a count never goes below zero.
     - ``commit_after_reset``
     - passes (``make test``)
   * - R20
     - Firmware cancels a commit that has just applied while the old bank still has symbols in flight. The cancel ends the write refusal and the old bank is rewritten under pass 2 of symbol 99.
     - Serious
     - Cancel acts only before the commit applies. After that it is ignored, the status shows the commit applied, and the shadow stays locked until the old bank's count is zero.
     - ``cancel_after_apply``
     - passes (``make test``)
   * - R21
     - A channel reset while the consumer holds TREADY low withdraws an offered beat, which the AXI4-Stream protocol forbids.
     - Serious
     - The final output register is outside the channel reset. It holds an offered beat until it is accepted and then presents nothing more. Only the global reset clears it.
     - ``reset_under_traffic`` (TREADY held low across the reset)
     - passes (``make test``)
   * - R22
     - Channel 1 is reset while channel 0 is locked. Channel 0's frames now wait longer for the shared FFT, its pass-1 results come back a symbol later, and its loop corrections land on different symbols, so its output depends on the other channel.
     - Serious
     - Once locked, a correction computed from symbol s takes effect at the end of the window of symbol s + 3 (4K) or s + 2 (8K), counted in the channel's own samples, and each new update subtracts the corrections still in flight.
     - ``isolation_compare`` (channel 0 beats identical with channel 1 idle and disturbed)
     - passes (``make test``)
   * - R23
     - Firmware cancels a pending commit in the cycle a window takes the shadow bank. The symbol carries the new bank, but the commit is withdrawn, so the shadow is unlocked and a table write reaches the bank the symbol uses.
     - Serious
     - A cancel in that cycle is too late. The commit applies at that window's symbol and the shadow stays locked.
     - Proof ``jdb_map_cancel`` (``make formal``)
     - proof passes (``make test``)
   * - R24
     - Pilots measured just after lock, before the pulled-in resampler step lands, carry the clock-offset error into the time-averaged store, which takes several pattern periods to forget it.
     - Minor
     - Until the tracking gear, a pilot restarts every store entry written before the pulled step took effect.
     - ``reset_burst_isolation``, ``mer_budget``
     - ``reset_burst_isolation`` passes (``make test``). ``mer_budget`` was within its allowance in ``make dv-long`` before the window alignment, with no later result
   * - R25
     - An interferer 20 dB above data inside an exclusion band saturates the FFT at the earlier schedules, and ingress in an exclusion band is often 20 to 30 dB above data.
     - Minor
     - Schedules halving seven stages carry a tone 25 dB above data with 5.1 dB (4K) and 1.9 dB (8K) of headroom.
     - ``e2e_4k_cp192`` (tone at 25 dB, no saturation counted)
     - passes (``make test``)
   * - R26
     - A tone 25 dB above data sits in an exclusion band four subcarriers from a continuous pilot. The pilot carries leakage that rotates from symbol to symbol and enters the pass-1 fit with its full weight, so common phase and delay swing on every symbol.
     - Serious
     - A pass-1 read reports a pilot whose residual energy reaches an eighth of its power as invalid, so the fit gives it no weight.
     - ``interferer_beside_cp``
     - passes (``make test``)
   * - R27
     - The acquisition places the boundary tens of samples off the backoff (about half the roll-off late under the transmitter's tapered cyclic suffix, less its lead), and the pass-1 fit measures delay only against the estimator store, whose frame the first store symbol fixes. Nothing after lock can see the error, so the windows stay off the backoff for the whole link.
     - Serious
     - The acquisition detects the suffix and moves its peak back. After lock a discriminator (``jdb_align``) measures where the strongest path of the channel estimate sits, and the loop moves the resampler by the difference in paced steps, so the window start in the channel's own count never moves.
     - ``timing_8k_2000``, ``window_probe_*`` (``make dv-long``), ``test-align``, ``loop_align_4k``, ``loop_align_8k``
     - ``test-align``, ``loop_align_4k`` and ``loop_align_8k`` pass (``make test``). ``timing_8k_2000`` and ``window_probe_*`` pass in ``make dv-long`` before the reading for release
   * - R28
     - An alignment step lands on a window whose frame is then cut by an input gap. Its jump was attached to that symbol's pass-1 prediction, so the jump is lost and the next fit sees a delay change of several samples and fails the two-sample rule.
     - Serious
     - The loop records the jump of each step against the window start it lands on, so a cut frame loses none.
     - ``input_gap_cut``
     - passes (``make test``)
   * - R29
     - TREADY held low for several symbols lets later windows pass before pass 1 of an earlier symbol runs, so the jump of that symbol could be lost before its prediction was formed.
     - Serious
     - The jump for a pass-1 symbol is taken from the kept steps by their target symbol, not from the newest one.
     - ``axis_backpressure``
     - passes (``make test``)
   * - R30
     - A window error beyond the discriminator's pull-in (about ±95 samples in 8K, less in 4K with a backoff) makes it settle on a sidelobe with its ``ok`` flag set, so the alignment moves the windows further late into the next symbol.
     - Serious
     - The discriminator no longer sets ``ok`` on such a peak (R33). The acquisition's suffix correction keeps the first windows within a few samples in every case tested.
     - ``window_probe_*`` (within the pull-in only), ``far_8k`` and ``far_4k`` in ``test-align``
     - ``far_8k`` and ``far_4k`` pass (``make test``), ``window_probe_*`` pass in ``make dv-long`` before the reading for release
   * - R31
     - ``ENABLE`` is cleared in TRACK and set again. Acquisition kept searching while disabled and moved the NCO, so the find at re-enable was measured on corrected samples and the new lock took a wrong resampler step.
     - Serious
     - A disabled channel holds its search idle and drops a find already on its way, so a re-enable starts from a clean search.
     - ``disable_and_relock``
     - passes (``make test``)
   * - R32
     - A CP list entry below its predecessor is skipped by the type stream, but pass 1 still read it as a continuous pilot, a data cell, so every fit carried a wrong phase.
     - Serious
     - Every user of the CP list skips the same entries, by one rule in the specification.
     - ``cp_list_out_of_order``, ``test-tracking``
     - both pass (``make test``)
   * - R33
     - The windows start beyond the discriminator's pull-in, next to an echo (the direct path 96 to 144 samples late, a -6 dB echo 120 samples behind it). The fine window settles on the echo with ``o_ok`` set, and the loop moves the windows onto it.
     - Serious
     - ``o_ok`` also requires the path under the fine window to hold at least half of the power of the estimates, which no sidelobe and no echo weaker than the direct path does. The windows then stay where the acquisition put them.
     - ``far_8k``, ``far_4k`` (``test-align``)
     - both pass (``make test``)
   * - R34
     - The transmitter's tapered cyclic suffix at 35 dB with three echoes inside the prefix. The acquisition's suffix correction moved the newest-sample peak back by half the roll-off, but with a window of a quarter of the taper that peak comes earlier, so roll-offs above three quarters of the prefix came out up to 130 samples early. Below half the prefix its dip test failed against the echoes and the peak stayed up to 40 samples late, and a search whose peaks were corrected on one symbol and not on the next lost a symbol. 47 of the 300 sweep cases with the suffix missed in ``make test-frontend``.
     - Serious
     - The refine window spans the clean prefix and a quarter of the roll-off. A suffix is taken when the newest-sample peak trails the boundary-score peak by an eighth and the coherence peak (``|P|^2 - R Q``) by a sixteenth of the roll-off. The coherence peak (roll-off up to half the prefix) or the boundary-score peak is then moved back by half the overhang and a suffix lead, and without a suffix the later of the newest-sample and coherence peaks is taken. A stretched segment ends once its peaks show the suffix.
     - ``test-frontend`` (``acq_sfx_sweep_*``, ``acq_*_sfx``), ``make sweep-acq``
     - known issue in both. ``test-frontend`` misses 6 of the 34 ``acq_*_sfx`` and 7 of the 300 ``acq_sfx_sweep_*`` cases (``make test``), and ``make sweep-acq`` missed 105 of 3,000 on 33c985f
   * - R35
     - An instant sample-clock step of 20 ppm at 8K with the 1,024 prefix. The tracking gear takes the new drift through its proportional and integral parts and a re-pull on the second fit after the step, so the windows drift by about 0.18 sample a symbol for four symbols before the correction lands (0.71 sample at worst).
     - Moderate
     - A fit whose drift exceeds 1/16 sample a symbol in the tracking gear moves the step at once and adds a phase step for the windows still to come before it lands, and the next fit adds the remainder. The specification gives what the receiver guarantees across such a step.
     - ``clock_step_8k``, ``clock_step_8k_coupled``, ``clock_step_8k_run`` (``make dv-long``)
     - ``clock_step_8k`` passes, and ``clock_step_8k_coupled`` and ``clock_step_8k_run`` fail, known issue (the symbol after a step below the 20 dB floor, and in ``clock_step_8k_run`` the timing over the whole run), all in ``make dv-long`` before the path search
   * - R36
     - A channel's first residuals enter the estimator's noise average against the running mean of the estimates, so they carry up to twice the noise of one pilot estimate, and the reliability reads about 1 dB low until the average forgets them.
     - Minor
     - Each residual is scaled to the noise of one estimate before it is averaged, with the factor that the MER already used, and the average's step is rounded.
     - ``reliability_4k_45db``, ``reliability_4k_35db`` (``make dv-test``), ``reliability_8k_*`` (``make dv-long``)
     - the 4K tests pass (``make test``), the 8K tests pass in ``make dv-long`` before the path search
   * - R37
     - The path search seeds the discriminator's d whenever its result is far from d and the discriminator has not converged. A start inside the pull-in with an echo that the search ranks close to the direct path, or a result left from before a relock, reseeds d while the fine window is still pulling in on the right path, and the two fight.
     - Serious
     - A seed needs a result from a search that started after the last seed, restart or new epoch, ε* at least 32 samples (one candidate spacing) from d, and either a settled fine window that fails the trust test or eight results in a row without a settled fine window (Tracking page, Seeding).
     - ``pullin_8k``, ``pullin_4k``, ``near_seed_4k``, ``wide_*``, ``gapless_*``, ``far_*`` (``test-align``, seeds per start counted), ``acq_set_far_4k``
     - the ``test-align`` cases pass (``make test``). ``acq_set_far_4k`` is aligned but fails, known issue (first 8 symbols 1.4 dB short), in ``make dv-long`` before the reading for release
   * - R38
     - With the windows several hundred samples off, the pass-1 delay of the first fits exceeds the ±128 samples of its Q8.24 field, wraps, and the loop reads a wrong timing error.
     - Serious
     - The fitted delay, its change and the prediction are Q13.19 and wrap modulo 8,192 samples. The loop forms the timing error in 37 bits, where the landed alignment wraps the same way, and only then saturates it (Tracking page, Window alignment).
     - walk to ±700 samples in ``test-tracking``, ``tb_eq_derot`` (``test-common``), ``test-loop``
     - all pass (``make test``)
   * - R39
     - A far start at a short prefix needs several L/16 steps, and the first of them lands only after the first-output cut-off of FILL. The output then starts with windows that are not yet on the backoff of the path.
     - Moderate
     - Reduced. The path search now works from the sparse store of the first fill symbols and seeds d in the update of fill symbol 4 (Tracking page, Path search), and a move lands whole in one gap when the windows are early and in gaps of L/2 - 32 samples when they are late (Window alignment). The windows are on the backoff at the first output in all four cases. A late move from beyond the backoff still restarts the estimator (R40), and in 8K it lands 5.5 to 6.6 symbols before the first output, so the first pattern period of output still misses in the two 8K cases.
     - ``acq_set_far_8k``, ``acq_set_far_4k``, ``acq_set_ci_far_4k``, ``acq_set_far_8k_cluster`` (``make dv-long``, ``make dv-test``), ``early_*`` and ``image_4k`` (``make test-align``), ``loop_move_*`` (``make test-loop``)
     - ``acq_set_far_4k`` and ``acq_set_ci_far_4k`` pass (first 8 symbols 27.56 dB against the ideal receiver's 27.77 dB). ``acq_set_far_8k`` (39.55 dB against 40.20 dB) and ``acq_set_far_8k_cluster`` (28.86 dB against 29.41 dB) fail, known issue. The unit tests pass.
   * - R40
     - The estimator restarted after every landed step of more than one sample, so a link whose windows needed a small correction inside the prefix lost a pattern period of output for nothing.
     - Moderate
     - A landing in FILL restarts the estimator only when the windows were further from the target than the backoff of the current bank (one sample at zero backoff) just before it.
     - ``loop_align_8k_inside``, ``loop_align_4k_inside``, ``loop_align_4k_beyond`` (``test-loop``), FILL wait cases of ``test-control``
     - all pass (``make test``)
   * - R41
     - A narrow channel (24 MHz at the band centre) or a wide exclusion band: the search counted excluded subcarriers as missing, so no segment ever qualified and the search never gave a result.
     - Moderate
     - A run qualifies on its present points against its open (not excluded) ones, with at least 32 present points, and a result needs at least half of the open runs.
     - ``narrow_8k``, ``narrow_4k`` (``test-align``)
     - both pass (``make test``)
   * - R42
     - After a channel reset or a relock, the search's last result stays valid and can seed d onto a path of the old link.
     - Moderate
     - The result, its scale and its found flag are cleared on restart, channel reset and the first beat of a new epoch, and a run in flight from the old epoch is dropped.
     - ``relock_8k``, ``relock_epoch_4k`` (``test-align``)
     - both pass (``make test``)
   * - R43
     - A large window step also turns the symbols after it by c·S/N turn at a carrier offset of c subcarriers, which the loops do not predict, so the carrier loop takes it once as a phase error.
     - Minor
     - Not removed. Pass 2 takes the phase out of every symbol, and the effect on the frequency is written in the Tracking page (Window alignment).
     - ``acq_set_far_*`` (MER from one pattern period after the first output)
     - within 0.3 dB of the ideal receiver from symbol 8 on, but each case fails on its first 8 symbols, known issue (``make dv-long`` before the reading for release)
   * - R44
     - Far paths at short prefixes take many symbols, because a step is at most L/16 (12 samples at the 192 prefix), so a path 200 samples off needs about 17 steps.
     - Minor
     - Removed. Whole samples of a step go to the resampler as skipped input samples, or as outputs that advance one input sample instead of two, and only a fraction of a sample is paced. An early move of any size up to 2,047 samples lands in one gap, and a late one in gaps of L/2 - 32 samples (Tracking page, Window alignment).
     - ``acq_set_far_4k``, ``acq_set_ci_far_4k``, ``loop_move_*`` (``make test-loop``), the skip segments of ``make test-resampler``
     - all pass (``make test``, ``make dv-long``)
   * - R45
     - A relock with the window symbols past 32,768. Symbol numbers run on through a relock, but the clear set the last alignment target to zero, so the first step after the relock was held back to target 1, which the windows do not reach until the 16-bit count wraps.
     - Serious
     - The last target bounds the next one only once a step has been issued since the clear.
     - ``loop_align_relock`` in ``test-loop``
     - passes (``make test``)
   * - R46
     - Tracking shift a = 15. The steady-state noise E - floor(E/2^(a+1)) formed a + 1 in the four bits of a, so the shift wrapped to zero, the noise average decayed to zero and the reliability read as noiseless.
     - Serious
     - a + 1 is formed one bit wider.
     - second run of ``test-chest`` (a = 15, 48 symbols)
     - passes (``make test``)
   * - R47
     - 4K at the 192 prefix beside 8K at the 1,024 prefix, about 92% of the FFT. With ``tready`` held high the 4K channel drops a window about every 15 symbols (``WINDOW_DROP``), which the specification allows only under back-pressure. The load runs had both channels in the same mode.
     - Serious
     - A 4K bank in its last 64 beats of fill, with no pass of its channel running or queued, no longer counts against a new admission, so frame k+2 can be admitted 12,288 cycles after frame k. An 8K bank gets no such lead, because its pass of 8,528 cycles is longer than the time from an admission to the new frame's first bin (about 8,240 cycles). The scheduler takes a channel passed over at an earlier decision first, then a 4K frame before an 8K frame, round robin within each class, so an 8K frame waits for one 4K frame at most and the worst wait stays at 12,288 cycles. Neither part alone removes the drops of 4K beside 8K at the 1,024 prefix. The reservation bound ``a_res_bound`` now allows one reservation more exactly while a 4K bank is about to start its pass, and the scheduler's checker and proof state the new order.
     - ``sched_mixed_4k_8k_cp1024_0`` and ``_1``, ``sched_mixed_4k_8k_cp192_0`` and ``_1`` (``make test-sched``, bank model with the hold of the RTL), the release lead in the bank test (``make test-tracking``), ``acq_worst_4k_p1_8k_m1``, ``acq_worst_4k_m1_8k_p1`` (long run, ``make dv-long``)
     - the four load cases drop no window and wait at most 8,173 cycles, where the scheduler and banks without the fix drop 10, 10, 1 and 1 of 161 4K windows and wait up to 15,422 cycles. The bank test and the proofs of the scheduler and the banks pass. Both ``acq_worst_*`` tests count no ``WINDOW_DROP`` and no collision and output every symbol, and still fail, known issue, on the 8K first output 0.12 symbol late in the first and the 4K MER of the first 8 symbols 0.81 and 0.66 dB short (all run locally on this tree, not yet in a CI run)
   * - R48
     - A channel is reset while it waits behind the other channel's frame. Its passed-over flag survived the reset, so its first frame after the reset went ahead of the other channel's 4K frame at the next contested decision.
     - Minor
     - A channel's passed-over flag is cleared in every cycle in which the channel is not active (in reset). The check that at most one read starts at a time is back at the end of the scheduler.
     - ``sched_reset_passed_over`` (``make test-sched``), the scheduler's proof, ``sched_reset_order`` (large build, every admission against the testbench's own copy of the rule)
     - all pass (``make test``). On the scheduler without the fix the unit case misses at three admissions, the proof fails at step 11 and ``sched_reset_order`` admits channel 1 where channel 0 was due.
   * - R49
     - Control registers written before any read under a reset flag relied on that flag, not on a reset of their own. ``SP_PHASE`` of ``STATE`` showed the power-up value of the pattern-phase register until the first phase report, and a later change that read one of these registers earlier would have read random state.
     - Minor
     - Every register that steers control has a synchronous reset: the pattern-phase search, the acquisition's refine and run state, the window schedule, the map's bank and index registers, the fit and loop symbol registers, the scheduler's pending and feeding channel, the banks' bank and tag registers, the estimator's restart state and the alignment's edge, epoch and search state. ``SP_PHASE`` reads 0 from reset until the phase is found.
     - ``e2e_4k_cp192``, ``reset_under_traffic``, ``isolation_compare`` (beat digests equal to those before the change), ``register_access`` (``STATE`` after reset)
     - pass (``make test``)
   * - R50
     - ``BLIND`` = 1, the bank at 4K with the 192 prefix and the link at 4K with the 256 prefix and 0.3 subcarrier of carrier offset. The mismatched find set the carrier NCO to its offset while the channel stayed in SEARCH, so the next find, measured on derotated samples, saw only the residual. After firmware committed the 256 prefix, the matching find set the NCO to that residual and the channel locked with the whole offset uncorrected.
     - Serious
     - Only a find that matches the bank reaches the window and the loops. Channel control and the ``ACQ_FOUND`` and ``MODE_MISMATCH`` events still see every find.
     - ``mismatch_then_lock``, ``mismatch_twice_then_lock``
     - both pass (``make test``). Before the fix ``mismatch_then_lock`` locked with ``ACQ_CFO`` at -55 against 19,661 and its MER 38.64 dB against 44.26 dB, while ``mismatch_twice_then_lock`` passed because the second find had set the NCO back to zero.
   * - R51
     - An output stall in TRACK of 32,768 to 65,535 symbols. The map read the distance from its pattern anchor to the next symbol as negative, stopped its pattern calculation and left every later symbol without scattered pilots while the channel stayed in TRACK.
     - Serious
     - The distance is taken as unsigned, because pass 2 runs in symbol order and a return to SEARCH forgets the anchor. A stall of 65,536 symbols or more still wraps the 16-bit symbol number, which is exact only for a period that is a power of two (known issue).
     - long-stall case of ``test-control`` (gaps of 32,768, 65,535, 40,000 and 49,152 windows)
     - passes (``make test``). The map before the fix left the scattered pilots out from the first symbol after the gap of 32,768.
   * - R52
     - A move landed whole in one gap turns the symbols after it by c·S/N turn for a carrier offset of c subcarriers: 0.94 turn at c = 8 for 480 samples at 4K. Near half a turn the pilots of pass 1 straddle the wrap and the fit fails for as long as the turn stays.
     - Serious
     - The loop moves the NCO phase by F·K/2 with every skip of K input samples, F the NCO frequency in use. What is left is the turn of the fractional piece and of the loop's own phase step.
     - ``loop_align_*`` and ``loop_move_*`` (``make test-loop``, every NCO phase step against F·K/2 at 5.19 subcarriers)
     - pass (``make test``)
   * - R53
     - A path further from the store frame's zero than the sparse search's span (about 240 samples in 4K) is found as its image N/8 away, and with one to three scattered-pilot phases in the store the image holds 60 to 100 % of the path's power, so the fine window on the image passes the trust test.
     - Serious
     - ``o_ok`` also needs half of the open subcarriers of the symbol to hold an estimate. From four phases on an image holds at most 43 % of the power and fails the trust test, and the next result reseeds.
     - ``image_4k`` (``make test-align``, a path at ±300 samples on a store of one to three phases)
     - passes (``make test``). Without the rule the case fails with ``o_ok`` on a wrong peak.
   * - R54
     - The early seed asked for a result at least 64 (4K) or 128 (8K) samples from d, and the far cases' results lay exactly there, so a coarse window that had moved d a few samples towards the path blocked the seed.
     - Moderate
     - The distances are 48 and 112 samples, below the results of the far starts and above those of the starts that the coarse window brings in on its own. The wait for an unsettled fine window is four results instead of eight.
     - ``early_4k_*``, ``early_8k_*``, ``pullin_*`` (``make test-align``)
     - pass (``make test``)
   * - R55
     - When two refine peaks take different suffix decisions, taking the second in the form of the first accepts a boundary about 30 samples late if the first decision was the wrong one (a 17 dB case at the 192 prefix on the Acquisition page).
     - Serious
     - Both peaks are compared in their suffix form, which is the earlier one. A replay of the traced peaks of ``make test-frontend`` turned 25 misses into passes with this form and lost none.
     - ``make test-frontend``, ``make sweep-acq SWEEP=300``
     - ``make test-frontend``: no case misses that is not listed (``make test``). ``make sweep-acq SWEEP=300``: 30 misses pass and none is lost.
   * - R56
     - An early margin of R/16 alone restarts stores that were clean: the default 4K link, ``acq_set_ci_load`` and the 8K channels of both ``acq_worst_*`` tests, whose first 8 symbols then missed their MER limit.
     - Moderate
     - Early windows restart the store only beyond the larger of the backoff and R/16 (each at least one sample), so every store that was kept before is still kept, and windows inside the last sixteenth of the roll-off taper are kept as well.
     - ``loop_align_4k_inside``, ``loop_align_4k_early_kept``, ``loop_align_8k_late_beyond`` (``make test-loop``), the ``+moves=1`` run of ``make test-chest``, ``acq_set_ci_load``
     - pass (``make test``)
   * - R57
     - A return to SEARCH (loss of lock, ``ENABLE`` = 0 or a commit that changes the prefix) while a symbol whose pass 2 started in TRACK is in its set-up. The map's pattern-phase unit dropped its work and its result, so the symbol was output whole with its scattered pilots typed as data cells (4K, 192 prefix, spacing and period 4, commit of a 256 prefix, about one seed in twelve).
     - Serious
     - The work under way runs to its end and its result holds until the next pass starts. The start is judged from the cycle before the pass-2 start, the same cycle from which the reorder decides that a symbol is output. SEARCH still forgets the anchor for later symbols.
     - ``test-control`` (SEARCH in pass 2, 23 cases over the three ways out of TRACK), ``search_return_switch``, ``search_return_switch_relock``, ``search_return_disable``, ``search_return_fade``, and the long sweeps ``search_return_*_sweep``
     - pass (``make test``; the sweeps ``make dv-long``). Before the fix 20 of the 23 unit cases failed, and the top-level switch and disable cases failed on subcarrier 150 of the symbol two before the commit (type 0 against 3).
   * - R58
     - A candidate list that names the true prefix twice (``CAND_PREFIX0`` = ``CAND_PREFIX1`` = 256 or 512, ``CAND_COUNT`` 2). The prefix snap took the repeat of the best candidate as the second nearest, so its margin test failed for every spacing and the channel stayed in SEARCH.
     - Serious
     - A candidate equal to the best one is never the second, and a zero entry takes no part in the snap or in the refine's prefix check. The walk still runs to ``CAND_COUNT``.
     - ``make test-frontend`` (five ``acq_cand_*`` cases with repeats, zeros and descending order), ``cand_repeat_256``, ``cand_repeat_512``
     - pass (``make test``). Before the fix every one of them found nothing.
   * - R59
     - A schedule with 10 to 12 halving stages (``SCALE`` 0x1AFE, 0x1BFE or the reset value 0x1FFF), or an input 12 dB weaker than the design assumes. The pass-1 fit weighted each continuous pilot by \|H\|² shifted right by 18 bits, zero below 512 LSB, so no fit was ok, nothing tracked, and the output MER was -3 to -7 dB.
     - Serious
     - The fit walks the list twice. The first walk reads the store only and sets a per-symbol shift that puts the largest \|H\|² of the symbol's pilots in [2^14, 2^15), and the product of bin and estimate is halved instead of cut by 16.
     - ``make test-tracking`` (symbols at 1/8 to 1/128 of the level), ``halving_10_stages``, ``halving_11_stages``, ``halving_12_stages``
     - pass (``make test``), at 42.98, 40.74 and 37.33 dB against limits of 42.30, 40.18 and 36.94 dB from the FFT's error bound. Before the fix the first output symbol read 3.5 to 3.8 dB.
   * - R60
     - The same weak bins in the pilot lock, found by a search for other fixed shifts after R59. Its bin energy was \|Y\|² shifted right by 12, zero below 64 LSB, so at 12 halving stages with the input 24 dB below full scale every trial summed to almost nothing and the channel corrected its integer offset four times and lost lock.
     - Serious
     - The energy is \|Y\|² shifted by a per-symbol amount, at most 12, that brings the largest energy of the previous symbol's open bins below 2^16. In FILL and TRACK the shift falls by one a symbol at most. Every decision compares energies within one symbol, so ``LOCK_THRESHOLD`` keeps its meaning.
     - ``make test-lock`` (``lock_level_16``, ``_4`` and ``_2``), ``halving_12_stages_weak``
     - pass (``make test``). Before the fix the three unit cases saw every energy at 0, and ``halving_12_stages_weak`` checked none of 20 symbols after 44 symbol periods.
   * - R61
     - Pilots of windows sampled at a rate that the loop has since corrected stay in the time and noise averages: after a 20 ppm clock step in TRACK (8K MER 2.2 dB short one pattern period after the recovery count), and with ``GEAR_COUNT`` 4, when the tracking gear ended the restart before the pulled-in step reached the windows (mean reliability 1.0 to 1.8 dB low for 80 symbols).
     - Serious
     - The loop raises a restart at the first window after any landing that moves the resampler step by 0.48 ppm (4K) or 0.24 ppm (8K) or more, and the estimator's restart is live in every gear and state. Only passes at or after the restart symbol restart entries, and a restart is retired once passes lie beyond the age limit.
     - ``loop_rate_restart_8k``, ``loop_rate_restart_4k`` (``make test-loop``), the ``+retire=1`` run of ``make test-chest``, ``gear_before_pull_4k_up``, ``gear_before_pull_4k_down``, ``rate_step_4k_up``, ``rate_step_4k_down``, ``rate_step_8k_up``, ``rate_step_8k_down``
     - The unit cases and both ``gear_before_pull`` tests pass, as does ``rate_step_4k_down``. After a clock step in the tracking gear the restart alone left ``rate_step_8k_up`` and ``rate_step_8k_down`` 0.60 and 0.52 dB short (2.26 and 2.20 dB before) and ``rate_step_4k_up`` 1.01 dB short, which R66 and R67 mend.
   * - R62
     - Every PLC beat, and every data cell on a residue that no scattered pilot visits, carried reliability 0, because the equalizer took the noise only from the average at the cell's own subcarrier.
     - Moderate
     - A cell without a noise average of its own takes a running mean of the averages of the open subcarriers before it, 1/32 per subcarrier, carried from symbol to symbol and cleared by a reset.
     - ``make test-eq``, ``plc_reliability_45db``, ``plc_reliability_35db``, ``unvisited_reliability_45db``
     - pass (``make test``; the 35 dB case ``make dv-long``), with R65 for the cells that had no channel estimate either.
   * - R63
     - A global reset of one cycle. The channel datapath cleared one cycle after the units on the global reset, so in the first cycle after it the datapath could read the tables during the map's sweep (``a_no_datapath_in_sweep``, about one power-up state in eight) and hand stale events to the cleared counters.
     - Moderate
     - The datapath reset is the registered channel reset ANDed with ``i_rst_n``, so the global reset clears the datapath in its own cycles. The sample input still follows the registered reset.
     - ``test-control`` (one-cycle reset), ``reset_one_cycle_idle``, ``reset_one_cycle_access``, ``reset_one_cycle_bring_up``, ``reset_one_cycle_traffic``
     - pass (``make test``). Before the fix 25 of 64 power-up states fired the assertion.
   * - R64
     - A read of the word that a register-file macro writes in the same cycle is undefined, but the guard ``a_no_collision`` was elaborated only with ``JDB_ASAP7_MACROS``, which no simulation defined, and the macro models returned the old word. The pilot lock's residue sums collide on one address with a pattern spacing of 1 or 2.
     - Moderate
     - The guard is live for every array that maps to a macro, the models return a random word on a collision, and the wrapper's ``i_drop`` input exempts exactly the reads whose data the pilot lock's bypass replaces (``a_drop_bypassed`` checks that it does). Top-level builds with the macros.
     - ``make test-common`` (RAM cases with collisions), ``e2e_4k_sp2`` on the flop and macro builds, ``make dv-macro``
     - pass (``make test``). ``make dv-macro`` ran the CI set on both macro builds once, and the only collisions were the exempt reads of ``e2e_4k_sp2``.
   * - R65
     - The inner six cells of an 8-cell PLC, and a data cell on a residue that no scattered pilot visits when it is the outermost subcarrier beside an exclusion, had no channel estimate: the valid taps of their smoothing sets sum below 0.25, so they were output with I, Q and reliability 0 (found while mending R62).
     - Serious
     - A hole whose set keeps less than 0.25 of its weight is filled by linear interpolation between the nearest valid entries within 8 bins on each side inside its segment, or takes the one valid side. Filled estimates are flagged and kept from the path search. Every other estimate is unchanged bit for bit.
     - ``make test-chest`` (PLC holes of 8 and 16 bins, unvisited bins beside exclusions), ``plc_reliability_45db``, ``plc_reliability_35db``, ``unvisited_reliability_45db``
     - pass (``make test``). In ``e2e_4k_cp192`` exactly the 720 beats of PLC cells 2025 to 2030 changed, all from 0. The fill is a linear interpolation, so it leaves a bias (known issues).
   * - R66
     - After a 20 ppm clock step in the tracking gear, the catch-up and its remainder each took the step from one drift, measured on windows that still run at the old step, and the step's own inter-carrier interference moves one drift by up to about 1 ppm. ``rate_step_4k_up`` moved the step by 21.0 ppm for the 20 ppm step (MER 43.22 dB against the ideal receiver's 44.22 dB), and the late case of ``clock_step_8k_run`` by 19.3 ppm (0.0216 sample rms after the step).
     - Serious
     - With a lead of two or more, the fit after the remainder, whose windows also precede the catch-up's landing, moves the step to the mean of the remainder's drift and its own. The first fit whose window follows the mean's landing then trims the step by its own drift, less N/2(N + L) of the mean's change, by at most 7/8 of the rate-restart limit so that it keeps the estimator store, with D quiet fits after it. A fit in the mean's place whose drift spans more than one symbol, or whose window follows the catch-up's landing, is quiet instead, and so is a remainder whose drift spans more than one symbol.
     - ``loop_catch_8k_part``, ``_8k_whole``, ``_4k_part``, ``_4k_whole``, ``_8k_cut`` and ``_8k_cut_remainder`` (``make test-loop``, on a build with the receiver's leads), ``rate_step_4k_up``, ``rate_step_4k_down``, the eight ``rate_step`` tests with the step early and late in a symbol, ``clock_step_8k_run``
     - pass: ``rate_step_4k_up`` 44.05 against 44.22 dB, and the eight early and late cases, of which ``rate_step_8k_down_late`` has the least margin (43.80 against 44.27 dB). ``clock_step_8k_run`` meets its stretch timing (0.0039 sample rms after its first step). The fits of windows at the old step still read the drift up to 0.015 sample off at 8K, which the trim takes only up to its limit (known issues).
   * - R67
     - After a 20 ppm clock step in the tracking gear at 8K, the rate restart at the first window after the catch-up's landings threw away a store whose entries came from windows at the right rate, so one pattern period after the recovery count each entry held one or two scattered pilots (``rate_step_8k_up`` 43.59 dB against 44.19 dB, ``rate_step_8k_down`` 43.74 against 44.26 dB).
     - Serious
     - The loop reports a catch-up in the tracking gear (``o_skip_valid``, ``o_skip_symbol``) until the window end after its last landing. Pass 2 from the catch-up's fit symbol up to the restart symbol after that landing updates no store entry, and that restart symbol restarts only the entries that the symbol before the fit wrote last, whose window the step may have reached. Every other restart is unchanged.
     - the ``+skip=1`` run of ``make test-chest``, ``rate_step_8k_up``, ``rate_step_8k_down``, ``rate_step_4k_up``, ``rate_step_4k_down``, ``gear_before_pull_4k_up``, ``gear_before_pull_4k_down``
     - pass: ``rate_step_8k_up`` 43.73 against 44.19 dB, ``rate_step_8k_down`` 43.96 against 44.26 dB on the tree with R66.
