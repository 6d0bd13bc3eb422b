Channel estimator, equalizer and output
=======================================

The estimator keeps one entry per subcarrier, learns from the pilots of every symbol
and smooths across frequency without crossing an exclusion. The equalizer divides each
bin by the smoothed estimate and attaches a reliability, and the output unit queues the
result for the AXI4-Stream port. All three sit in pass 2 of a channel and never stall.

Store
-----

The store holds 8,192 entries, two per RAM word (4,096 words of 144 bits). Each entry
contains:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``h``
     - 2 x 18
     - time-averaged least-squares estimate, reference removed, bin units
   * - ``valid``
     - 1
     - the estimate may be used
   * - ``symbol``
     - 16
     - symbol number of the last update
   * - ``count``
     - 3
     - pilots in the running mean less one, up to 7
   * - ``noise``
     - 16
     - time-averaged noise of one pilot estimate, zero until a residual has been seen

The noise word is a 4-bit exponent over a 12-bit mantissa, value = mant x 2^exp, which
covers values up to 2^27 - 1 (larger residuals are clamped). A non-zero value always has
a non-zero mantissa.

Pass 2 reads every word of the symbol once through a four-word prefetch queue and writes
it back after both of its entries have been updated. Pass-1 reads take the RAM port
first and answer three cycles later with the entry's ``h`` and ``valid``. Pass-1 and
pass-2 traffic must not overlap.

