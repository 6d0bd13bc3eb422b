Formal proofs
=============

We prove the control units that simulation covers worst with SymbiYosys at small sizes: the FIFO wrapper (``jdb_fifo``), the shared FFT scheduler (``jdb_fft_sched``), the FFT tag queue (``jdb_fft_tagq``), the symbol banks of the reorder (``jdb_reorder``), the table banks and commit of the map (``jdb_map``) and the stream register of the output (``jdb_out``). Each job reads the RTL through ``read_slang`` with ``SYNTHESIS`` and ``FORMAL`` defined, so the units' own simulation assertions are left out, and a harness in ``formal/`` drives the unit from free inputs, states what it assumes of the neighbours and holds the properties as immediate assertions of one expression. ``make formal`` runs every job with ``abc pdr``, which gives a full proof or a counterexample, plus one bounded job on the scheduler.

The same properties are written again as concurrent SVA, so every Verilator simulation with ``--assert`` checks them on real traffic. For the scheduler and the FIFO they are bound in from ``dv/unit/sched/``. For the other four units they sit at the end of the module.

Tracked tokens
--------------

Order, loss and duplication are shown with a tracked token. When a free input of the harness is high on a push, the harness records the pushed item and the number of items ahead of it. That count goes down on every pop, and when it reaches zero the item at the head must be the recorded one. Because the item and the moment are arbitrary, a lost, duplicated or reordered item fails the proof for some choice of them. Simulation has no free input, so the tag queue's SVA follow every tag instead, with one tracker more than the queue has entries.

FIFO
----

The FIFO is proved with 4-bit words at depths 4 and 3. Depth 3 is there because its pointers wrap before they overflow. Every input (push, pop, data and reset) is free after a first cycle in reset.

Scheduler
---------

The scheduler sees the FFT's block position on ``i_fft_in_count``, and a block is 4,096 cycles long, which no bounded check can cover many times over. The harness therefore drives the position from its own counter, which steps by one but may also jump forward to any position up to 4,091, just below the decision point (4,092). The real counter, stepping by one every cycle, is one of the runs the harness allows, so a property proved here holds for the real counter too. A block then costs as few as six steps. Frame length is checked in blocks: ``o_fft_valid`` may only change at position 0, a 4K frame must end after one block and an 8K frame after two. Together these give exactly N valid cycles per frame in real time.

The progress bound is stated in decisions. A channel that is active, ready and has a bank at every decision is admitted within four decisions, because it can lose at most one decision to an 8K frame's second block, one to the other channel and one more to that frame's second block.

FFT tag queue
-------------

The tag queue is proved at depths 4 and 2 (the depth must be a power of two) with two channels and the full 52-bit tag. The harness assumes what the FFT guarantees: no pop when empty, no push into a full queue unless a pop is in the same cycle, and no cut without a frame entering or held.

The tracked tag must reach the head after every tag pushed before it and stay there until its pop. While it is at the head, ``o_tag`` must equal the recorded tag with its cut bit set if a cut came with its push or while it was the youngest tag and no push came with the cut. ``o_discard`` must be high exactly when its channel was discarded in any cycle from its push to now. A cut in the same cycle as a push belongs to the new frame, and a discard in the same cycle as a push marks the new frame too.

Symbol banks
------------

The reorder is proved at its own size (two banks, 4K and 8K frames). The bank RAM read ports are cut points with free data, so the proof holds for any bin values. The harness assumes that FFT frames do not overlap, that admissions come only with ``o_bank_avail``, and that pass 1 reads and ends only while it runs (from ``o_p1_start`` to ``i_p1_done``). Frames of the other channel, discarded frames, collisions and epoch changes all stay free.

The properties count the banks by state. Reservations plus banks filling or queued never exceed two, or three while a 4K bank in the last 64 beats of its fill is released early to a new admission, so the 2-bit reservation count neither wraps nor goes below zero. At most one bank fills and at most one is in its pass. The frame being written, the write port and a new reservation each point at a bank in the right state (filling, filling and free). The pass queue holds exactly the queued banks with a queued bank at its head, the sequencer is idle exactly when no bank is in its pass, and a read never meets a write of the same bank.

