Acquisition, window and FFT input
=================================

Each channel finds its symbols with a prefix autocorrelation (``jdb_acq``), cuts FFT windows at a fixed schedule (``jdb_window``) and buffers them (``jdb_fft_inbuf``) until the shared scheduler (``jdb_fft_sched``) feeds them to the FFT. All four work on the derotator output, and all positions are sample counts: the number of derotator output samples since the channel reset, 24 bits wide and wrapping. The first sample after a channel reset has count 0. The acquisition and the window keep their own counters of the same stream, so their counts agree.

Correlator
----------

While the channel is in search, every sample is rounded to 12-bit I and Q (divided by 16, rounded, clipped to ±2,047) and written to two cascaded delay lines of 4,096 samples. Each line is a single-port RAM of 2,048 words holding two samples, read once and rewritten once per pair, so one pair can complete every second cycle. For every sample we form

* ``p4[n] = x[n] conj(x[n-4096])`` and ``p8[n] = x[n] conj(x[n-8192])``, rounded to 16 bits (product divided by 2^8),
* ``e[n] = |x[n]|^2``, rounded the same way,
* ``q[n] = |x[n-N]|^2`` for the lag N that the search has chosen (``lag_r``), rounded the same way and zero until that lag's line holds real samples,

and sum each over a moving window of the last W samples. The term leaving the window is read back from a product delay line (512 words of two samples, 192 bits). The sums ``P4``, ``P8``, ``R`` and ``Q`` are 26 bits wide. W is even and lies between 32 and 1,024.

Until a lag's delay line holds real samples, that lag's products are zero. Two flags travel with every sample of each lag. The window is *live* once W samples have entered it since the last restart and the lag's line holds real samples for the current one. It is *full* once the line held real samples for all W of them. For lag 4,096 a window becomes live after 4,096 samples of search and full after 4,096 + W, and for lag 8,192 after 8,192 and 8,192 + W. Outside search the correlator is idle and its delay lines refill on the next entry.

The acquisition is split over six modules:

.. list-table:: Acquisition modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``jdb_acq``
     - sample count, search states, refine window and boundary lead, result register
   * - ``jdb_acq_corr``
     - delay lines, products and moving sums
   * - ``jdb_acq_metric``
     - scaling, squares, threshold compare and the three refine scores
   * - ``jdb_acq_run``
     - blind timing and prefix snap of one lag (one instance per lag)
   * - ``jdb_acq_refine``
     - refine segments, peak evaluation with the suffix check, the prefix check after a blind hit, and the sums over consistent peaks
   * - ``jdb_acq_report``
     - angle CORDIC, reciprocal of R and the metric

Metric and threshold
--------------------

A sample qualifies for a lag when that lag's window is live and

   |P| / R  >=  acq_threshold / 2^16.