A pass-1 read reports a valid entry as invalid when its noise is large against its own
power, so the phase fit gives that pilot no weight. We compare leading-one
positions rather than products to keep the test in the read stage. With P the position
of the leading one of the noise value and L that of the larger of \|Re h\| and \|Im h\|
(a negative part taken as its ones' complement, L = 0 for a zero estimate), the entry
is dropped when the noise is non-zero and P + 3 >= 2L. This always drops a pilot whose
noise reaches 1/8 of its power and never one below 1/64. A typical case is a
continuous pilot a few subcarriers from a strong tone inside an exclusion band. Its
leakage rotates from symbol to symbol and would otherwise pull the common phase and
delay of every symbol (``interferer_beside_cp``). The smoothing still uses the entry,
because there it only touches its neighbours and a hole at the segment edge costs more.

Learning and aging
------------------

The store is updated at the lead position, which runs eight bins ahead of the smoothed
output. A bin updates its entry when it is a pilot (continuous or scattered), is not
excluded, and the channel is in the fill or track state. The least-squares estimate is

   H_ls = round(Y x s x g / 2^15), s = 1 - 2 ref, g = ``pilot_gain`` (Q1.15, 1/A)

with ``ref`` the continuous-pilot reference when ``is_cp`` is set, else the
scattered-pilot reference, and the result saturated to 18 bits.

Before anything else the old entry is aged. It counts as fresh when it is valid and
d = (symbol - entry.symbol) mod 2^16 is below 2^15 and at most ``est_age_limit``.
Because pass 2 ages every entry it passes in every symbol, an entry is dropped as soon as
it grows too old, and a number wrap can never bring it back.

.. list-table::
   :header-rows: 1

   * - Case
     - New ``h``
     - New ``noise``
     - New ``count``
   * - pilot, old entry not fresh
     - H_ls
     - 0
     - 0
   * - pilot, fresh, noise 0
     - h + step(H_ls - h)
     - sigma^2
     - count + 1 while running, else unchanged
   * - pilot, fresh, noise known
     - h + step(H_ls - h)
     - R + floor((sigma^2 - R + r) / 2^b)
     - count + 1 while running, else unchanged
   * - not a pilot, fresh
     - unchanged
     - unchanged
     - unchanged
   * - not a pilot, not fresh
     - unchanged, entry invalid
     - 0
     - 0

Here a is ``est_avg_acq`` or ``est_avg_track`` by gear, b is ``est_noise_avg``, R is the
old noise value, r = 2^(b-1) (0 for b = 0) rounds the step, and sigma^2 is the residual
scaled to the noise of one pilot estimate (see `Noise and MER`_). A pilot update also
sets ``valid`` and ``symbol``.

The time average starts as a running mean and turns into a first-order average with
coefficient 2^-a. The incoming pilot is number m = count + 2 of the mean, and the update
is running when count < 7 and m <= 2^a. Then

   step(x) = floor((x s + 2^15) / 2^16)

with s = round(2^16 / m) while running (32,768, 21,845, 16,384, 13,107, 10,923, 9,362
and 8,192 for m = 2 to 8) and s = 2^(16-a) after, which is the rounded 2^-a share (x
itself for a = 0). For example, with a = 3 an entry takes 1/2, 1/3 and so on to 1/8 of
each residual, then 1/8 from there. An entry averaged in the acquisition gear (a = 1)
stops counting at count = 1, so after the gear change to a = 3 it continues with 1/3.

We start this way because a first-order average begun from one pilot keeps
(1 - 2^-a)^(2n) of that pilot's noise after n more updates, still a quarter after five
updates at a = 3. A scattered pilot comes round once per pattern period, so an entry
restarted after lock would carry that noise for about the first 50 output symbols,
while a running mean of n pilots keeps 1/n of each. The gain shows
most where the pilots see more than noise. In ``interferer_beside_cp`` the leakage of
the tone reaches the scattered pilots beside the band at up to a quarter of their power,
and the MER of the checked symbols rose from 29.12 dB to 29.26 dB against the ideal
receiver's 29.66 dB (``make dv-test``).

Restart after lock. The windows before the loop's pulled-in resampler step takes effect
run at the nominal rate. Their drift of about 0.04 sample per 4K symbol at +10 ppm is in
the store frame, because pass 2 turns every symbol by its own fitted delay, but the clock
offset also spreads each subcarrier into its neighbours within the window. For a clock
offset e (a fraction) that inter-carrier interference is (pi f e)^2 / 3 of the received
power at f subcarriers from the band centre, at +10 ppm -28.6 dB at the 4K band edge and
-22.6 dB at the 8K band edge. It comes from the data next to the pilot, so it changes from
symbol to symbol and no correction of a stored entry can take it out. It stays below
-60 dB at the 4K band edge only under 0.3 ppm. While ``i_restart`` is asserted, a pilot
of a symbol at or after ``i_restart_symbol`` therefore treats its entry as not fresh when
the entry was last written before that symbol. The symbols before it still average as
usual, because their own windows gain nothing from losing the store's older history.
Before the pull is known (acquisition gear) the restart symbol is the current symbol.
From the pull on it is the first symbol whose window ran with the
pulled step, and the loop moves it on, in every gear and state, whenever a landing moves
the resampler step by 0.48 ppm (4K) or 0.24 ppm (8K) or more. Smaller moves leave at most
about -54 dB of interference at the band edge, which costs 0.5 dB at 44 dB MER, and the
step jitter of steady tracking stays well inside the limit. A clock step in the tracking
gear is handled differently (see the next paragraphs), but a large step of the integral
after it still restarts as usual.
Because the restart symbol stays in force in the tracking gear, we drop it once a pass
lies more than the age limit (or 16,384 symbols) past it, so the symbol difference of an
entry never wraps. Non-pilot bins are not affected. With
this rule the second pattern period of ``mer_budget`` adds 3.0e-6 of error over the
ideal receiver, inside the 3.86e-6 allowance, where it added 4.8e-6 without it (``make
dv-long``, the second figure taken before the window lead and with the earlier 15 dB
interferer and FFT schedules).

Skip over a clock step. When the clock steps in the tracking gear, every entry in the store
comes from windows at the old rate, which was right until the step, so a restart would
only throw good history away. At 8K with a pattern period of 4 it would leave each entry
with one or two scattered pilots a pattern period after the recovery, about 0.5 dB short
of the ideal receiver. We therefore keep the store and leave out the windows at the wrong
rate instead. The loop asserts ``i_skip_valid`` from the catch-up decision, with the
catch-up's fit symbol on ``i_skip_symbol``, until the window end after the landing of the
catch-up's mean of two drifts (Tracking page). By then the restart symbol names the
first window after that landing. Pass 2 of the fit symbol and of every later symbol before
that restart symbol updates no entry. Such a pass treats its bins as if none were a pilot,
so it still ages the store, and it equalizes from the store as it is. It still reports its
MER, taken from the residuals against the kept averages.

The fit of a symbol is known before its own pass 2 starts, because pass 2 follows pass 1
and the loop decides about 15 cycles after the fit, while the first beat reaches the
estimator at least 128 cycles after the pass start. The estimator therefore takes the
decision up to the first beat and holds it for the pass. The symbol before the fit is a
different matter. Its pass 2 has already written the store, and the step may have fallen
in its window, because its drift only had to stay under the catch-up threshold. The
restart symbol that closes a skip therefore restarts only the entries that the symbol
before the fit wrote last. That is one scattered-pilot phase and the continuous pilots,
which come round every symbol. The rule holds for as long as that symbol stays the loop's
restart symbol, and a later landing that moves the restart symbol on restarts as usual.

An entry's age still counts from its last update, so an entry whose pilot falls in the
skip meets its next pilot one pattern period later than usual. With an age limit of at
least twice the pattern period (and a skip no longer than the period), no entry retires
because of a skip. A shorter limit retires those entries, and their next pilot restarts
them as a restart would. A pass never skips once it lies more than the age limit past the
fit symbol.

A window alignment step needs no such restart for the move itself. Pass 1 carries the
jump of a landed step into the fitted delay, so pass 2 turns the bins after the landing
into the frame of the entries written before it (Tracking, Window alignment). This holds
for a whole and a fractional step alike, because moving the window inside the clean part
of the prefix only turns each subcarrier by a phase that is linear in frequency, and the
derotation by the fitted delay is that phase. A kept entry therefore needs no correction.
What a step may leave behind is intersymbol interference from the windows before it, so
the loop moves the restart symbol on to the first symbol whose window follows a landing in
FILL only when those windows may have taken some in. A large step in TRACK restarts
nothing, and the averaging refreshes the store.

Each symbol is a prefix of L samples and the body, and its roll-off R tapers its start
into the end of the previous symbol. With the strongest path at delay 0 and the echoes up
to D samples behind it, a window that starts s samples into the symbol is clean when
R + D <= s <= L. The windows aim at s = L - B for the backoff B. Steps land in order, so
the windows before a step sat at the remainder r it was issued from (positive when late),
at s = L - B + r. Late windows are therefore clean exactly while r <= B. Early windows are
clean while -r <= L - B - R - D, and D is not known. The configuration only promises a
clean window at the backoff, which allows echoes up to L - R - B (the acquisition set
draws them there). The path search cannot tighten that, because its candidates lie 32
samples apart and the sidelobes of its runs (-13 dB next to a path, about -23 dB four
lobes out) hide the -18 and -24 dB echoes of the link tables. So for the worst channel
allowed, an early window reads into the end of the taper, where the weights are
w_j = (1 - cos(pi (j + 1/2) / R)) / 2 for the j-th sample from its clean end. The trust
test of the alignment holds every other path to 7/9 of the power of the strongest. With
all of it at D = L - R - B, a window e samples early takes in an error of

   I(e) = (7/9) (2/N) sum_{j<e} w_j^2

of the received power. We allow -60 dB, which lies below the receiver's own noise (about
-61 dB at 45 dB, from the 0.1 dB loss of ``e2e_4k_cp192``). The table gives the largest e
from this sum in double precision. The taper legs of ``make test-chest`` (Verification,
below) measure it on windows cut from a transmitted stream and find it within 0.4 dB.