Table banks and commit
----------------------

The map is proved with every table read as a cut point (exclusion and coefficient RAM data, the expansion's and the pass-2 stream's table inputs), so the proof covers any table contents. The harness models the window as it is built: a window samples ``o_next_bank`` when it opens and raises ``i_sym_start`` with that bank in its tag one cycle later. It assumes the following of the neighbours:

* the global reset holds the channel in reset,
* windows open outside search, after the table sweep, and never in two consecutive cycles,
* a symbol done names a bank with a symbol started, and at most eight symbols are held,
* a table request is held until its ack and dropped after it, and a commit or cancel never overlaps a table request (the register block runs one access at a time),
* a cancel never comes in the cycle a window opens (prove task only; the cancel task allows it, see Limits).

A symbol holds its bank from the cycle its window opens until its ``i_sym_done``. The in-flight count of each bank must equal the harness count of started symbols, so it never goes negative or wraps. A symbol that starts on the shadow bank must apply the commit at that start. No table of a bank (scalars, CP list, reference and exclusion bits, exclusion and coefficient RAMs) is written while a symbol holds that bank, while it is the active bank or while ``o_next_bank`` points at it. The sweep after global reset is left out because no symbol can run then. Together these mean that a symbol reads exactly one bank from its first bin to its last, and that the old bank after a commit is written again only once it has drained.

Output register
---------------

The output is proved with the 128-entry beat store as a cut point, so its read data is free, while the skid FIFO and every pointer and count are real. The harness assumes that the equalizer never pushes into a full store. Both resets are free after the first cycle.

A beat on offer that is not taken keeps ``o_axis_tvalid``, ``o_axis_tdata``, ``o_axis_tlast`` and ``o_axis_tuser`` in the next cycle whatever ``i_chan_rst_n`` does. No new beat is offered in the cycle after a channel reset cycle, and a new beat is only offered while a beat pushed since the last channel reset is owed, so nothing from before the reset comes out after it.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Unit
     - Property
     - SVA
   * - ``jdb_fifo``
     - count never above depth, ``o_valid`` exactly when the count is non-zero, ``o_ready`` exactly when it is below depth, count follows push and pop
     - bound from ``dv/unit/sched/``
   * - ``jdb_fifo``
     - the tracked word comes out once, after every word pushed before it
     - bound from ``dv/unit/sched/``
   * - ``jdb_fft_sched``
     - at most one ``o_rd_start``, only at block position 4,093, only for a channel that was active, ready and had a bank at the decision
     - bound from ``dv/unit/sched/``
   * - ``jdb_fft_sched``
     - admission order: when both channels are eligible a channel passed over at an earlier decision is taken first, then a 4K frame before an 8K frame, then the one not granted last, and a decision with an eligible channel and no 8K second block always admits
     - bound from ``dv/unit/sched/``
   * - ``jdb_fft_sched``
     - no admission while an 8K frame has its second block to send
     - bound from ``dv/unit/sched/``
   * - ``jdb_fft_sched``
     - ``o_fft_first`` three cycles after each admission and only then, at block position 0, with the tag the channel showed at the decision
     - bound from ``dv/unit/sched/``
   * - ``jdb_fft_sched``
     - a frame lasts one block (4K) or two (8K) by its tag, and ``o_fft_valid`` changes only at block position 0
     - bound from ``dv/unit/sched/``
   * - ``jdb_fft_sched``
     - samples come from the admitted channel, cut samples and bubbles are zero, the cut flag follows ``i_rd_cut`` and stays high to the end of the frame once the channel leaves ``i_chan_active`` or its read data stops
     - bound from ``dv/unit/sched/``
   * - ``jdb_fft_sched``
     - a channel kept eligible is admitted within four decisions
     - bound from ``dv/unit/sched/``
   * - ``jdb_fft_tagq``
     - ``o_empty`` exactly when no tag is held, and the tracked tag reaches the head after every tag ahead of it
     - ``a_track_held``
   * - ``jdb_fft_tagq``
     - the tag at the head is the one pushed, with the cuts made while it was the youngest
     - ``a_track_order``
   * - ``jdb_fft_tagq``
     - ``o_discard`` at the head exactly when its channel was discarded since its push
     - ``a_track_discard``
   * - ``jdb_reorder``
     - reservations plus filling and queued banks never above two, three while a 4K bank is released early at the end of its fill
     - ``a_res_bound``
   * - ``jdb_reorder``
     - every bank in one of the four states, at most one filling and at most one in its pass
     - ``a_bank_state_known``, ``a_one_fill``, ``a_one_pass``
   * - ``jdb_reorder``
     - a new reservation takes a free bank, the frame and the write port use the filling bank, and a read never meets a write of the same bank
     - ``a_res_free_bank``, ``a_frame_in_fill_bank``, ``a_write_fill_bank``, ``a_read_pass_bank``
   * - ``jdb_reorder``
     - the pass queue holds exactly the queued banks, its head is queued, and the sequencer owns a bank in its pass exactly when it is not idle
     - ``a_queue_census``, ``a_queue_head_queued``, ``a_pass_owns_bank``, ``a_idle_no_pass_bank``
   * - ``jdb_map``
     - each in-flight count equals the number of symbols started on its bank and not done
     - ``a_count_no_underflow``, ``a_count_no_overflow``
   * - ``jdb_map``
     - a symbol tagged with the shadow bank applies the commit at its start
     - ``a_tag_from_next_bank``
   * - ``jdb_map``
     - no table write to the active bank, to the bank ``o_next_bank`` offers, or to a bank a symbol holds
     - ``a_active_never_written``, ``a_written_bank_drained``
   * - ``jdb_out``
     - a beat on offer and not taken holds its valid and data, also through a channel reset
     - ``a_stream_hold``
   * - ``jdb_out``
     - no new beat after a channel reset cycle, and a new beat only while a beat pushed since the reset is owed
     - ``a_no_load_in_chan_reset`` (no load in a channel reset cycle), ``a_load_owed``

