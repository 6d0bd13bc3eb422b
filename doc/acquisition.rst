Acquisition, window and FFT input
=================================

Each channel finds its symbols with a prefix autocorrelation (``jdb_acq``), cuts FFT windows at a fixed schedule (``jdb_window``) and buffers them (``jdb_fft_inbuf``) until the shared scheduler (``jdb_fft_sched``) feeds them to the FFT. All four work on the derotator output, and all positions are sample counts: the number of derotator output samples since the channel reset, 24 bits wide and wrapping. The first sample after a channel reset has count 0. The acquisition and the window keep their own counters of the same stream, so their counts agree.

Correlator
----------

While the channel is in search, every sample is rounded to 12-bit I and Q (divided by 16, rounded, clipped to ±2,047) and written to two cascaded delay lines of 4,096 samples. Each line is a single-port RAM of 2,048 words holding two samples, read once and rewritten once per pair, so one pair can complete every second cycle. For every sample we form

* ``p4[n] = x[n] conj(x[n-4096])`` and ``p8[n] = x[n] conj(x[n-8192])``, rounded to 16 bits (product divided by 2^8),
* ``e[n] = |x[n]|^2``, rounded the same way,

and sum each over a moving window of the last W samples. The term leaving the window is read back from a product delay line (512 words of two samples). The sums ``P4``, ``P8`` and ``R`` are 26 bits wide. W is even and lies between 32 and 1,024.

A window is full once W samples have entered it since the last restart and the lag's delay line held real samples for all of them. For lag 4,096 that needs 4,096 + W samples of search, for lag 8,192 it needs 8,192 + W. Outside search the correlator is idle and its delay lines refill on the next entry.

Metric and threshold
--------------------

A sample qualifies for a lag when that lag's window is full and

   |P| / R  >=  acq_threshold / 2^16.