.. list-table::
   :header-rows: 1

   * - Roll-off R
     - Largest e in 4K
     - Largest e in 8K
     - R/16
     - I(R/16) in 4K
   * - 64
     - 8.0
     - 9.25
     - 4
     - -75.7 dB
   * - 192
     - 19.5
     - 22.5
     - 12
     - -70.8 dB
   * - 512
     - 43.0
     - 49.5
     - 32
     - -66.5 dB
   * - 687
     - 54.5
     - 62.5
     - 42.9
     - -65.2 dB
   * - 1,024
     - 75.0
     - 86.25
     - 64
     - -63.5 dB

So the last sixteenth of the taper is clean whatever the echoes do. The sixteenth is one
shift, stays below -63.5 dB for every roll-off up to N/4 and gives away at most half of
the exact limit. Without roll-off there is no such room at all (one sample through such
an echo costs -34 dB in 4K).

The backoff B gives early windows room of their own only if the echoes leave it. Where
the backoff is set to half of what the last echo leaves of the clean prefix, as in the
cases that the Verification plan takes from the acquisition unit test's sweep, windows up
to B early are clean. The acquisition
set instead draws echoes up to L - R - B, and there a window B early can take in up to
I(B) (-31.6 dB with R = 64 and B = 32). The receiver cannot tell the two apart, and the
interface specification does not say which one the backoff promises. We therefore keep
the early margin of the rule before (B), which no passing test may lose, and add the
taper where it is larger. A step restarts the store when

   r > max(B, 1)  or  r < -max(B, R/16, 1)

in samples. The taper part keeps the store where the windows sat inside a long roll-off,
for example seed 13 of the acquisition set (1,024 prefix, roll-off 687, backoff 8,
windows 35 samples early), which the rule before restarted. We also built the strict form,
r < -max(R/16, 1), which keeps nothing that the worst echo the configuration allows could
have touched. It restarted the default 4K link (roll-off 64, backoff 32, windows 13 to 14
samples early), the 8K link of the ``acq_worst_*`` cases and seed 22 (roll-off 567,
backoff 62, windows 55 samples early), all of whose echoes end well inside the room, and
it cost ``acq_worst_4k_p1_8k_m1`` and ``acq_worst_4k_m1_8k_p1`` the MER limit of their 8K
channels (33.70 and 33.77 dB against 34.28 dB, from 33.78 and 33.84 dB) and seed 22
0.12 dB (``make dv-long``), and it moved the first output of ``reset_values_8k`` from
22.18 to 23.07 symbols (``make dv-test``). With the rule above, every test of the CI
reset set, ``e2e_4k_cp192`` and ``first_symbols_after_lock`` give the beats of the rule
before, digest for digest. Choosing between the two needs the specification to say what
the backoff promises about the delay spread.

The floor of one sample stays on both sides, because remainders under one sample are
taken as quarter steps, and a restart for each would restart the store on every one of
them. The rule assumes no path ahead of the strongest, as the alignment does. The early
bound holds whether or not the transmitter sends a cyclic suffix, because the previous
symbol's tail (its suffix, or whatever else the transmitter puts there) is weighted by
the falling taper either way. The late side has the same room only with a suffix.
Without one, a late window loses its own samples from the first one past the clean end,
and the receiver cannot rely on telling the two apart (the acquisition's suffix test has
no bound on its errors), so the late margin stays B. Without roll-off and with a backoff
below the early offset, every early step of more than one sample restarts the store, also
where the echoes end well inside the room (``acq_set_ci_8k``, roll-off 0, backoff 26,
30 samples early with 96 samples to spare).

A restarted entry is only refreshed when its pilot comes round again. On the 4K link
with the 192 prefix the pull is taken on the fit of the third fill symbol and reaches
the windows four symbols later (``APPLY_4K`` = 3), which is five symbols after the
scattered-pilot phase is found on the second fill symbol. A fill of one pattern period
after the phase would therefore start output while half of the scattered-pilot phases in
the store still come from windows at the nominal step. That left the first 8 output
symbols 0.87 dB below the ideal receiver after the first lock and 0.97 dB after a
re-lock, against the specification's 0.5 dB. Channel control therefore also waits,
before TRACK, until one pattern period of symbols has completed pass 2 from the same
restart symbol (``i_restart_valid`` and ``i_restart_symbol`` of ``jdb_chan_ctrl``), and
the count starts again when the symbol moves. The wait ends early
once the next symbol lies ``STEP_WAIT_LIMIT`` (7) symbols past one pattern period after
the first windowed symbol of the epoch. A search inside its budget of 5 symbols then
still gives its first output within one pattern period plus 16 symbols of the start. A
lock that took longer, for example after an integer correction, still starts output with
a few stale phases (``first_symbols_after_correction``, listed in the Verification plan,
Known issues). A longer wait does not fit the limit. With ``STEP_WAIT_LIMIT`` at 8 that
case passed (43.75 dB against 44.17 dB), but ``reset_values_8k`` then gave its first
output after 24.18 symbols. With the wait, the first 8 output symbols measure 43.89 dB
against 44.22 dB after the first lock (``first_symbols_after_lock``) and 43.84 dB against
44.20 dB after a re-lock (``relock_after_fade``), and the first valid symbol of these,
``e2e_4k_cp192``, ``e2e_4k_cp1024``, ``reset_values_4k``, ``reset_values_8k`` and the two
``acq_first_valid`` cases comes at most 23.07 symbols after the start, against 24.

A restart after an alignment step has the same price when it lands late in FILL. The
taper part of the rule removes it where the windows sat inside a long roll-off. With it
the first 8 output symbols of the acquisition set's seed 13 read 43.60 dB against 43.48 dB
with the rule before, and seed 16 (768 prefix, roll-off 768, backoff 0, windows 5 samples
early) 43.47 dB against 43.43 dB, at the same first output (``make dv-long``, on a build
of this rule in the loop). Both stay short of their limits (43.72 and 43.50 dB), because
their first output windows still wait for the alignment. Every link whose roll-off is
below 16 times its backoff runs exactly as with the rule before.