In simulation the map's in-flight counts are checked by the two existing count assertions and by the control unit test's own model, and the window-open part of the map's hold rule is covered by ``o_next_bank``.

Results
-------

Times were measured with ``make -f formal/formal.mk formal``, which runs every job with a four-minute limit. A job that times out counts as failed, and so does one that ends in an error. A job listed in ``dv/known_failures.txt`` whose proof finds a counterexample is reported as ``XFAIL`` and does not fail the target.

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
     - 1 s
   * - ``jdb_fifo_depth3``
     - ``jdb_fifo_formal``, depth 3, 4-bit words
     - abc pdr
     - full proof
     - pass
     - under 1 s
   * - ``jdb_fft_sched_prove``
     - ``jdb_fft_sched_formal``, two channels, full tag and sample widths
     - abc pdr
     - full proof
     - pass
     - 2 s
   * - ``jdb_fft_sched_bmc``
     - the same harness
     - smtbmc bitwuzla
     - 40 steps from reset
     - pass
     - 7 s
   * - ``jdb_fft_tagq_depth4``
     - ``jdb_fft_tagq_formal``, depth 4, two channels, full tag
     - abc pdr
     - full proof
     - pass
     - 7 s
   * - ``jdb_fft_tagq_depth2``
     - ``jdb_fft_tagq_formal``, depth 2
     - abc pdr
     - full proof
     - pass
     - 1 s
   * - ``jdb_out_prove``
     - ``jdb_out_formal``, full size, beat store cut
     - abc pdr
     - full proof
     - pass
     - 8 s
   * - ``jdb_reorder_prove``
     - ``jdb_reorder_formal``, full size, bank RAMs cut
     - abc pdr
     - full proof
     - pass
     - under 1 s
   * - ``jdb_map_prove``
     - ``jdb_map_formal``, full size, table reads cut
     - abc pdr
     - full proof
     - pass
     - 2 s
   * - ``jdb_map_cancel``
     - the same harness with a cancel allowed when a window opens
     - abc pdr
     - full proof
     - pass
     - 1 s

The bounded scheduler job repeats the scheduler properties with another engine and reaches about six blocks. It adds no property of its own.

Planted faults
--------------