The comparison is made without a divide, on sums scaled down by the window length. The correlator passes each sample's sums with their scale s = ceil(log2 W) (7 for the blind window of 128, 10 for 1,024), and we take ``P' = P >> s`` and ``R' = R >> s`` (16 bits each). The sample qualifies when ``|P'|^2 >= floor(acq_threshold R' / 2^16)^2``. Because the scale follows W, the scaled sums are close to the mean product and keep the same resolution for every window. At an input level near -15 dBFS RMS, R' is about 550. The scale travels with the sums through the pipeline, so samples that were summed before a restart are still scaled for their own window.

The reported metric is |P|/R in units of 2^-16, saturated at 65,535, where P and R are summed over the confirmed peaks (see below). It comes from the vectoring CORDIC's magnitude of the summed P, shifted down to 18 bits, and the reciprocal of the summed R.

Blind search
------------

With ``blind`` set, the window is 128 samples and both lags are watched at once. Each lag looks for runs of qualifying samples. A run starts once 64 samples in a row qualify after a live but non-qualifying sample. It ends after 16 non-qualifying samples in a row and is timed as if it had ended at the first of them, because under a long taper the metric can dip for a few samples in the middle of a peak. Over 128 samples plain data clears a threshold of 0.25 now and then, but only for a few samples at a time, while a prefix holds the metric up for 160 samples or more even when the roll-off equals the prefix.

A run is timed by its middle, the mean of its first and last sample counts. With a long roll-off the metric rises and falls slowly, and either edge alone jitters by up to 35 samples. The middle jitters by about 20 samples. When a firm run ends, the lag starts no new run for N/2 samples (2,048 or 4,096), so the ragged tail of one peak counts once. A run is firm when one of its samples reached |P|/R of 0.61 (`Search time`_). A weaker run loads no hold, because a stretch that qualifies shortly before a prefix would otherwise hide that prefix's own run. Before the first run, every qualifying sample outside a run restarts the hold, so the tail of a peak cut by the fill cannot start a run either.

A run can be armed as soon as the window is live, before it is full. The zero products then stand in for the uncorrelated data that would be there otherwise. This matters when a prefix starts just after the entry into search. Its copy arrives exactly when the lag line fills, and with a full window as the condition that peak could not be timed, which cost a whole symbol. If the entry falls inside a prefix instead, the first run is cut at its start and its middle comes late. We therefore drop a run armed inside the fill when it is shorter than the next run of the lag by more than 40 samples plus a sixteenth of that run's length. Such a run loads the hold even when it is not firm, so that it is compared with the next peak and not with a fragment of its own. The zero products make such a run start a little late in any case, which is why the margin is this wide.

The spacing between the middles of two successive runs of a lag, less the lag, is compared with each of the first ``cand_count`` entries of ``cand_prefix`` (one per cycle). The nearest candidate C is taken if it lies within 32 + C/16 samples and the second nearest is at least 16 samples further away. The list can be in any order, and a zero entry is skipped. A repeat of C is not a second candidate, so a list that names the true prefix twice acquires as one that names it once. The first rule widens the tolerance for the long prefixes, whose tapers time a run less exactly (64 samples at 512, 96 at 1,024). The second rule refuses a spacing that falls about halfway between two candidates, as between 192 and 256, because one of the runs was then timed badly. If the spacing misses and the lag has seen three runs, the spacing to the run before the last is tried the same way, so a single false run between two true ones costs no symbol. The first lag to snap sets the mode and prefix. Lag 4,096 wins if both snap in the same cycle.

With ``blind`` clear, the search skips this step and takes the mode and prefix from the bank configuration that the next symbol will use.

Boundary placement
------------------

The correlator then restarts with the refine window

   W = (L - rolloff) + rolloff / 4, clamped to 48 at least and 1,024 at most, and rounded down to even.

The window covers the clean prefix and overhangs it by a quarter of the roll-off (the overhang W - (L - rolloff), more where the clamp applies). Over a segment of samples we take the running maxima of three scores:

* the newest-sample score ``|P'|^2 - R'^2``,
* the coherence score ``|P'|^2 - R' Q'``, with ``Q' = Q >> s``,
* the boundary score ``|P'|^2 - max(R', Q')^2``.

Only samples that qualify and reach |P|/R >= 0.71 (``|P'|^2 >= R'^2 / 2``) take part. The scores of plain data are close to zero wherever R' is small, as in the dip of a tapered prefix, so a lower bar lets such a sample beat a true peak.

Without a suffix the correlation stops at the end of the symbol, so all three scores fall sharply once the window passes the symbol's last sample, and they peak there. The rising side is soft, because the window then reaches into the taper at the start of the prefix. At 17 dB the noise in R' Q' pulls the coherence peak early into that taper, where Q' dips, and with echoes the newest-sample peak scatters early. Neither is pulled late, so we take the later of the two.

The transmitter extends every symbol by a cyclic suffix, the first roll-off samples of its body tapered down, and adds it to the next symbol's tapered prefix. Past the end of a symbol the newest samples therefore still correlate with the samples N earlier, while their energy dips to half where the two tapers cross. P then exceeds R, and the newest-sample score keeps rising for about half the roll-off past the symbol end. The correlation now rises and falls over a taper of the roll-off on both sides of the clean prefix, and the energies R and Q mirror each other about it (Q dips over the taper of the prefix, R over the suffix). The coherence and boundary scores are symmetric in the same way, so they peak when the window is centred on the clean prefix, half the overhang after the symbol end. Echoes pull them later still, because the correlation now fades slowly at the end of the symbol, while the echoes' share of it is still building at the start.

A segment is taken to carry a suffix when the roll-off is 8 samples or more, and its newest-sample peak comes at least rolloff/8 samples after the boundary-score peak and at least rolloff/16 after the coherence peak. Without a suffix the newest-sample peak comes at most a few samples after the others. The second test keeps a boundary-score peak that noise has pulled early from passing for a suffix.

.. list-table:: Peak taken for each segment
   :header-rows: 1

   * - Suffix
     - Roll-off
     - Peak
   * - no
     - any
     - the later of the newest-sample and coherence peaks, reported less the lead
   * - yes
     - up to L - rolloff
     - the coherence peak, reported less the suffix lead
   * - yes
     - above L - rolloff
     - the boundary-score peak, reported less the suffix lead

Up to a roll-off of half the prefix the window is long against the tapers, and the boundary score is nearly flat at its top, so its peak wanders by tens of samples with echoes at 35 dB. The coherence peak is steadier there, but echoes pull it later, typically by a fifth to a third of the roll-off. Above half the prefix the boundary-score peak is the steadier of the two.

A late boundary would put the window into the next symbol, and an early one only moves it deeper into the prefix. Echoes inside the prefix carry the correlation a few samples past the end of the symbol, so the peak can come late. A long taper also scatters the peak by a few samples either way. Without a suffix the boundary is therefore reported early by a lead of 1 sample (``BOUNDARY_LEAD``) plus a sixteenth of the clean prefix L - rolloff plus 1/256 of the roll-off, rounded down. For example, the 192 prefix gets a lead of 9 samples with a roll-off of 64 and 1 sample with a roll-off of 192, and the 768 prefix with a roll-off of 768 gets 4.

Over a suffix the lead becomes the suffix lead, which is half the overhang plus 3 samples (``BOUNDARY_LEAD`` plus ``SUFFIX_MARGIN``), a sixteenth of the clean prefix and a share of the roll-off against the pull of the echoes. The share is an eighth of the roll-off for the coherence peak, and a sixteenth of the shorter of the roll-off and the clean prefix for the boundary-score peak. The refine pass moves the peak back by the difference of the two leads, so the consistency check and the estimate see the corrected peak. For the 1,024 prefix with a roll-off of 128 the window is 928 samples, the lead 57 and the suffix lead 16 + 3 + 56 + 16 = 91, so the coherence peak moves back by 34 samples. For the 192 prefix with a roll-off of 192 the window is 48 samples, the lead 1 and the suffix lead 24 + 3 = 27, so the boundary-score peak moves back by 26.

The first segment starts at the first full-window sample and is N + L samples long. Each later segment runs from 64 samples plus an eighth of the roll-off before the expected next peak to 32 samples after it. A segment that ran on from the last peak would include that peak's falling edge, and with noise the edge can outscore the next peak. When the newest-sample score is still at its maximum over the last 8 samples of a later segment, the segment is stretched once, by five eighths of the roll-off, so that the newest-sample peak over a suffix lies inside it. A stretched segment ends as soon as its peaks so far pass the suffix test, usually well before the end of the stretch. Without that early end, a search that ends just under five symbols with a long roll-off can run over.

If no sample of a segment takes part, the segment fails and the search restarts from the beginning (after a blind hit, a later segment is first widened, see below). The expected position of the next peak is the current estimate plus N + L. A peak is consistent when it lies between 32 samples plus an eighth of the roll-off early and 32 samples late. It then moves the estimate halfway towards itself, so the estimate is the mean of the first two peaks and a running average after that. The peak jitters by up to about 30 samples at 17 dB with a short roll-off, almost all early, and under a long taper the early side is wider still. The search is accepted once ``acq_confirm`` consecutive peaks are consistent (the first peak counts as one, and 0 is taken as 1). After a blind hit the two runs already show one symbol period, so they count as one of the confirmations and the refine pass needs ``acq_confirm - 1`` peaks (at least one).

Prefix check after a blind hit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The blind pass times its runs to about 20 samples, and the candidates 192 and 256 are only 64 apart, so now and then two runs timed off in the same direction snap to the neighbouring candidate. Every refine peak then misses its expected place by a whole candidate step. The peaks still qualify, so the segment never fails, and they are never consistent, so the search never ends either. The spacing of two refine peaks is far more exact than that of two runs, and the refine pass uses it to check the blind prefix.

The first refine peak that is not consistent after a blind hit has its spacing to the estimate, less N, compared with each nonzero candidate in turn, one per cycle. If the nearest candidate C lies within 16 + C/32 samples and differs from the blind prefix, it replaces the blind prefix, the correlator restarts with the window of C, and the peak counts as consistent. The check is made once per refine pass. A peak that snaps to no other candidate is handled as before.

The snap is refused when the suffix test of the peak went the other way from that of the peak before. At 17 dB the suffix test sometimes fails on one segment, and the newest-sample peak taken instead lies up to half a roll-off late. In a directed 4K case with the 192 prefix, a roll-off of 64 and the suffix, such a peak came 44 samples late, its spacing of 236 snapped to 256, and the search reported the 256 prefix. The traced cases below keep the same suffix decision on both peaks.

The peaks so far were found with the window and suffix lead of the blind prefix, so the estimate is moved to the new prefix once its registers have settled (7 cycles). Without a suffix nothing moves, because the peak sits at the symbol end for any window. Over a suffix the peak lies half the overhang past the symbol end, so the estimate moves by the change of the suffix shift less half the change of the window. When the old window is shorter than the new clean prefix, it fits inside the clean prefix at several places with the same score, and we move the estimate to the earliest of them (half the difference further), because a late boundary costs more than an early one.

A blind prefix that is too short can also put the next refine segment wholly before the next peak, so that no sample takes part. After a blind hit, such a segment is widened once, to N + 1,024 + 32 samples after the estimate, where the peak of the longest prefix still lies inside. Its peak is then snapped as above, and without a suitable candidate the segment is evaluated as before.

Each of the five sweep cases below found nothing in seven symbols before this check. We traced each with a copy of the unit testbench that prints the run and refine events:

.. list-table:: Empty searches of the sweep and the prefix check
   :header-rows: 1

   * - Case
     - Blind pass
     - Refine pass before the check
     - With the check
   * - ``acq_seed_2720``, 8K, 256 prefix, roll-off 256
     - runs of 225 and 155 samples, spacing 207 snapped to 192 (15 off, 49 from 256)
     - every peak 63 to 67 samples late
     - snapped to 256 at the second peak, found after 4.73 symbols, boundary 3 early
   * - ``acq_sfx_seed_1333``, 4K, 256 prefix, roll-off 185, suffix
     - first run cut by the fill, 54 samples shorter than the second (2 under the cut rule), spacing 208 snapped to 192
     - peaks 39 to 76 samples late
     - snapped to 256, estimate moved 19 samples later, found after 3.98 symbols, boundary 4 early
   * - ``acq_sfx_seed_1554``, 4K, 1,024 prefix, roll-off 968, suffix
     - second run a 76-sample fragment of a peak that dipped for 16 samples under the long taper, spacing 278 snapped to 256
     - second segment 768 samples early with no sample taking part, so the search restarted and the new blind hit came after 5.2 symbols
     - widened segment, spacing 1,004 snapped to 1,024, found after 3.09 symbols, boundary 11 early
   * - ``acq_sfx_seed_1694``, 8K, 256 prefix, roll-off 251, suffix
     - runs of 327 and 292 samples, spacing 211 snapped to 192
     - every peak 59 to 71 samples late
     - snapped to 256, found after 4.93 symbols, boundary 1 early
   * - ``acq_sfx_seed_1717``, 8K, 192 prefix, roll-off 192, suffix
     - runs of 206 and 235 samples, spacing 236 snapped to 256
     - every peak 61 to 66 samples early
     - snapped to 192, estimate moved 28 samples earlier, found after 4.74 symbols, boundary 1 early

The same check also corrects ``acq_sfx_seed_3198`` (8K, 256 prefix, roll-off 256, suffix), which reported the 192 prefix after 6.38 symbols and now finds the 256 prefix after 4.39 symbols. No other case of ``make test-frontend`` changes.

Sums and result
~~~~~~~~~~~~~~~

P and R are summed over the consistent peaks of the accepted run, up to 15 of them, and the angle and metric are taken from the sums. With the roll-off equal to the prefix, the angle of a single 48-sample peak at 17 dB has an RMS error of about 250 of 2^16, and two peaks bring that below 200. The CORDIC takes the summed P shifted right by s - 2 + ceil(log2 of the number of peaks), which fits 18 bits. On acceptance, ``o_found`` pulses with:

.. list-table:: Acquisition result
   :header-rows: 1

   * - Field
     - Value
   * - ``mode``, ``prefix``
     - found, or programmed with blind search off
   * - ``boundary``
     - count of the estimated peak sample plus one, the first sample of the next symbol's prefix, less the lead
   * - ``cfo_angle``
     - angle of the summed P, a full turn being 2^16, so the fractional carrier offset is ``cfo_angle / 2^16`` subcarriers
   * - ``metric``
     - |P|/R of the sums, in units of 2^-16

``o_mismatch`` pulses with ``o_found`` when the mode or prefix differs from the bank configuration that the next symbol will use. The channel then stays in search and the acquisition searches again.

Search time
-----------

The search needs the lag line to fill (N samples), two runs, the refine window and the refine segments. The refine pass cannot use the peak of the second run, because its window fills after that peak has passed, so its first peak comes one symbol later. With ``acq_confirm`` = 1 that is about 3 to 4.1 symbols for every mode and prefix, and each further refine peak adds one symbol.

At the reset values (threshold 0.25, three confirmations) the refine pass needs two peaks. A prefix that starts right at the entry into search is timed by its first peak, because that run is armed while the window is still filling, and the search ends about 4.0 symbols after the entry. The worst start is one where the first copy begins a little before the lag line fills, so its run is dropped and the next two peaks give the runs. The search then ends just under five symbols after the entry (4.98 in the directed cases). A badly timed run costs one more symbol, which is what most of the sweep misses below are.

Most searches that take more than five symbols lose that time in the blind pass, before the refine pass starts, and their refine passes need no more than the two peaks. In the plain sweep cases we traced, a spacing fell about halfway between 192 and 256 and was refused by the margin rule (seeds 1,392, 1,866, 2,062, 2,222 and 2,234).

The metric cannot tell when to stop either. The |P|/R of a single refine peak read 0.86 to 1.00 with a neighbouring prefix in the six traced cases of the prefix check, and 0.95 to 1.00 with the right prefix in the twelve slow cases above, and seed 3,198 reported the wrong prefix with a metric of 60,466 of 2^16.

At the top level two more losses show, both in 8K. We traced them with a copy of the RTL that prints every run, snap, segment peak and check, built as the top-level model. In ``acq_set_far_8k_cluster`` (1,024 prefix, roll-off 256, echoes at 671, 691 and 711 samples) the search took 9.60 symbols:

* Lag 4,096 gave a run of 566 samples and one of 88, whose spacing snapped to 768 (73 off, against 80). The refine pass for 4K found no sample over 0.71 in its first segment and failed, and the blind pass started over after 1.66 symbols. In 8K the scattered pilots repeat every N/8 samples up to a phase, so lag 4,096 sees |P|/R of about 0.3 over much of every symbol, and at the threshold of 0.25 that breaks into runs of 80 to 960 samples. Two of the ten slow seeds below (``acq_set_slow_sfx_seed_1848`` and ``acq_set_slow_sfx_seed_1169``) lost a symbol to such a false 4K hit as well.
* The refine pass then took six peaks. The echoes leave the newest-sample peak 28 to 79 samples after the boundary-score peak, about the suffix test's bar of 32, so the test went either way from segment to segment and the taken peak jumped by the suffix shift of 65 samples. The deviations from the estimate were -81, +74, -75, +115 and -27. Taken in one form, the first two peaks already agreed within 12 samples.

Two rules end the search as soon as these are decided. In the blind pass, a spacing is snapped only when one of its two runs reached |P|/R of 0.61 (``|P'|^2 >= 3/8 R'^2``, a firm flag that ``jdb_acq_metric`` gives for each lag). A double-precision model of an 8K stream with the pilot comb of the link tables, 40 symbols with and without the echo cluster, puts the peak of every lag-4,096 run between 0.26 and 0.56, while prefix runs peak near 1. The lowest true run is a roll-off equal to the 192 prefix at 17 dB, where the 128-sample window over the taper reaches 0.71 without noise. One firm run is enough. Requiring both lost ``acq_sfx_seed_1554`` (6.09 symbols instead of 3.09), whose second run is a 76-sample fragment of a peak that dipped under a taper of 968 samples. Its pair with the first run snaps to 256, and the prefix check corrects that at the second refine peak.

The second rule is in the refine pass. When the suffix decision of a peak differs from that of the peak before, both are compared in their suffix form, which is the earlier one. A peak without a suffix is moved to its suffix form (the coherence or boundary-score peak less the suffix shift). After a peak without a suffix, a peak with one is compared against the estimate moved back by the earlier peak's gap between its two forms. If that comparison is consistent, the peak counts and is taken in the suffix form. Otherwise it is handled as before, so the prefix check still sees the peak's own decision, and a peak that the prefix check has moved is never compared this way. The suffix form was chosen over the form of the peak before by replaying the traced peaks of ``make test-frontend`` with each rule. The form of the peak before would have turned 15 misses into passes and left 10 others 11 to 77 samples late, while the suffix form turned 25 misses into passes and lost none.

Both rules are checked by ``make test-frontend``. Its last 24 directed cases are 8K (the 1,024 prefix with a roll-off of 128 and the 256 prefix with a roll-off of 64, with the suffix, at 35 dB, 12 start phases each) whose bodies carry a component that repeats every N/8 samples at 36 % of the power, as the scattered pilots do (names ending in ``_comb``). Each reseeds the simulator's generator, so that its stimulus does not depend on the cases before it. All 24 pass, within 4.92 symbols. With the firm flag forced on in a scratch copy of ``jdb_acq_run``, three of them miss at 6.25 to 6.76 symbols, each a false 4K hit that costs 2.0 symbols.

In ``make test-frontend`` the 883 cases of before give the same lines, except 52 cases with the suffix. Of the 300 sweep cases with the suffix and the 110 replayed suffix seeds, 24 misses now pass and none is lost. They draw from their own generator, so this is the effect of the rules. Of the 34 directed cases with the suffix, 4 misses now pass, 21 pass with other figures and 3 that passed now miss (two roll-offs equal to the 192 prefix, 13 and 15 samples early against 10, and the 8K 1,024 prefix at 5.01 symbols). These draw from the simulator's generator after the sweep. The seventh of them (``acq_4k_l192_r64_s0_c3_sfx``) now ends a symbol sooner, so every later one sees other data. A copy of the testbench that reseeds the generator before each of the 34 cases, run on the design before and after, gives the same lines for 30 of them, and the other 4 change from missing to passing. ``make sweep-acq SWEEP=300`` (seeds 1,001 to 1,300) changes 36 lines: 30 misses pass and 6 directed suffix cases pass with other figures. The search times of both runs still range from 2.00 to 6.81 symbols, the longest a plain case that neither rule touches.

The top-level tests were run before the change and on commit 11d9be3. The traced times are exact, from the copy of the RTL with the trace, and the others are read from the channel's ``STATE`` every 2,048 cycles. The two 8K seeds that lost a symbol to a false 4K hit gain about a symbol, and ``acq_set_far_8k_cluster`` gains five. The others do not change, because their searches lost no time to either cause. The first output of the cluster case now comes within the limit of 24, though the MER of its first 8 output symbols is still 0.6 dB short. In ``acq_worst_4k_p1_8k_m1`` the 8K channel's boundary comes 3.0 symbols sooner (``ACQ_BOUNDARY`` 41,956 against 69,613) and its first output moves from 24.12 to 21.23 symbols. The MER of its first 8 output symbols is now 33.65 dB against the ideal receiver's 34.26 dB, where it was 33.78 against 34.28 before, so that test now also misses its ``ch1_first_mer`` check.

.. list-table:: Search time and first output at the top level, in symbols (``make dv-long``)
   :header-rows: 1

   * - Test
     - Search before, traced (STATE)
     - Search after (STATE)
     - First output before
     - First output after
   * - ``acq_set_far_8k_cluster``
     - 9.60 (9.7)
     - 4.7
     - 26.18
     - 21.07
   * - ``acq_set_slow_sfx_seed_1848``
     - 5.80 (5.9)
     - 4.9
     - 21.29
     - 20.40
   * - ``acq_set_slow_sfx_seed_1169``
     - 5.45 (5.5)
     - 4.6
     - 21.07
     - 21.07
   * - ``acq_set_slow_seed_2302``
     - 4.81 (4.8)
     - 4.8
     - 21.91
     - 21.91
   * - ``acq_set_slow_seed_1537``
     - 4.69 (4.8)
     - 4.8
     - 21.29
     - 21.29
   * - ``acq_set_slow_sfx_seed_3554``
     - 4.66 (4.7)
     - 4.7
     - 21.68
     - 21.68
   * - ``acq_set_slow_sfx_seed_2041``
     - 4.63 (4.7)
     - 4.7
     - 21.80
     - 21.80
   * - ``acq_set_slow_seed_445``
     - 4.62 (4.8)
     - 4.8
     - 20.32
     - 20.32
   * - ``acq_set_slow_sfx_seed_3516``
     - 4.57 (4.6)
     - 4.6
     - 21.07
     - 21.07
   * - ``acq_set_slow_sfx_seed_3198``
     - 4.39 (4.5)
     - 4.5
     - 20.08
     - 20.08
   * - ``acq_set_slow_sfx_seed_1693``
     - 4.38 (4.4)
     - 4.4
     - 20.96
     - 20.96

We studied ending the search at the first refine peak instead of the second when the blind spacing was decisive, that is within X samples of its candidate and at least 16 samples nearer to it than to any other. A copy of the unit testbench recorded the first refine peak of seeds 1,001 to 2,000 of the sweep, with and without the suffix, and placed the boundary, angle and search time as an early end would have. The results against the design as it is:

.. list-table:: Early end at the first refine peak, seeds 1,001 to 2,000
   :header-rows: 1

   * - X (samples)
     - Early end taken, without and with suffix
     - Passing cases that would miss
     - Missing cases that would pass
   * - 4
     - 30 % and 26 %
     - 1 and 5
     - 1 and 7
   * - 8
     - 52 % and 47 %
     - 1 and 11
     - 1 and 9
   * - 12
     - 70 % and 65 %
     - 3 and 14
     - 2 and 12

No early end took a wrong prefix up to X = 12. The new misses are boundaries from a single peak, which is not averaged, mostly with a roll-off of over half the prefix and the suffix (for example seed 1,516, 768 prefix with the roll-off equal to it, 6 samples late). Because every X loses cases that pass today, the early end was not built. Taking an ambiguous blind spacing and leaving the choice to the prefix check was not built either. A segment reaches only 32 samples past its expected peak, so a peak a whole step late is seen only when the segment is stretched. Taking the longer candidate instead, a peak a step early from the 192 prefix lies only 8 samples outside the early tolerance when the roll-off equals the prefix (64 against 32 + 24), and jitter could let the wrong prefix pass as consistent.

Acquisition unit test
---------------------

``make test-frontend`` runs 96 directed cases, replays 43 sweep seeds that have missed at some point, and runs a seeded sweep. It then repeats 34 directed cases and the whole sweep with a cyclic suffix, and replays 110 suffix seeds that missed in ``make sweep-acq`` (below). After the 8K cases with the pilot comb it runs five cases at 35 dB whose candidate lists repeat the true prefix, repeat it around another entry, hold zero entries between repeats or run in descending order (names starting ``acq_cand_``). They must find the prefix as with the reset list. A case passes when the mode and prefix are right, ``o_mismatch`` is right, the search ends within five symbols of the channel reset, the boundary is at most 4 samples late and at most 2 samples plus a quarter of the clean prefix (L - rolloff) early (10 samples when the clean prefix is 32 samples or less), and the angle error is within ±400 of 2^16. A false detection counts as a miss. Every case prints its own ``PASS`` or ``FAIL`` line under its name.

The directed cases use Gaussian symbol bodies at 17 dB SNR with a raised-cosine taper over the roll-off, whose overlap with the previous symbol is independent data. Samples arrive about every second cycle with occasional back-to-back pairs. The first six cases use a threshold of 0.5 and one confirmation:

.. list-table:: First directed cases (``make test-frontend``)
   :header-rows: 1

   * - Mode, L, roll-off, offset
     - Search
     - Found after (symbols)
     - Boundary error
     - Angle error (of 2^16)
   * - 4K, 192, 0, +0.10
     - blind
     - 4.05
     - -13
     - 165
   * - 8K, 1,024, 128, -0.30
     - blind
     - 3.79
     - -61
     - 31
   * - 4K, 512, 64, +0.45
     - blind
     - 3.26
     - -30
     - -76
   * - 8K, 192, 192, -0.05
     - blind
     - 3.01
     - -2
     - -238
   * - 4K, 256, 0, +0.20
     - programmed
     - 2.00
     - -19
     - -65
   * - 8K, 768, 256, 0.00
     - blind
     - 3.30
     - -59
     - -161

The other 90 directed cases run at the reset values. They sweep the start phase over a whole symbol for 4K with the 192 prefix (roll-off 64, and roll-off equal to the prefix) and with the 1,024 prefix, and add 8K cases with the prefix starting at the channel reset. All 90 finish within 4.98 symbols.

The sweep draws each case from its seed alone: the FFT size, a prefix from the reset candidate list, a roll-off from zero up to the prefix (zero in one case of eight and equal to the prefix in one of four), a start phase over the whole symbol and a carrier offset within ±0.5 subcarrier. It adds three echoes at -12, -18 and -24 dB with random phases, delayed by 0.15, 0.45 and 0.9 of the clean prefix, and noise at 35 dB SNR, and it runs at the reset values. The sweep has its own random generator, so a seed gives the same case in any position. ``make test-frontend`` runs seeds 1 to 300, and ``make sweep-acq`` runs more (``SWEEP`` cases from ``SWEEP_SEED``, by default 3,000 from seed 1,001).

.. list-table:: Sweep results
   :header-rows: 1

   * - Target and design
     - Cases
     - Missed without suffix
     - Missed with suffix
     - Search time (symbols)
   * - ``make test-frontend`` (seeds 1 to 300), commits 5dce08b, 33c985f and 11304ba
     - 300 and 300
     - 1
     - 7
     - 3.94 to 6.06
   * - ``make sweep-acq`` (seeds 1,001 to 4,000), commit 5dce08b, before the prefix check
     - 3,000 and 3,000
     - 22
     - 110
     - 3.94 to 6.81
   * - ``make sweep-acq`` (seeds 1,001 to 4,000), commit 33c985f, with the prefix check
     - 3,000 and 3,000
     - 21
     - 105
     - 3.09 to 6.81
   * - ``make sweep-acq`` (seeds 1,001 to 4,000, as two runs of 1,500), commit 918c251, the final RTL
     - 3,000 and 3,000
     - 21
     - 105
     - 3.09 to 6.81
   * - ``make test-frontend`` (seeds 1 to 300), commit 0df03bf, a hold after firm runs only
     - 300 and 300
     - 1
     - 5
     - 3.94 to 5.93
   * - ``make sweep-acq`` (seeds 1,001 to 4,000), commit 0df03bf, a hold after firm runs only
     - 3,000 and 3,000
     - 12
     - 74
     - 3.09 to 6.67

With the prefix check, exactly six sweep cases change in ``make sweep-acq``, and all six pass where they missed: the five empty searches and seed 3,198 with the suffix. No other sweep case changes its result, its search time or its boundary. The later refusal on a changed suffix decision (commit 11304ba) was run through ``make sweep-acq SWEEP=300`` only (seeds 1,001 to 1,300), where all 600 sweep cases and all 153 replayed seeds give the same lines as at 33c985f. It can only refuse a snap, and all six snaps of the full sweep keep the suffix decision of the peak before, so the other sweep cases are not expected to change. ``make test-frontend`` gives the same lines at 33c985f and 11304ba. On the final RTL (918c251, after the reading for release added a reset to the cut marks of ``jdb_acq_run``), the sweep's binary ran seeds 1,001 to 2,500 and 2,501 to 4,000 side by side, which gives the same cases as one run because each case depends on its seed alone. No search came back empty. Since a run that never reached |P|/R of 0.61 loads no hold (0df03bf), 22 plain and suffix cases of ``make test-frontend`` and ``make sweep-acq`` each end sooner and none later, and no case changes its mode, prefix or boundary.

``make sweep-acq`` also runs the directed cases and the replayed seeds. The directed cases with the suffix come after the plain sweep and draw their data from the simulator's generator, so their stimulus changes whenever a sweep case before them runs for a different time. With the prefix check, 21 of the 34 changed: 14 still pass with other figures, 3 changed from missing to passing, 3 from passing to missing, and one still misses with other figures. Two of those misses reported the 256 prefix for a 192 prefix, which is what led to the refusal above. ``make test-frontend`` runs them before the sweep with the suffix, and there they do not change.

Every plain sweep seed that has missed with this or an earlier version of the design is replayed as a directed case (``acq_seed_N``, 43 seeds, of which 14 still miss), and so is every suffix seed that missed in ``make sweep-acq`` before the prefix check (``acq_sfx_seed_N``, 110 seeds, of which 74 still miss). Without a suffix, 13 of the 3,300 sweep cases miss (0.4 %):

* 10 searches take more than five symbols, at most 5.97. Most have a roll-off of over half the prefix or the 192 and 256 prefixes, where a run is sometimes timed 30 or more samples off and the search waits for a better pair of runs.
* 2 boundaries are late by 6 and 7 samples with the roll-off equal to the prefix.
* One angle error is 437 of 2^16, with the roll-off equal to the 192 prefix.

No boundary is early beyond its bound. The boundary errors of the sweep cases lie between -67 and +7 samples in 4K and between -70 and +6 in 8K, where the early side is mostly the lead.

Suffix results
~~~~~~~~~~~~~~

The top-level transmitter sends a tapered cyclic suffix. Each symbol is extended by the first roll-off samples of its body, tapered down by the falling half of the raised cosine, and the extension is added to the next symbol's tapered prefix. The prefix correlation therefore holds for one roll-off past the end of the symbol, which plain independent data in the taper does not show. The cases named ``..._sfx``, ``acq_sfx_sweep_N`` and ``acq_sfx_seed_N`` build their stimulus the same way: the overlap of each prefix is the previous body's first samples instead of independent data. The sweep with the suffix draws exactly the case of the plain sweep with the same seed, so the two can be compared seed by seed, and ``make sweep-acq`` runs it over its seeds as well.

``dv/unit/frontend/boundary_table.py`` groups the boundary errors of a ``make test-frontend`` log by roll-off (or by prefix or size). Over seeds 1 to 300 it gives the figures below. The previous design moved the newest-sample peak back by half the roll-off where a dip in the sample energy showed a suffix, with the window max(L - rolloff, rolloff / 4).

.. list-table:: Boundary error in samples by roll-off, sweep seeds 1 to 300 (``make test-frontend``)
   :header-rows: 1

   * - Roll-off
     - Cases
     - Without suffix: mean, range
     - With suffix, previous design: mean, range, late, early
     - With suffix: mean, range, late, early
   * - 0
     - 40
     - -35, -66 to -12
     - -35, -65 to -12, 0, 0
     - -35, -65 to -12, 0, 0
   * - below L/4
     - 48
     - -38, -63 to -9
     - -8, -57 to +40, 9, 0
     - -29, -59 to -2, 0, 0
   * - L/4 to L/2
     - 45
     - -18, -49 to -5
     - -20, -75 to +23, 7, 0
     - -23, -80 to +5, 1, 0
   * - L/2 to 3L/4
     - 46
     - -17, -33 to -5
     - -43, -98 to -5, 0, 3
     - -24, -55 to -3, 0, 0
   * - 3L/4 to L
     - 46
     - -6, -23 to +1
     - -16, -130 to +24, 7, 10
     - -10, -31 to +1, 0, 0
   * - L
     - 75
     - -2, -7 to +2
     - -3, -11 to +4, 0, 1
     - -3, -10 to +6, 1, 0

With the suffix, 5 of the 300 sweep cases of ``make test-frontend`` miss, and 74 of the 3,000 of ``make sweep-acq``. Over the 3,300 cases the boundary errors lie between -88 and +21 samples in 4K and between -94 and +20 in 8K, where the early side is mostly the lead. The 79 misses are these:

* 44 searches take more than five symbols, at most 6.67. About a quarter have the roll-off equal to the prefix, where, as without a suffix, the blind runs are sometimes timed badly. In the three others we traced (seeds 63, 103 and 299) echoes pulled one segment's coherence peak 30 samples or more away from the one before, once onto the newest-sample peak so that the suffix test failed. Either makes the peaks inconsistent and costs a symbol.
* 28 boundaries are late by 5 to 21 samples against the bound of 4. Twelve have the roll-off equal to the prefix (up to 10 samples late). The latest are roll-offs of 83 to 149 with the 512 to 1,024 prefixes. In the two we traced (seeds 3,470 and 3,737) echoes pulled the boundary-score peak to within an eighth of the roll-off of the newest-sample peak, so the suffix test failed and the newest-sample peak was taken.
* 9 are early beyond the bound, by 1 to 7 samples with roll-offs of 716 or more, where the bound is 10 to 15 samples.

Two of the misses are both slow and late. No search comes back empty, and no sweep case reports a wrong prefix.

Without a suffix no sweep case misses that passed with the previous design, and the 6 early boundaries are gone. Of the 34 directed cases with a suffix, 6 miss (16 with the previous design). Two of them passed before, both 8K at 17 dB (the 1,024 prefix with a roll-off of 128 and one confirmation, 20 samples late, and the 256 prefix with a roll-off of 128, one sample early beyond its bound). At 17 dB the newest-sample score rises little over a suffix against the noise, so the suffix test is less sure. The directed cases draw their data from the simulator's generator, so their figures move with any change of the design. Each miss of ``make test-frontend`` is listed as a known failure with its figure.

The window, the scores and the leads were chosen with ``dv/unit/frontend/refine_model.py``, a floating-point model of the refine peaks on the sweep's stimulus, which places the boundary from the first two peaks as the refine pass does. Over its first 400 seeds it puts no plain case and 4 cases with a suffix outside the bounds.

Proofs and timing
-----------------

Mutant row 1 of the mutant table changes the condition that writes the even sample of a pair (``if (in_valid_r && !pair_high_r)`` to ``||``). The extra writes land only where the register is rewritten before it is read, so the mutant is equivalent. ``make prove-mutant-01`` shows this on a copy of the sources. eqy proves every register of the mutant equal to the product's with the even-sample registers left unmatched, except the two pair registers loaded from them. Those hold only from a reset, which eqy cannot assume, so a PDR proof of both copies from one reset closes them.

``syn/unit_timing.sh`` at the slow corner without wires gives these worst slacks at 2,441 ps. ``jdb_acq``, ``jdb_acq_metric`` and ``jdb_acq_refine`` were measured with the coherence score and the suffix test described above, and the other three before them, since they have not changed:

.. list-table:: Unit timing (``syn/unit_timing.sh``)
   :header-rows: 1

   * - Module
     - Worst slack (ps)
   * - ``jdb_acq``
     - 1,026
   * - ``jdb_acq_corr``
     - 1,110
   * - ``jdb_acq_metric``
     - 1,225
   * - ``jdb_acq_run``
     - 1,383
   * - ``jdb_acq_refine``
     - 1,324
   * - ``jdb_acq_report``
     - 1,041

Window schedule
---------------

When ``o_found`` arrives in search, the window takes the found mode N and prefix L and the backoff B of the bank that the next symbol will use. The first window starts at

   boundary + L - B + w (N + L)

for the first w whose start is later than the count of the next sample to arrive. The window then takes N consecutive samples, and every later window starts N + L samples after the one before. The schedule never moves again, because the resampler absorbs all clock drift. It is dropped when the channel returns to search, and a new ``o_found`` in search replaces it.

Windows are placed only outside search. A start that falls in search, or while the previous window is still writing, passes unused and gets no symbol number. Symbol numbers start at 0 after a channel reset and grow by one for every window, dropped ones included. ``o_next_symbol`` is the number of the next window and ``o_next_mode`` its size (4K before any acquisition).

At a window's first sample the window samples ``i_next_bank``, that bank's configuration and ``i_inbuf_room``. Without room, the whole window is dropped: ``o_window_drop`` pulses and nothing is written. Otherwise ``o_sym_start`` pulses with the tag and N samples are written with ``o_wr_first`` on the first and ``o_wr_last`` on the last.

.. list-table:: Frame tag set by the window
   :header-rows: 1

   * - Field
     - Value
   * - ``channel``
     - the ``CHANNEL`` parameter
   * - ``epoch``
     - ``i_epoch`` at the first sample
   * - ``symbol``
     - the window's symbol number
   * - ``mode``
     - the found mode
   * - ``scale``, ``backoff``
     - from the sampled bank
   * - ``cfg_bank``
     - the sampled ``i_next_bank``
   * - ``nco_gen``
     - ``i_nco_gen`` at the first sample
   * - ``cut``
     - 0

FFT input buffer
----------------

Each channel's input buffer is a circular buffer of 10,240 samples (8,192 + 2,048) in one single-port RAM of 5,120 words, two 32-bit samples per word. Frames are stored back to back in the order they were written, and their tags wait in a four-entry queue. The writer packs pairs into a four-word FIFO, which drains into the RAM in any cycle the reader does not use.

A frame is ready when at least N/2 + 64 of its samples are in the RAM. It can be reported ready while the frame before it is still being read, because the scheduler starts it at a later block boundary. ``o_head_tag`` is the tag of the oldest frame not yet started.

When ``i_rd_start`` is high in cycle t, the reader fetches word k in cycle t + 2k, and sample j of the frame appears on ``o_rd_sample`` with ``o_rd_valid`` in cycle t + 3 + j (``INBUF_RD_LATENCY``), every cycle without gaps. A word that is not yet in the RAM when it is fetched is an underrun. That word and the rest of the frame are sent as zeros with ``o_rd_cut`` high.

Room rule
~~~~~~~~~

Let A be the samples of frames that have started to be written but are not yet read (a frame counts whole from its first sample, and is freed word by word as it is fetched), F = 10,240 - A the free samples, H the unread samples of the head frame (the one being read, or else the oldest queued), and N the size given by ``i_next_mode``. ``o_room`` is high when

* N <= F, or
* N <= F + H, and either the head frame is being read or it has been ready for T cycles with T + 2F >= 12,320.

In the second case the new frame will overwrite the start of the head frame, which is safe only if the head's read begins before the writer, at half a sample per cycle, gets past the F free samples. The scheduler starts a ready frame within 12,288 cycles (see below), and 32 cycles cover the packing and FIFO delays. ``o_room`` is registered, so it reflects the previous cycle. At the worst load (both channels in 8K at the 192-sample prefix), when a window starts the previous frame has been ready for 8,448 cycles with F = 2,048, so 8,448 + 4,096 = 12,544 clears the bound. An assertion checks that no write ever lands on an unread word.

FFT scheduler
-------------

The FFT advances every cycle and takes 4,096-sample blocks. A frame starts only at block position 0 and takes one block (4K) or two (8K). The scheduler decides at block position 4,092 and raises ``o_rd_start`` for the admitted channel at position 4,093, so the channel's sample 0 arrives at position 0. There is no admission while an 8K frame still has its second block to send. Otherwise the scheduler admits one channel among those with ``i_chan_active``, ``i_frame_ready`` and ``i_bank_avail``: a channel passed over at an earlier decision first, then a 4K frame before an 8K frame, then round robin after the last grant. ``o_rd_start`` is also the admission that reserves the channel's symbol bank. Without an admission the block is a bubble (``o_fft_valid`` low, zero samples).

During a frame the channel's samples are forwarded as they arrive. ``o_fft_first`` marks sample 0, and ``o_fft_tag`` holds the head tag seen at admission. ``o_fft_cut`` is high in any cycle where the channel's ``o_rd_cut`` is high, and from the cycle in which the channel leaves ``i_chan_active`` (or its read data stops) to the end of the frame. In those cycles the sample is zero, so a frame always has its full length. The FFT never waits for a channel.

Admission is work conserving. The worst load is both channels in 8K at the 192-sample prefix, where frames take 97.7 % of cycles. A frame that becomes ready waits at most for the end of the current block and one frame of the other channel, 4,096 + 8,192 = 12,288 cycles, which is the bound the room rule assumes.

Verification
------------

``make test-frontend`` runs the acquisition test above with assertions on, from random initial state. The top-level tests ``acq_first_valid_8k_cp1024`` and ``acq_first_valid_4k_cp192`` measure the time from the first input sample to the first output beat after a blind search at the reset values, against the scattered-pilot period of the invented tables plus 16 symbols (8 + 16). With the coherence score and the suffix test they measure 20.63 and 21.87 symbol periods against 24. The channel leaves search after 4.0 and 4.8 of them, and most of the rest is the fill, which waits for the pulled-in resampler step (Estimator page).

The input buffer and scheduler have concurrent assertions (no overwrite of unread words, start only when ready, first sample at block position 0, one start at a time). The buffer and scheduler have no unit test of their own yet.