The pulled step cannot be handled in the same way. The stale phases of a lock that took
longer (``first_symbols_after_correction`` and the 4K channels of ``acq_worst_*``) are
entries whose pilot has not come round since the pull, one pilot each from a window at the
nominal rate. At +10 ppm such a pilot carries about -35 dB of inter-carrier interference
near the 4K band edge against its 6 dB boost, and two phases of eight at that level,
smoothed over 17 taps, come by a rough estimate to about -52 dB of error in the estimate, the size of
the 0.5 dB these cases lose at 44 dB. Keeping the store would not refresh those phases any
sooner, and it would leave the same interference at 1/m in the phases that have come round.
Only an earlier pull or an earlier lock removes it.

Noise and MER
-------------

Each pilot update measures its residual energy e = |H_ls - h_old|^2 (clamped to
2^27 - 1) against the time average it is about to change. The average carries noise of
its own, so the residual holds more than the noise sigma_p^2 of one pilot estimate:
1 + 1/(m - 1) times as much against a running mean of m - 1 pilots, and
1 + 2^-a / (2 - 2^-a) = 2 / (2 - 2^-a) times as much against the first-order average in
its steady state. We scale every residual back before it is used. With E = max(e, 1),

   sigma^2 = E - floor(E s / 2^16) for a running update (s as in step, so E (1 - 1/m))

   sigma^2 = E - floor(E / 2^(a+1)) otherwise

which is at least 1. The noise average R (table above) takes these values, so it is an
unbiased estimate of sigma_p^2 from its first update on, and ``o_noise`` carries R as it
is stored. Note that the factor has to be applied per residual. An entry's first
residuals come from the running mean, at 2, 1.5, 1.33 ... times sigma_p^2, and an
average of raw residuals scaled only by the steady-state factor reads high for as long
as it remembers them (up to 1.1 dB with b = 3). The step of R is rounded rather than
floored, because a floored first-order average settles about (2^b - 1) / 2 units low.

Since H_ls = H + n/A, the noise of a data bin is sigma_p^2 / g^2. Zero on ``o_noise``
means no noise estimate yet, which is the case until a subcarrier has had two pilot
updates in a row while fresh.

The symbol MER is reported at the end of each pass 2 from the pilots that had a residual
in that symbol. It is the mean over those P pilots of each pilot's noise over its own
channel power:

   MER = 10 log10( g^2 P / sum (sigma^2 / |h_new|^2) )

in unsigned quarter-decibel steps, rounded, saturated to 0..65,535, with ``o_mer_valid``
pulsed once. Here g = ``pilot_gain`` / 2^15 scales the noise of a pilot estimate to that
of a data cell, and sigma^2 is the symbol's own scaled residual, so the MER follows each
symbol rather than the slow noise averages.

We divide per pilot because a data cell sees the noise divided by the power of its own
subcarrier, so the MER of the data cells follows the harmonic mean of the channel power.
The ratio of the sums (arithmetic mean of |h|^2 over the noise) reads high on a
frequency-selective channel. With the three echoes of ``mer_register_45db`` the two means
are 0.74 dB apart, and that form read about 0.7 dB above the testbench in the steady
state (``mer_budget`` in ``make dv-long``, run with ``JDB_BUDGET="register=1"``).

Each ratio is taken from the reciprocal of |h_new|^2 (mantissa and exponent, as in the
smoothing) times sigma^2, kept with 28 fraction bits, raised to at least one LSB and
saturated below 2^12 (also for a zero estimate). The sums are closed ten cycles after
the symbol's last beat at the lead, when the last pilot's ratio is in, and the MER is
still ready well before the ``tlast`` beat reaches the output. A symbol without such
pilots reports nothing. The logarithms use a 64-entry table, so the result is within one
step of the exact value.

.. list-table::
   :header-rows: 1

   * - Link (``make dv-test``)
     - ``MER`` less the testbench's MER, 40 symbols
   * - ``mer_register_45db``
     - mean +0.19 dB, worst +0.74 dB
   * - ``mer_register_35db``
     - mean +0.24 dB, worst +0.70 dB

Smoothing
---------

A segment is a maximal run of subcarriers that are not excluded, and the bins outside
the symbol count as excluded. For the output bin m, let dl and dr be the number of
segment bins to its left and right, each counted up to 8, and W = ``est_half`` (values
above 8 act as 8). When m has a valid entry after the update, dl and dr also stop at the
first hole, so a hole ends the run like an exclusion.

.. list-table::
   :header-rows: 1

   * - Condition
     - Set
     - Taps used (offset i from m)
   * - m excluded
     - none, no estimate
     -
   * - W = 0
     - bypass
     - i = 0 with weight 1
   * - dl >= W and dr >= W
     - centre
     - -W .. W
   * - dl < W and dr >= W
     - left edge, d = dl
     - -d .. W
   * - dr < W and dl >= W
     - right edge, d = dr
     - -W .. d
   * - dl < W and dr < W
     - bypass
     - i = 0 with weight 1

Every tap lies inside the segment, so no excluded bin and nothing across an exclusion
ever enters an estimate. A bin is smoothed when at least W bins of its segment (of valid
entries, if its own entry is valid) lie on one side of it. Every bin of a segment of 2W
or more bins is smoothed, a segment of W bins or fewer is never smoothed (each bin keeps
its own time average), and in between only the middle bins fall back to their own value.
For example, with W = 8 the five bins between two single excluded subcarriers each output
their own entry.

Holes (entries that are not valid after the update) get zero weight. With w_i the table
weight of tap i when its entry is valid and zero otherwise,

   est = sum(w_i h_i) / sum(w_i)

