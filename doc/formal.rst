Formal proofs
=============

The FIFO wrapper (``jdb_fifo``) and the shared FFT scheduler (``jdb_fft_sched``) are proved with SymbiYosys at small sizes. Each job reads the RTL through ``read_slang`` with ``SYNTHESIS`` and ``FORMAL`` defined, so the units' own simulation assertions are left out, and a harness in ``formal/`` drives the unit from free inputs and holds the properties as immediate assertions. The same properties are written as concurrent SVA in ``dv/unit/sched/`` and bound into both units in the scheduler unit test (``make -f dv/unit/sched/test.mk test-sched``), so simulation checks them on real traffic as well.

FIFO
----

The FIFO is proved with 4-bit words at depths 4 and 3. Depth 3 is there because its pointers wrap before they overflow. Every input (push, pop, data and reset) is free after a first cycle in reset.

Order is shown with a tracked word. When a free input ``i_pick`` is high on a push, the harness records the word and the number of words ahead of it. That count goes down on every pop, and the word popped when it reaches zero must be the recorded one. Because the word and the moment are arbitrary, a lost, duplicated or reordered word fails the proof for some choice of them.

Scheduler
---------

The scheduler sees the FFT's block position on ``i_fft_in_count``, and a block is 4,096 cycles long, which no bounded check can cover many times over. The harness therefore drives the position from its own counter, which steps by one but may also jump forward to any position up to 4,091, just below the decision point (4,092). The real counter, stepping by one every cycle, is one of the runs the harness allows, so a property proved here holds for the real counter too. A block then costs as few as six steps. Frame length is checked in blocks: ``o_fft_valid`` may only change at position 0, a 4K frame must end after one block and an 8K frame after two. Together these give exactly N valid cycles per frame in real time.

The progress bound is stated in decisions. A channel that is active, ready and has a bank at every decision is admitted within four decisions, because it can lose at most one decision to an 8K frame's second block, one to the other channel and one more to that frame's second block.

.. list-table:: Properties
   :header-rows: 1

   * - Unit
     - Property
   * - ``jdb_fifo``
     - count never above depth, ``o_valid`` exactly when the count is non-zero, ``o_ready`` exactly when it is below depth, count follows push and pop
   * - ``jdb_fifo``
     - the tracked word comes out once, after every word pushed before it
   * - ``jdb_fft_sched``
     - at most one ``o_rd_start``, only at block position 4,093, only for a channel that was active, ready and had a bank at the decision
   * - ``jdb_fft_sched``
     - round robin: when both channels are eligible the one not granted last is taken, and a decision with an eligible channel and no 8K second block always admits
   * - ``jdb_fft_sched``
     - no admission while an 8K frame has its second block to send
   * - ``jdb_fft_sched``
     - ``o_fft_first`` three cycles after each admission and only then, at block position 0, with the tag the channel showed at the decision
   * - ``jdb_fft_sched``
     - a frame lasts one block (4K) or two (8K) by its tag, and ``o_fft_valid`` changes only at block position 0
   * - ``jdb_fft_sched``
     - samples come from the admitted channel, cut samples and bubbles are zero, the cut flag follows ``i_rd_cut`` and stays high to the end of the frame once the channel leaves ``i_chan_active`` or its read data stops
   * - ``jdb_fft_sched``
     - a channel kept eligible is admitted within four decisions

Results
-------

Times were measured with ``make -f formal/formal.mk formal``, which runs every job with a four-minute limit. A job that times out counts as failed.

.. list-table:: Formal jobs
   :header-rows: 1

   * - Job
     - Harness and size
     - Engine
     - Depth
     - Result
     - Time
   * - ``jdb_fifo_depth4``
     - ``jdb_fifo_formal``, depth 4, 4-bit words
     - abc pdr
     - full proof
     - pass
     - 3 s
   * - ``jdb_fifo_depth3``
     - ``jdb_fifo_formal``, depth 3, 4-bit words
     - abc pdr
     - full proof
     - pass
     - 3 s
   * - ``jdb_fft_sched_prove``
     - ``jdb_fft_sched_formal``, two channels, full tag and sample widths
     - abc pdr
     - full proof
     - pass
     - 22 s
   * - ``jdb_fft_sched_bmc``
     - the same harness
     - smtbmc bitwuzla
     - 40 steps from reset
     - pass
     - 43 s

The bounded job repeats the scheduler properties with another engine and reaches about six blocks. It adds no property of its own.

Limits
------

The input buffer (``jdb_fft_inbuf``) is not proved. Its 10,240-sample RAM and the room rule, which depends on the scheduler's admission bound, are left to the scheduler unit test. The scheduler proofs take every input as free, so they hold for any behaviour of the input buffers and of the reorder's bank availability.