The comparison is made without a divide, on sums scaled down by the window length. The correlator passes each sample's sums with their scale s = ceil(log2 W) (7 for the blind window of 128, 10 for 1,024), and we take ``P' = P >> s`` and ``R' = R >> s`` (16 bits each). The sample qualifies when ``|P'|^2 >= floor(acq_threshold R' / 2^16)^2``. Because the scale follows W, the scaled sums are close to the mean product and keep the same resolution for every window. At an input level near -15 dBFS RMS, R' is about 550. The scale travels with the sums through the pipeline, so samples that were summed before a restart are still scaled for their own window.

The reported metric is |P|/R in units of 2^-16, saturated at 65,535, where P and R are summed over the confirmed peaks (see below). It comes from the vectoring CORDIC's magnitude of the summed P, shifted down to 18 bits, and the reciprocal of the summed R.

Blind search
------------

With ``blind`` set, the window is 128 samples and both lags are watched at once. Each lag looks for runs of qualifying samples. A run starts once 64 samples in a row qualify after a full but non-qualifying sample, and it ends at the next sample that does not qualify. Over 128 samples plain data clears a threshold of 0.25 now and then, but only for a few samples at a time, while a prefix holds the metric up for 160 samples or more even when the roll-off equals the prefix. The non-qualifying sample in front matters when the channel leaves reset just before a prefix. The window then fills in the middle of a peak, and a run started there would be cut short.

A run is timed by its middle, the mean of its first and last sample counts. With a long roll-off the metric rises and falls slowly, and either edge alone jitters by up to 35 samples, which is more than the snap tolerance. The middle jitters by about 20 samples. After a run ends, the lag starts no new run for N/2 samples (2,048 or 4,096), so the ragged tail of one peak counts once. Before the first run, every qualifying sample outside a run restarts that hold, so the tail of a peak cut by the fill cannot start a run either.

The spacing between the middles of two successive runs of a lag, less the lag, is compared with each of the first ``cand_count`` entries of ``cand_prefix`` (one per cycle), and the nearest is taken if it lies within 32 samples. If it misses and the lag has seen three runs, the spacing to the run before the last is tried the same way, so a single false run between two true ones costs no symbol. The first lag to snap sets the mode and prefix. Lag 4,096 wins if both snap in the same cycle.

With ``blind`` clear, the search skips this step and takes the mode and prefix from the bank configuration that the next symbol will use.

Boundary placement
------------------

The correlator then restarts with the refine window

   W = L - rolloff, clamped to 48 when the roll-off leaves fewer than 48 samples, to 1,024 at most, and rounded down to even.

With this window the correlation is complete exactly when the window ends on a symbol's last sample. We take the running maximum of the score ``|P'|^2 - R'^2`` over a segment of samples. The score stays flat where the sample energy changes, which |P| alone does not, so short windows still peak at the end of the clean prefix. Only samples that qualify and reach |P|/R >= 1/2 (``|P'|^2 >= R'^2 / 4``) take part. Inside a tapered prefix the sample energy falls to about half, and there the score of plain data, whose R' is small, can beat a true peak whose metric is below 0.9. Over 48 samples data alone reaches 1/2 only about once in 100,000 samples.

The first segment starts at the first full-window sample and is N + L samples long. Each later segment runs from 64 samples before the expected next peak to 32 samples after it. A segment that ran on from the last peak would include that peak's falling edge, and with noise the edge can outscore the next peak. The 48-sample minimum is a compromise for a roll-off equal to the prefix. A 32-sample window sits on the flat top of the taper and its peak slides up to 40 samples early, while a 64-sample window starts to come out late.

If no sample of a segment takes part, the segment fails and the search restarts from the beginning. The expected position of the next peak is the current estimate plus N + L. A peak within ±32 samples of it is consistent, and it moves the estimate halfway towards itself, so the estimate is the mean of the first two peaks and a running average after that. The peak jitters by up to about 30 samples at 17 dB, almost all early, because the roll-off flattens the early side of the score. The search is accepted once ``acq_confirm`` consecutive peaks are consistent (the first peak counts as one, and 0 is taken as 1). After a blind hit the two runs already show one symbol period, so they count as one of the confirmations and the refine pass needs ``acq_confirm - 1`` peaks (at least one).

P and R are summed over the consistent peaks of the accepted run, up to 15 of them, and the angle and metric are taken from the sums. With the roll-off equal to the prefix, the angle of a single 48-sample peak at 17 dB has an RMS error of about 250 of 2^16, and two peaks bring that below 200. The CORDIC takes the summed P shifted right by s - 2 + ceil(log2 of the number of peaks), which fits 18 bits. On acceptance, ``o_found`` pulses with:

.. list-table:: Acquisition result
   :header-rows: 1

   * - Field
     - Value
   * - ``mode``, ``prefix``
     - found, or programmed with blind search off
   * - ``boundary``
     - count of the estimated peak sample plus one, the first sample of the next symbol's prefix, less one sample of lead
   * - ``cfo_angle``
     - angle of the summed P, a full turn being 2^16, so the fractional carrier offset is ``cfo_angle / 2^16`` subcarriers
   * - ``metric``
     - |P|/R of the sums, in units of 2^-16

``o_mismatch`` pulses with ``o_found`` when the mode or prefix differs from the bank configuration that the next symbol will use. The channel then stays in search and the acquisition searches again.

A late boundary would put the window into the next symbol, and an early one only moves it deeper into the prefix. Because the roll-off tapers the start of the prefix, the top of the peak is nearly flat there and the estimate tends to come out early. The exception is a roll-off equal to the prefix, where the 48-sample window lies on the taper and the estimate scatters by about ±6 samples. The boundary is therefore reported one sample early (``BOUNDARY_LEAD``).

Search time
-----------

The search needs the fill (N + 128 samples), two runs (up to two symbols after the first full peak), the refine window and the refine segments. The refine pass cannot use the peak of the second run, because its window fills after that peak has passed, so its first peak comes one symbol later. With ``acq_confirm`` = 1 that is at most about 4.1 symbols for every mode and prefix, and each further refine peak adds one symbol.

At the reset values (threshold 0.25, three confirmations) the refine pass needs two peaks. The worst start is a prefix that begins right at the channel reset, as in the first case of the sweep below. Its peak arrives before the lag line is full, the next two peaks give the runs, and the refine peaks are the fourth and fifth, so the search ends about 5.01 symbols after the reset (the fifth peak, the 32 samples after it and the report). This is just over the five symbols of the acquisition budget, and the unit test allows six symbols for these cases.

.. list-table:: Acquisition unit test (``make test-frontend``)
   :header-rows: 1

   * - Mode, L, roll-off, offset
     - Search
     - Found after (symbols)
     - Boundary error
     - Angle error (of 2^16)
   * - 4K, 192, 0, +0.10
     - blind
     - 4.05
     - -1
     - 165
   * - 8K, 1,024, 128, -0.30
     - blind
     - 3.78
     - -4
     - -27
   * - 4K, 512, 64, +0.45
     - blind
     - 3.25
     - 0
     - -76
   * - 8K, 192, 192, -0.05
     - blind
     - 4.01
     - 1
     - -65
   * - 4K, 256, 0, +0.20
     - programmed
     - 2.00
     - 1
     - -48
   * - 8K, 768, 256, 0.00
     - blind
     - 3.29
     - -44
     - -68

These six cases use a threshold of 0.5 and one confirmation, and must finish within five symbols. The test then sweeps the start phase over whole symbols at the reset values for 4K with the 192-sample prefix (roll-off 64, and roll-off equal to the prefix) and with the 1,024-sample prefix, with a few 8K cases. Those 88 cases took 4.02 to 5.01 symbols. The worst boundary errors were 3 samples late and 23 samples early, and the worst angle error was 305 (roll-off equal to the prefix).

A case passes when the mode and prefix are right, ``o_mismatch`` is right, the boundary is at most 4 samples late and at most 2 samples plus a quarter of the clean prefix (L - rolloff) early (10 samples when the clean prefix is 32 samples or less), and the angle error is within ±400 of 2^16. With the roll-off equal to the prefix the angle is the weakest of these, with an RMS error near 200 over two peaks, so a few cases in a hundred can be expected to miss it with other random streams.

The stimulus is Gaussian symbol bodies at 17 dB SNR with a raised-cosine taper over the roll-off, and samples arrive about every second cycle with occasional back-to-back pairs.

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

The FFT advances every cycle and takes 4,096-sample blocks. A frame starts only at block position 0 and takes one block (4K) or two (8K). The scheduler decides at block position 4,092 and raises ``o_rd_start`` for the admitted channel at position 4,093, so the channel's sample 0 arrives at position 0. There is no admission while an 8K frame still has its second block to send. Otherwise the scheduler admits one channel round-robin, starting after the last channel granted, among those with ``i_chan_active``, ``i_frame_ready`` and ``i_bank_avail``. ``o_rd_start`` is also the admission that reserves the channel's symbol bank. Without an admission the block is a bubble (``o_fft_valid`` low, zero samples).

During a frame the channel's samples are forwarded as they arrive. ``o_fft_first`` marks sample 0, and ``o_fft_tag`` holds the head tag seen at admission. ``o_fft_cut`` is high in any cycle where the channel's ``o_rd_cut`` is high, and from the cycle in which the channel leaves ``i_chan_active`` (or its read data stops) to the end of the frame. In those cycles the sample is zero, so a frame always has its full length. The FFT never waits for a channel.

Admission is work conserving. The worst load is both channels in 8K at the 192-sample prefix, where frames take 97.7 % of cycles. A frame that becomes ready waits at most for the end of the current block and one frame of the other channel, 4,096 + 8,192 = 12,288 cycles, which is the bound the room rule assumes.

Verification
------------

``make -f dv/unit/frontend/test.mk test-frontend`` runs the acquisition test above with assertions on, from random initial state. The input buffer and scheduler have concurrent assertions (no overwrite of unread words, start only when ready, first sample at block position 0, one start at a time). The buffer and scheduler have no unit test of their own yet.