so the result is renormalized by the weight that remains, through the reciprocal block.
Around a valid entry the runs above keep every tap of the chosen set valid, and the
division only undoes the rounding of the table. We stop the runs at holes because a set
with taps removed and renormalized is no longer unbiased. For example, the PLC carries no
pilots and leaves a band of permanent holes. With the centre set renormalized around
them, the data bins beside a 4K PLC of 8 subcarriers carry errors of up to 1.8e-4 of
their power on a channel with echoes out to 86 samples, about 3e-7 of the symbol's
signal power in all. A bin whose own entry is a hole (a PLC bin, or a bin whose pilots
have aged out) has no value of its own, so it keeps the runs over its segment and is
filled from the valid taps that remain.

Inside a wide run of holes too little weight remains for that. With the firmware table
for the 4K 192 prefix at W = 8, the valid taps around the bins of an 8-bin PLC sum to
0.33, 0.14, -0.02 and -0.12 of unit weight going inwards from either end, and in a 16-bin
PLC only the outermost bin at each end reaches 0.25. The same happens to a data bin that
the scattered pilots never visit when it is the outermost bin beside an exclusion
(subcarriers 1399 and 3947 of the 4K test link with spacing 8 and shift 2). It takes the
edge set at distance 0 and keeps only 0.08.

A hole whose chosen set keeps less than 0.25 is filled from its nearest valid entries
instead. We look for the nearest valid entry on each side, up to 8 bins away (whatever W
is) and never past the end of the segment. With one found on each side, at distances dl
and dr, the hole takes the linear interpolation

   est = (dr h(m - dl) + dl h(m + dr)) / (dl + dr)

and with only one side it takes that entry's value. For example, the fourth bin of an
8-bin PLC has dl = 4 and dr = 5 and weighs its left neighbour 5/9. The fill reuses the
lanes and the reciprocal with weights of dr and dl times 2^-3 in place of the set, so it
needs no coefficients. A hole with no valid entry of its segment within 8 bins, and a
bin whose entry is valid but whose set keeps less than 0.25, has no estimate.

A filled estimate goes to the equalizer like any other, and ``o_est_filled`` flags it.
The path search of the alignment (Tracking page) takes only estimates that are not
filled. While the store holds one scattered-pilot phase, the fill would give almost every
open bin an estimate and let the search count a sparse store as a full one.

The fill is not unbiased on a channel that turns quickly across the gap. On the 4K 192
test link (echoes of -12, -18 and -24 dB at 14, 43 and 86 samples) it leaves the inner
cells of the 8-bin PLC about 41 dB below the channel power on average, and 36 dB at the
worst cell and echo phase, against 45 dB for the data cells. The unvisited data bin
beside an exclusion takes its neighbour's entry and lands 38 dB below (34 dB at worst),
so these cells fall short of the other data cells' MER while the symbol's MER does not
move. On the 8K link with echoes out to 950 samples the inner bins of the 16-bin PLC are
only about 13 dB below. The reliability is taken from the filled value and reads as for
any other cell.

A bin has no estimate when its own subcarrier is excluded, or when sum(w_i) is below 0.25
and the fill above does not apply. The output is saturated to +-131,071 and stays
within 1.5 LSB plus 2^-15 of its magnitude of the exact quotient.

Smoothing modules
~~~~~~~~~~~~~~~~~

The smoothing is split into parts that each fit a layout. ``jdb_chest_smooth`` keeps the
validity and estimate windows, the set choice, the weights and their sum, the reciprocal of
that sum and the delay of the centre bin. The weights, delayed to meet the estimates of the
same bin, go to two lanes (``jdb_chest_smooth_lane``), one for the real and one for the
imaginary part. A lane multiplies each tap's weight by its part of the estimate, adds up the
17 products, holds the sum until the reciprocal arrives, and then scales and rounds it.
Taps 0 to 7 and 8 to 15 each form a group (``jdb_chest_smooth_taps``) with its products and
first three adder levels, and the lane itself keeps the product of tap 16 and the last two
levels. The pipeline is the same as before the split, cycle for cycle. The shell also
finds the fill distances and builds the fill weights, which replace the set's weights in
the last weight stage, so the lanes take their weights from flops either way.

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Cells of its own
   * - ``jdb_chest_smooth``
     - 1
     - 8,756, and 4,554 in its reciprocal
   * - ``jdb_chest_smooth_lane``
     - 2
     - 5,928
   * - ``jdb_chest_smooth_taps``
     - 4
     - 18,646

The counts are from ``syn/unit_hier.sh jdb_chest_smooth``. With the boundaries kept they add
up to 99,750 cells, against 98,844 before the split (94,271 in the module and 4,573 in its
reciprocal), because nothing is optimized across a boundary. The counts do not include
the fill.

The registers that steer the smoothing (beat tokens, the set choice and its outputs, the tap
masks, the flags of the weight sum, the fill and the estimate, and the present flag of the
centre bin) have a synchronous reset. The lanes and groups hold only data, which the shell's tokens
qualify, so they have no reset.

Coefficient table
-----------------

Each bank has 256 signed 18-bit entries in Q3.15 (1.0 = 32,768). Only the entries below
are read. Unused entries are never read and may hold anything.

.. list-table::
   :header-rows: 1

   * - Entries
     - Contents
   * - 0 .. 16
     - centre set, tap i (-8..8) at entry 8 + i
   * - 32 + 16 d + j, d = 0..7, j = 0..15
     - left-edge set for a bin d bins inside the left edge, tap i = j - d at entry
       32 + 16 d + j, so j = 0 is the first bin of the segment

A right-edge set is the left set of the same distance read back to front (tap i of the
right set for distance d is tap -i of the left set). Taps outside the range in the
smoothing table above are ignored, so one table serves every W up to 8. The table does
not need to sum to one, because the result is always divided by the weight sum, but a
set that sums to well below 0.25 will report no estimate.