Every new SVA was seen to fire on a one-line fault planted in a copy of the sources, with the test named below. Verilator stops at the first failing assertion, so each fault is listed with the assertion that reported it. The product sources carry no switch for these faults.

.. list-table::
   :header-rows: 1

   * - Fault in the copy
     - Test
     - Assertion that fired
   * - ``jdb_fft_tagq``: a cut without a push marks the second youngest tag
     - ``make test-fft``
     - ``a_track_order``
   * - ``jdb_fft_tagq``: a discard no longer marks the tag at the head
     - ``make test-fft``
     - ``a_track_discard``
   * - ``jdb_fft_tagq``: a pop takes two off the count while more than one tag is held
     - ``make test-fft``
     - ``a_track_held``
   * - ``jdb_reorder``: a reservation is never given back
     - ``make test-tracking``
     - ``a_res_bound``
   * - ``jdb_reorder``: a bank taken for its pass gets an unused state code
     - ``make test-tracking``
     - ``a_bank_state_known``
   * - ``jdb_reorder``: a complete frame leaves its bank filling
     - ``make test-tracking``
     - ``a_one_fill``
   * - ``jdb_reorder``: a pass pop puts both banks in their pass
     - ``make test-tracking``
     - ``a_one_pass``
   * - ``jdb_reorder``: the frame is written to the other bank than the one reserved
     - ``make test-tracking``
     - ``a_frame_in_fill_bank``
   * - ``jdb_reorder``: a cut or stale frame is queued for its passes as well as freed
     - ``make test-tracking``
     - ``a_queue_census``
   * - ``jdb_reorder``: the pass queue is given the other bank number
     - ``make test-tracking``
     - ``a_queue_head_queued``
   * - ``jdb_reorder``: the pass bank is freed at the start of pass 2
     - ``make test-tracking``
     - ``a_pass_owns_bank``
   * - ``jdb_reorder``: the pass bank is never freed
     - ``make test-tracking``
     - ``a_idle_no_pass_bank``
   * - ``jdb_map``: the expansion writes its exclusion bits to the active bank
     - ``make test-control``
     - ``a_active_never_written``
   * - ``jdb_map``: the shadow lock ignores the in-flight count of the old bank
     - ``make test-control``
     - ``a_written_bank_drained``
   * - ``jdb_out``: the stream register loads during a channel reset
     - ``reset_under_traffic`` (small build)
     - ``a_no_load_in_chan_reset``
   * - ``jdb_out``: the skid queue answers only to the global reset
     - ``reset_under_traffic`` (small build)
     - ``a_load_owed``

Without a fault ``reset_under_traffic`` passes. The SVA for the output states the reset rule on the register's load, one cycle ahead of the stream, because the testbench's stream monitor stops the test on the new beat before a check on the stream itself would run.

Limits
------

The ``jdb_map_prove`` job assumes that a cancel never lands in the cycle a window opens, and the ``jdb_map_cancel`` job drops that assumption. Before the map handled this case, that job found a counterexample. The window samples ``o_next_bank`` while the commit is pending, the cancel cleared ``pending_r`` in the same cycle, and one cycle later the symbol started tagged with the shadow bank without the commit applying. In that start cycle the shadow was not yet locked by the in-flight count, so a table write accepted then changed a bank that the symbol used. The map now remembers such a cancel for one cycle (``cancel_late_r``), keeps the shadow locked in that cycle and lets a start on the shadow apply the commit, so the cancel is too late, as a cancel in the start cycle already is. Both map jobs pass.

The reorder, map and output harnesses read internal signals by hierarchical name and cut wires by name. A renamed signal stops its job at elaboration, which counts as a failure, and a renamed cut wire leaves the RAM or table in the model, which slows the proof but keeps it sound.

The input buffer (``jdb_fft_inbuf``) is not proved. Its 10,240-sample RAM and the room rule, which depends on the scheduler's admission bound, are left to the scheduler unit test. The scheduler proofs take every input as free, so they hold for any behaviour of the input buffers and of the reorder's bank availability. The reorder and map proofs say nothing about data values, because every RAM and table read is a cut point, and nothing about progress. The output proof does not cover the order of beats through the store, which is a plain RAM FIFO behind ``jdb_rf_1r1w``.