Firmware computes each set by least squares over the channels it must reproduce. For a
bin m with taps at offsets i, the model is H(m + i) = exp(-j 2 pi (m + i) tau / N) for
delays tau from 0 to the prefix length L. With real taps c, the error
sum_i c_i exp(-j 2 pi i tau / N) - 1 is minimized over a grid of tau in [0, L] (and the
weighted noise gain sum c_i^2 added as a small regularizer), subject to sum c_i = 1.
Because the taps are real, the same set serves the mirrored right edge.

The estimator loads the symbol's own bank into flops at every ``i_p2_start``
(117 reads, finished 120 cycles after the start). The first beat of a pass comes at
least 128 cycles after the start, so every bin is smoothed with the table as it was read
at the start of its own pass. One copy of the sets serves both banks for that reason, and an
assertion checks that every selection uses the bank that was loaded last.

Equalizer
---------

For an active bin (emitted symbol, not excluded, not a pad) with a valid estimate the
equalizer outputs

   X = Y conj(H) / |H|^2

in Q3.12 (1.0 = 4,096), 16 bits, saturated to +-32,767, using the Newton-Raphson
reciprocal of |H|^2. The reliability is

   rel = 10 log10( |H|^2 g^2 / sigma_p^2 )

in quarter decibels, rounded and saturated to 0..255, computed from base-2 logarithms
with the 64-entry table (within one step). Here sigma_p^2 is the bin's own noise average
R from ``o_noise``. A bin with no valid estimate outputs zero value and reliability 0.

A bin with no noise average of its own (``o_noise`` zero) takes a running mean M of the
averages of other bins instead. That covers every PLC bin, every data bin that the
scattered pilots never visit (for example the odd bins with spacing 8 and shift 2), and a
bin whose pilots have not given a residual yet. M runs over the bins that are not excluded
and have a noise average, in ascending order within a symbol and on from each symbol to
the next, and each of them moves it by 1/32 of the difference:

   M = R if M is 0, else M + (R - M) / 32

The global reset and a channel reset clear M, and the first noise average after that loads
it, so a bin reads reliability 0 only before then. Excluded bins are never read, because
their entries can still hold noise from before the exclusion. For example, the 8-bin PLC
of the 4K test link (subcarriers 2024 to 2031) takes M as it stands after subcarrier 2023,
where bins 1992 to 2023 carry about 64% of its weight, and the bins at the start of a
symbol take M as the top of the previous symbol left it. All eight bins of that
PLC show it, the inner six with estimates filled from their neighbours (see `Smoothing`_).

We average rather than borrow the nearest bin's value because one noise average is noisy.
At b = 3 its relative variance is about 1/15 (see `Reliability accuracy`_), so its
logarithm varies by about 1.1 dB rms, and every cell of a PLC would share that error. The
mean over 32 bins brings it to about 0.14 dB rms.

M is held in 36 bits with 9 fraction bits and updated with one three-input add per beat,
M - floor(M / 32) + 16 R in units of 2^-9, which leaves it at most 0.06 units high. Its
logarithm is taken in the same stage as that of \|H\|^2, so the pipeline is as long as
it was with the bin's own average only.

Reliability accuracy
~~~~~~~~~~~~~~~~~~~~

The specification bounds the mean of the reliability over the data cells of a symbol,
against the mean of 10 log10(|H_k|^2 / sigma^2), to -0.9 .. +0.6 dB in the steady state
with a = b = 3. The range is the sum of the terms below, each taken at its worst. A
positive term makes the reliability read high.

.. list-table::
   :header-rows: 1

   * - Term
     - Bound
     - Why
   * - scale of R
     - 0
     - every value averaged has the expectation sigma_p^2 (Noise and MER), exactly in
       the running mean and in the steady state of the first-order average
   * - logarithm of a noisy R
     - 0 .. +0.18 dB
     - see below
   * - start-up of the averages
     - -0.1 .. +0.1 dB
     - see below
   * - noise the receiver adds
     - -0.5 .. 0 dB
     - see below
   * - logarithm table
     - -0.15 .. +0.15 dB
     - 0.012 of a unit of log2 at most for each of |H|^2, g (twice) and R, times 3.01 dB
   * - rounding to a quarter decibel
     - -0.125 .. +0.125 dB
     - half a step, usually near zero in the mean
   * - fixed point of R
     - -0.02 .. 0 dB
     - the rounded step leaves R about half a unit high, and sigma_p^2 is about 120 units
       at 45 dB in 4K (data bins of about 1.5e7 units at the recommended schedule,
       Design description, Interferer headroom); the truncated mantissa is within 2^-11
   * - smoothed |H|^2
     - below 0.01 dB
     - the estimate's own noise adds to its power, and it is a small part of sigma_p^2,
       which is itself below 1e-4 of |H|^2 at 35 dB with A = 2

Logarithm of a noisy R. The reliability is the logarithm of R, and a logarithm of a
noisy value is biased low by about (10 / ln 10) var(R) / (2 E[R]^2) dB, which makes the
reliability read high. Each sigma^2 is exponentially distributed (the squared magnitude
of complex Gaussian noise), so var(R) / E[R]^2 is the sum of the squared weights of R.
After n updates from a restart, R weighs its first value by (1 - 2^-b)^(n-1) and
value n - j by 2^-b (1 - 2^-b)^j, so the sum of squared weights is
q + (1 - q) 2^-b / (2 - 2^-b) with q = (1 - 2^-b)^(2(n-1)). At b = 3 that is 1/15 in the
steady state (+0.145 dB) and 0.084 after 16 updates (+0.18 dB). The first updates are
far worse (+2.5 dB for a single value), which is why the accuracy is given for the steady
state only.

Start-up of the averages. Before the tracking gear an entry runs with a = 1, and its
first updates in the tracking gear continue the running mean from an average whose noise
is not that of a mean of m - 1 pilots. Those sigma^2 values are off by at most 12%, and
16 updates later they weigh (1 - 2^-3)^16 = 0.12 in R, which is 0.06 dB. When the
running mean ends at m = 2^a, the average still has the noise of the mean (2^-a of a
pilot) rather than the steady 2^-a / (2 - 2^-a), so sigma^2 reads high by up to
(1 + 2^-a)(1 - 2^-(a+1)) - 1 = 5.5% at a = 3. The excess decays by (1 - 2^-a)^2 per
update and is below 0.03 dB in R after the 16 updates. Together they stay within 0.1 dB
either way.

Noise the receiver adds. The residuals see every error that the pilots see after the
FFT, such as its rounding, inter-carrier interference and the loops' jitter, and so do
the data cells. The reliability therefore follows the SNR of the equalized cell, which
is below |H_k|^2 / sigma^2 by the receiver's own loss. That loss is bounded by the 0.5 dB
MER allowance against the ideal receiver, and it is about 0.1 dB at 45 dB
(``e2e_4k_cp192``, ``make dv-test``).

``reliability_4k_45db``, ``reliability_4k_35db``, ``reliability_8k_45db`` and
``reliability_8k_35db`` check the range on links with three echoes and no interferer.
They skip 144 output symbols, which covers the 16 symbols from lock to the tracking gear
and 16 pattern periods of 8 symbols, and take the mean over the next 24.

.. list-table::
   :header-rows: 1

   * - Test
     - Mean of the reliability less the true SNR
     - Target
   * - ``reliability_4k_45db``
     - -0.02 dB
     - ``make dv-test``
   * - ``reliability_4k_35db``
     - +0.10 dB
     - ``make dv-test``
   * - ``reliability_8k_45db``
     - -0.01 dB
     - ``make dv-long``
   * - ``reliability_8k_35db``
     - +0.09 dB
     - ``make dv-long``

The results lie well inside the range. At 35 dB the logarithm term (+0.15 dB)
shows, and at 45 dB the receiver's own loss takes most of it back.

A cell that takes the running mean M has almost no logarithm term, because M averages
some 32 independent noise averages (a relative variance near 0.001, +0.002 dB). It
therefore reads about 0.15 dB below a cell with its own average, and its error varies by
about 0.14 dB rms with M, both well inside the range.

The type is ``SC_CP`` when ``is_cp`` is set, else ``SC_PLC`` for ``is_plc``, else
``SC_SP`` for ``is_sp``, else ``SC_DATA``. The last output beat of a symbol carries
``last``, even when the top subcarriers are excluded, because each active beat is held
until the next one or the symbol's last bin has passed.

Output
------

.. list-table::
   :header-rows: 1

   * - Stream field
     - Bits
   * - I, Q (Q3.12)
     - ``tdata[15:0]``, ``tdata[31:16]``
   * - reliability
     - ``tdata[39:32]``
   * - subcarrier index
     - ``tdata[52:40]``
   * - type
     - ``tdata[54:53]``
   * - zero
     - ``tdata[63:55]``
   * - symbol number
     - ``tuser``
   * - last active subcarrier
     - ``tlast``

The queue holds 128 beats in a register file, followed by a four-beat skid queue and the
stream register. ``o_space_ok`` is high while at least 65 of the 128 places are free. A
channel reset empties the queue and the skid queue. A beat already offered stays offered
with the same data until it is taken, and the stream then stays idle while the channel is
in reset. Only the global reset clears the stream register. ``o_symbol_out`` pulses in the
cycle after a beat with ``tlast`` is taken.

Latency
-------

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - estimator beat in to smoothed output of the bin eight beats earlier
     - 21
   * - equalizer in to ``o_valid`` (with the hold of one beat)
     - 14, plus the wait for the next active beat
   * - pass-1 read
     - 3

Area
----

``syn/unit_timing.sh jdb_chest`` (``make unit-timing``) synthesizes the estimator flat
with the store RAM cut out. It gives 143,719 cells, 14,443 flops, 19,988 µm² and a slack
of +948 ps, against 151,039 cells, 17,731 flops, 21,221 µm² and +1,020 ps before the
changes below (the figures the README held for the previous tree, not run again here).
To see where the cells go, we ran the same script with the hierarchy kept, which gives each submodule its own ``stat``, and counted the flops of
each register by name in its netlist. The sums are above the flat figures because
nothing is optimized across the module boundaries. Both runs of the "after" figures
include the per-residual noise scaling (`Noise and MER`_).

.. list-table::
   :header-rows: 1

   * - Consumer
     - Cells before
     - Cells after
     - What it does
     - Waste
   * - smoothing (``jdb_chest_smooth``)
     - 95,204
     - 94,796
     - 34 products of an 18-bit weight and an 18-bit estimate, their adder trees, the
       weight sum and its reciprocal, the windows and the delay of the centre bin
     - adder-tree registers wider than their sums, trimmed, but Yosys had already merged
       most of the repeated sign bits, so this saved only 10 flops
   * - coefficient copy (``jdb_chest_coef``)
     - 28,695
     - 13,637
     - 2 banks x 9 sets x 17 taps x 18 bits of flops (5,508) and the tap mux
     - one bank copy, because a pass only reads the bank loaded at its own start
   * - update (``jdb_chest_update``)
     - 22,839
     - 22,859
     - nine multipliers (pilot product, step, residual squares, power, variance) and
       the nine-stage carry of the beat and the old entry
     - the symbol context carried through all nine stages, now read from the pass's own
       register (539 flops fewer); the per-residual noise scaling added at the same time
       takes about as many cells back
   * - write-back queue (``jdb_fifo``)
     - 6,163
     - 1,417
     - 8 places of 155 bits
     - never holds more than one pair, now 2 places
   * - top (``jdb_chest``)
     - 7,144
     - 7,138
     - port arbitration, pass-1 read and outlier test, MER terms and sums
     - no
   * - MER and smoothing reciprocals (``jdb_recip``)
     - 4,507 and 4,377
     - 4,529 and 4,377
     - per pilot and per bin
     - no
   * - prefetch queue (``jdb_fifo``)
     - 2,725
     - 2,725
     - 4 places of 144 bits, ahead of the beats behind the write-back's priority
     - no
   * - three MER logarithms (``jdb_eq_log2``)
     - 1,200
     - 1,193
     - count, ratio sum and gain, once per symbol
     - could share one, a few hundred cells
   * - total of the modules
     - 172,854
     - 152,671
     - 18,752 flops before, 14,463 after
     -

Inside the smoothing, the flops are the estimate window (1,278, of which 612 are the
17 estimates and the rest the centre bin's beat, class and noise for the 9 positions up
to the centre), the weights delayed to meet the estimates (900), the centre bin's delay
to the output (780), the products (1,224) and the adder trees (1,676, now 1,666).
The 34 multipliers are most of its cells. Each output bin needs all 17 products in its
own cycle, so they cannot be shared, and their operands are as wide as the estimates and
the coefficient table.

The work that is per pilot (the update's multipliers and the MER's reciprocal) could in
principle share hardware, but a continuous pilot can sit next to a scattered pilot, so
two pilots can arrive in consecutive cycles and the pipeline never stalls. We kept one
multiplier per product for that reason.

Verification
------------

``make test-chest`` runs the estimator against a C++ model written from this page. It
covers 16 symbols in 4K and 8K with band-edge, wide and single-bin exclusions, a 5-bin
and a 12-bin segment at W = 8, W = 3 and W = 0, a region without pilots and a region
whose pilots stop and age out, a symbol-number wrap, a symbol in the pilot-lock state,
the sweep after reset from random RAM contents, a sweep requested during a pass,
pass-1 reads and the MER. Values are compared exactly except the smoothed estimate and
the MER, which are held to the bounds above. A second run of 48 symbols sets the tracking
shift a to 15, its largest value, and carries every pilot past its running mean into the
steady state, where the noise term E - floor(E/2^(a+1)) needs a shift of 16.

A third run (``+moves=1``) drives the restart inputs and moves the windows in FILL, with
the model following the restart rule. Its bins come from a three-path channel seen through
windows at an offset from the first symbol's and turned back by that symbol's fitted delay
with 0.002 sample of fit noise, as pass 2 turns them.

.. list-table::
   :header-rows: 1

   * - Leg
     - Move
     - Restart symbol
     - Checks
   * - integer
     - 20 samples early to 8 early
     - the pulled step's
     - no pilot after the move finds its entry restarted, every entry within -40 dB of the
       channel in the store frame (worst -42.6 dB)
   * - fractional
     - 3 samples early to 8.37 early
     - the pulled step's
     - the same (worst -46.1 dB)
   * - interference
     - 40 samples late, -25 dB of interference, to the target
     - the landing symbol
     - every pilot of the first pattern period after the landing restarts its entry, and the
       store is within -40 dB once they have all come round (worst -45.3 dB)
   * - taper, R/16
     - 42 samples early to the target, 1,024 prefix, roll-off 687, backoff 8
     - the first symbol's
     - entries from the early windows below I(42) + 3 dB (measured -69.0 dB against
       -65.7 dB, and -65.9 dB in the bins)
   * - taper, 3R/16
     - 128 samples early to the target
     - the first symbol's
     - entries from the early windows above I(42) (measured -45.8 dB, I(128) = -41.6 dB)

The taper legs build their symbols in the time domain as the transmitter does, with one
echo of 7/9 of the direct path's power at the end of the room and no noise, so the
interference they measure is the one the rule bounds. A copy of the testbench that turned
the bins back without the move saw the kept store at -8.8 to +1.1 dB from the channel, one
that moved the restart symbol in the kept legs saw every refreshed pilot restart its entry,
and one that kept the store after windows 3R/16 early saw -44.9 dB against the limit of
-62.7 dB. A copy of ``jdb_chest_update`` that ignored the restart failed the comparison
with the model from the first symbol.

A fourth run (``+retire=1``) holds a restart symbol in the tracking gear, runs the passes
past the age limit and then moves the symbol count on by 2^15, so that the restart symbol
reads as ahead of every entry. The store must follow the model, and from the second pass
after the jump no pilot may restart its entry. Without the retirement every pilot after
the jump restarted its entry (24,815 mismatches).

A fifth run (``+skip=1``) drives a skip as the loop does after a clock step. The skip opens
20 cycles into the pass of the fit symbol, one skipped pass lies at the catch-up's own
restart symbol, and the skip closes one pass before the final restart symbol. The windows
of the four skipped passes carry -25 dB of interference. The store must follow the model,
every entry must keep its value through the skipped passes, and after the skip a pilot
must restart its entry exactly when the symbol before the fit wrote it last or it is past
the age limit. A later restart symbol must restart again. With an age limit of 24, 1,035
pilots restarted their entries (the continuous pilots and one scattered-pilot phase) and
none aged out. With an age limit of 6, 3,879 entries aged out over the skip. The skipped
passes report their MER (22.75 dB against 43.50 dB before the skip), which shows that the
interference is there to be kept out. In a third leg a rate restart two symbols before the
fit restarts the entries of those two symbols, so 1,939 pilots of the skipped passes meet
an entry that holds one pilot and a noise word of 0, which each pass writes back as it
was. A copy of ``jdb_chest_update`` that ignored the skip failed with 186,889 errors, and
a copy of ``jdb_chest`` that restarted nothing at the skip's restart symbol with 80,392.

``make test-eq`` checks the equalizer's
value and reliability against double precision (within one LSB and one step) and the
``last`` flag with the top subcarriers excluded.
