Interface specification
=======================

Jindabyne-OFDM is a DOCSIS 3.1 downstream OFDM receiver core. It takes complex baseband samples at 409.6 Msps and delivers equalized subcarriers, one AXI4-Stream per channel, with 4K and 8K FFT modes and cyclic prefixes of 192 to 1,024 samples. Firmware programs it over one AXI4-Lite slave. This page specifies everything that can be seen at the ports and registers of ``jdb_rx_top``, closely enough to write a reference model and tests from it.

Builds
------

There are two builds from one source list (``rtl/jdb_rx.f``). The ``NUM_CHANNELS`` parameter of ``jdb_rx_top`` selects them.

.. list-table::
   :header-rows: 1

   * - Build
     - ``NUM_CHANNELS``
     - Notes
   * - Large
     - 2
     - two channels share one FFT
   * - Small
     - 1
     - one channel, same features, half the memories

Every per-channel port is an array with one element per channel. The channels are independent except for the FFT, which they share without ever waiting for each other. In the small build the page of channel 1 is unmapped.

Clocks and resets
-----------------

There is one clock, ``i_clk``, at 409.6 MHz. All ports are sampled and driven on its rising edge.

There are two reset scopes, both synchronous and active low.

.. list-table::
   :header-rows: 1

   * - Reset
     - Source
     - Clears
   * - Global
     - ``i_rst_n``
     - everything, including registers, tables, counters and the output registers
   * - Channel c
     - ``i_chan_rst_n[c]`` low, or the ``RESET`` bit of the channel's ``CHAN_RESET`` register
     - that channel's datapath, loops, lock, buffers, pending commit, in-flight counts, pattern phase, estimator store and output FIFO

A channel reset leaves the channel's registers and tables intact (they belong to the global scope) and bumps its epoch. The other channel, the FFT and the register block carry on. Resets are described in full under `Resets`_.

Ports
-----

.. list-table:: ``jdb_rx_top``
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - clock, 409.6 MHz
   * - ``i_rst_n``
     - in
     - 1
     - global reset, synchronous, active low
   * - ``i_chan_rst_n``
     - in
     - NUM_CHANNELS
     - channel resets, synchronous, active low
   * - ``i_sample_valid``
     - in
     - NUM_CHANNELS
     - input sample valid
   * - ``i_sample``
     - in
     - NUM_CHANNELS x 32
     - input sample (``iq16_t``: [15:0] I, [31:16] Q, signed)
   * - ``o_sample_ready``
     - out
     - NUM_CHANNELS
     - high while the channel is out of reset
   * - ``o_axis_tvalid``
     - out
     - NUM_CHANNELS
     - AXI4-Stream valid
   * - ``i_axis_tready``
     - in
     - NUM_CHANNELS
     - AXI4-Stream ready
   * - ``o_axis_tdata``
     - out
     - NUM_CHANNELS x 64
     - equalized subcarrier (see `Output stream`_)
   * - ``o_axis_tlast``
     - out
     - NUM_CHANNELS
     - last active subcarrier of a symbol
   * - ``o_axis_tuser``
     - out
     - NUM_CHANNELS x 16
     - symbol number
   * - ``i_axil_awvalid``, ``o_axil_awready``
     - in, out
     - 1, 1
     - AXI4-Lite write address handshake
   * - ``i_axil_awaddr``
     - in
     - 18
     - write byte address
   * - ``i_axil_awprot``
     - in
     - 3
     - ignored
   * - ``i_axil_wvalid``, ``o_axil_wready``
     - in, out
     - 1, 1
     - write data handshake
   * - ``i_axil_wdata``
     - in
     - 32
     - write data
   * - ``i_axil_wstrb``
     - in
     - 4
     - write strobes, must be all ones
   * - ``o_axil_bvalid``, ``i_axil_bready``
     - out, in
     - 1, 1
     - write response handshake
   * - ``o_axil_bresp``
     - out
     - 2
     - OKAY (0) or SLVERR (2)
   * - ``i_axil_arvalid``, ``o_axil_arready``
     - in, out
     - 1, 1
     - read address handshake
   * - ``i_axil_araddr``
     - in
     - 18
     - read byte address
   * - ``i_axil_arprot``
     - in
     - 3
     - ignored
   * - ``o_axil_rvalid``, ``i_axil_rready``
     - out, in
     - 1, 1
     - read data handshake
   * - ``o_axil_rdata``
     - out
     - 32
     - read data
   * - ``o_axil_rresp``
     - out
     - 2
     - OKAY (0) or SLVERR (2)
   * - ``o_irq``
     - out
     - 1
     - interrupt, level, active high

Input samples
-------------

Each channel takes one complex sample per cycle at most, as ``iq16_t`` (16-bit signed I in [15:0] and Q in [31:16]) at a nominal 409.6 Msps, twice the 204.8 Msps OFDM rate and clocked from the modem's free-running crystal. A sample is accepted in a cycle where ``i_sample_valid`` and ``o_sample_ready`` are both high.

The crystal may step instantly by up to 20 ppm while a channel is in the tracking gear (from ``GEAR_COUNT`` fits after lock). The channel then holds its lock and loses no symbol. Counting from the symbol in which the step falls, the timing error at the FFT input is back within its limit of 0.02 sample rms from the fifth symbol after it at 8K and from the sixth at 4K, and the MER is back within 0.5 dB of the ideal receiver one scattered-pilot period later. Both figures are taken over the symbols up to the next step. The count follows from the timing loop. A loop correction reaches the resampler two 8K or three 4K symbols after the symbol it was measured on, and the step can fall anywhere in a symbol, so the loop needs the two whole symbols after it to measure the new rate. The symbols from the one in which the step falls until one scattered-pilot period after the recovery count are held to no MER bound, because the windows up to the first landing carry the old rate's inter-carrier interference. The counts hold for a step that moves the windows by more than 1/16 sample per symbol (about 6.8 ppm at 8K with the 1,024-sample prefix and 14.6 ppm at 4K with the 192-sample prefix). A smaller step is followed by the timing loop's normal gains, with lock held and no symbol lost but no recovery count.

``o_sample_ready`` is the channel's reset, registered. It is high in a cycle exactly when the channel was not held in reset in the cycle before, as `Resets`_ defines cycle by cycle. A sample accepted in the first cycle of a reset is lost with the rest of the datapath. Outside resets ``o_sample_ready`` stays high, so the source never waits. Gaps in ``i_sample_valid`` are allowed. The window and FFT input buffer treat a gap long enough to starve a frame as an underrun (see `Errors and counters`_).

Output stream
-------------

Each channel is an AXI4-Stream master with a 64-bit ``tdata``, ``tlast`` and a 16-bit ``tuser``. The stream follows the AXI4-Stream rules: once ``tvalid`` is high, it and the beat stay unchanged until ``tready`` is sampled high.

.. list-table:: Beat format
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - I
     - ``tdata[15:0]``
     - equalized in-phase value, signed Q3.12 (1.0 = 4,096)
   * - Q
     - ``tdata[31:16]``
     - equalized quadrature value, signed Q3.12
   * - Reliability
     - ``tdata[39:32]``
     - 10·log10(\|H\|²/σ²) in 0.25 dB steps, saturated to 0..255
   * - Index
     - ``tdata[52:40]``
     - subcarrier index k
   * - Type
     - ``tdata[54:53]``
     - 0 data, 1 PLC, 2 continuous pilot, 3 scattered pilot
   * - Zero
     - ``tdata[63:55]``
     - always 0
   * - Symbol
     - ``tuser[15:0]``
     - symbol number
   * - Last
     - ``tlast``
     - high on the last active subcarrier of the symbol

Values are in transmitter units, in which data cells have unit average power. A pilot therefore comes out near ±A, where A is its amplitude relative to the data RMS (see `Pilot references`_).

The reliability is the cell's SNR after equalization, 10·log10(\|H_k\|²/σ²), with H_k the channel at subcarrier k and σ² the noise variance of a data cell, both in transmitter units. One step is 0.25 dB, so 45 dB reads 180, and the field saturates at 255 (63.75 dB). The receiver takes σ² from the residuals of the pilots at the cell's own subcarrier (Channel estimator, equalizer and output page, Noise and MER). A cell whose subcarrier has no such estimate, such as a PLC cell, a data cell that no scattered pilot visits, or a cell whose pilots have not yet given one, takes σ² from a running mean of the estimates of the other subcarriers. The mean runs over the subcarriers that are not excluded and have an estimate, in ascending index order within a symbol and on from each symbol to the next (symbols that are not output included), and each of them moves it by 1/32 of the difference between its own estimate and the mean. The global reset and a reset of the channel clear the mean, and the first estimate after that loads it, so the field reads 0 only until then. On a link whose impairment is mainly white noise, with echoes inside the prefix, ``EST_AVG_TRACK`` = 3 and ``EST_NOISE_AVG`` = 3, and the estimator in the steady state (every data subcarrier that the scattered pilots visit has had 16 scattered-pilot updates in the tracking gear), the mean of the reliability over the data cells of a symbol must lie between 0.9 dB below and 0.6 dB above the mean of 10·log10(\|H_k\|²/σ²) over the same cells, and so must the mean over the PLC cells of a symbol. The reliability counts the noise that the receiver itself adds and the reference does not, which is why more of the range lies below. The Channel estimator, equalizer and output page derives the range.

Every active subcarrier of an output symbol is sent exactly once, in ascending index order, and excluded subcarriers are never sent. A symbol with N subcarriers and E of them excluded therefore gives N − E beats, of which only the last has ``tlast`` set. Only symbols whose pass 2 starts while the channel is in TRACK are output, and a symbol is either output whole or not at all. A channel reset ends the symbol being output after its offered beat. It is the one case in which a symbol is not output whole. ``tready`` can be held low for any time. The channel then stops reading its symbol banks, and once they are full, each later symbol that finds no room is dropped whole and counted once, in ``BANK_COLLISION`` when the FFT has taken it and no bank is free, or in ``WINDOW_DROP`` when the input buffer overflows first.

Symbols are numbered by the window: one up per symbol period it cuts, modulo 65,536, from 0 after a global or channel reset. The count runs on across loss of lock and re-acquisition, and a dropped symbol still uses its number, so ``tuser`` can skip numbers but never goes backwards.

The MER of the output's data cells must lie within 0.5 dB of the ideal receiver's on the same cells, and this MER target applies from the first output symbol. It holds for an input at 12 dB below full scale in total RMS, an interferer up to 25 dB above a data cell inside an exclusion band, echoes of -10 dB and weaker inside the prefix less the roll-off and the backoff, and the SNR of the received signal per data cell. It holds for ``EST_HALF`` of 2 or more, ``EST_AVG_TRACK`` of 3 and ``SP_PERIOD`` of 8 or less, and other estimator settings and patterns carry no figure.

Subcarriers
-----------

Subcarrier index k runs from 0 to N − 1 (N = 4,096 in 4K mode and 8,192 in 8K mode) and counts from the lowest frequency of the 204.8 MHz band. It is FFT bin (k + N/2) mod N, and the signed frequency of subcarrier k is f = k − N/2 subcarrier spacings. For example, in 4K mode, subcarrier 0 is bin 2,048 (f = −2,048), subcarrier 2,048 is bin 0 (DC) and subcarrier 4,095 is bin 2,047.

Each subcarrier of symbol m takes exactly one type, from the bank that the symbol's own tag carries, by this precedence:

.. list-table::
   :header-rows: 1

   * - Precedence
     - Type
     - Condition
   * - 1
     - excluded (never output)
     - bit k of the exclusion bitmap is 1
   * - 2
     - continuous pilot
     - k is one of the first ``CP_COUNT`` entries of the CP list
   * - 3
     - PLC
     - ``PLC_START`` ≤ k < ``PLC_START`` + ``PLC_WIDTH``
   * - 4
     - scattered pilot
     - (k − ``SP_OFFSET`` − ``SP_SHIFT``·j(m)) mod ``SP_SPACING`` = 0
   * - 5
     - data
     - otherwise

Here j(m) is the symbol's scattered-pilot pattern index, 0 to ``SP_PERIOD`` − 1. It follows the transmitter's own pattern counter, which the receiver cannot see, so the receiver finds it after lock from the pilot energy in each residue class modulo ``SP_SPACING``. From then on j advances by one per symbol number and wraps at ``SP_PERIOD`` of each symbol's bank. The pattern fields must satisfy 1 ≤ ``SP_SPACING``, ``SP_OFFSET`` < ``SP_SPACING``, ``SP_SHIFT`` < ``SP_SPACING`` and 1 ≤ ``SP_PERIOD``. ``SP_SPACING`` = 0 turns scattered pilots off. Tests must generate j(m) from the transmitter's symbol count with a random start.

The CP list must be ascending, with every entry below N. An entry that breaks the order is skipped by every unit that reads the list, which is the type stream (and with it the pilot lock and the estimator) and the pass-1 fit. The list is walked alongside the subcarriers and passes at most one entry per subcarrier, so the rule is kept as a position p that starts below subcarrier 0. An entry e above p is a continuous pilot and sets p to e. Any other entry is skipped and moves p on by one. For example, the lists 100, 90, 120 and 100, 100, 120 both give the pilots 100 and 120. The list 100, 100, 101 gives only 100, because the skipped repeat has moved p to 101.

Pilot references
----------------

Each pilot class has its own reference generator, an LFSR with a polynomial ``POLY``, a seed ``SEED`` and a length L = ``LENGTH`` (1 to 16). The state s holds L bits and equals ``SEED`` (masked to L bits) at subcarrier 0. One step computes

* feedback = XOR of the bits s[i] for which ``POLY`` bit i is set (i < L),
* s = ((s << 1) | feedback) masked to L bits.

The generator steps once per subcarrier from index 0, over every subcarrier whether it is a pilot or not. The reference bit of subcarrier k is bit L − 1 of the state after k steps, and the pilot value is (1 − 2·bit)·A. The amplitude A is the same for both classes and is programmed as its reciprocal: ``PILOT_GAIN`` holds 1/A as unsigned Q1.15 (A = 2 gives 0x4000, A = 1 gives 0x8000). A length of 0 gives reference bit 0 everywhere, and lengths above 16 act as 16.

Example: L = 4, ``POLY`` = 0x9 (bits 0 and 3), ``SEED`` = 0x1. The states for k = 0, 1, 2, 3, 4 are 0x1, 0x3, 0x7, 0xF, 0xE, so the reference bits are 0, 0, 0, 1, 1.

Channel states
--------------

A channel moves through five states, readable in ``STATE``.

.. list-table::
   :header-rows: 1

   * - Value
     - State
     - Meaning
   * - 0
     - SEARCH
     - no symbol boundary; acquisition correlates the input
   * - 1
     - COARSE
     - boundary and mode found, windows running
   * - 2
     - PILOT_LOCK
     - integer carrier offset trials on the continuous pilots
   * - 3
     - FILL
     - locked; scattered-pilot phase search, then estimator fill for at least one pattern period
   * - 4
     - TRACK
     - locked; every symbol is output

.. list-table:: Transitions
   :header-rows: 1

   * - From
     - To
     - When
   * - SEARCH
     - COARSE
     - acquisition finds a boundary with a mode and prefix that match the next bank (with ``BLIND`` = 1 the found mode and prefix must equal the bank's, else ``MODE_MISMATCH`` counts and the search goes on)
   * - COARSE
     - PILOT_LOCK
     - the first windowed symbol of the epoch completes pass 2
   * - PILOT_LOCK
     - FILL
     - lock declared (``LOCK`` event): the integer offset read zero for ``LOCK_CONFIRM`` symbols
   * - FILL
     - TRACK
     - ``SP_PERIOD`` symbols have completed pass 2 after the scattered-pilot phase was found, and ``SP_PERIOD`` symbols have completed pass 2 since the restart symbol, unless the next symbol is ``SP_PERIOD`` + 7 symbols after the epoch's first windowed symbol. The restart symbol is the first whose window runs with the loop's pulled-in resampler step and with every later single change of the step by 0.48 ppm (4K) or 0.24 ppm (8K) or more, and follows every window alignment step taken in FILL from windows that sat more than ``BACKOFF`` samples late, or more than the larger of ``BACKOFF`` and ``ROLLOFF``/16 samples early, of the aligned position (each margin at least one sample).
   * - PILOT_LOCK, FILL, TRACK
     - SEARCH
     - loss of lock, or a commit that changes ``MODE`` or ``PREFIX`` applies (``LOSS_OF_LOCK`` event in both cases)
   * - COARSE
     - SEARCH
     - a commit that changes ``MODE`` or ``PREFIX`` applies (no event)
   * - any
     - SEARCH
     - ``ENABLE`` = 0 (no event), or a channel reset

Every return to SEARCH from another state bumps the epoch and, once the running pass has ended, sweeps the estimator store invalid. Symbols already in flight carry the old epoch, so they are discarded and never written to the store or output. The lock symbol is the symbol whose pass 2 declared lock. It and every later symbol use the bank in their own tag, as always. The first output symbol is the first whose pass 2 starts in TRACK. The first output beat comes within ``SP_PERIOD`` + 16 symbol periods of the first input sample of the signal at an enabled channel.

A channel with ``ENABLE`` = 0 is idle. It stays in SEARCH with its acquisition stopped, so it finds nothing and, once the symbols in flight have ended, counts no event. ``NCO_FREQ`` then reads 0 and ``RESAMPLER_STEP`` reads 0x80000000 (a step of 2.0). Its input still accepts samples, and its registers and tables can be written. When ``ENABLE`` is set again, the search starts afresh from that state and the epoch is not stepped again.

The epoch is 4 bits and reads 1 after the global reset. It counts one up in the first cycle of every channel reset that starts while the channel is not already held in reset, whatever ``ENABLE`` is, so the new value can be read as soon as that reset ends, and at every return to SEARCH from another state. A channel reset that starts while another reset of the same channel (or the global reset) still holds the channel counts nothing.

Once a channel is locked, a loop correction computed from symbol s takes effect at the end of the window of symbol s + 3 in 4K mode and s + 2 in 8K mode, counted in the channel's own samples, or at the next window end if its fit comes back later. The output of a locked channel therefore does not depend on the other channel's load, resets or state. Before lock, integer corrections and the return to SEARCH take effect when pass 2 decides them, so acquisition time can vary with the FFT's load.

Tables, banks and commits
-------------------------

Everything that shapes a symbol lives in one table set:

* the bank scalars (FFT mode, prefix, roll-off, backoff, FFT scaling, CP count, scattered-pilot pattern, pilot gain, PLC, both LFSRs, estimator settings);
* the CP list, up to 128 ascending subcarrier indices, of which the first ``CP_COUNT`` are used;
* the exclusion bitmap, one bit per subcarrier, 8,192 bits, 1 = excluded (4K mode uses bits 0 to 4,095);
* the estimator coefficient table, 256 signed 18-bit entries laid out as the Channel estimator, equalizer and output page gives.

Each channel has two banks of the set, the active bank and the shadow bank. Firmware writes the shadow and commits it with a symbol number S. The window tags each symbol with a bank when the symbol starts, and every unit then uses the bank in that tag for the whole symbol. A commit therefore takes effect only at symbol boundaries, never part-way through a symbol.

Commit rules
~~~~~~~~~~~~

#. A commit applies at the first symbol to start whose number m satisfies m ≥ S in the modular sense ((m − S) mod 65,536 < 32,768). That symbol and every later one use the new bank, and the former active bank becomes the shadow.
#. A commit whose number has already passed applies at the next symbol to start and is late. A commit that is pending while the channel is in SEARCH applies at the first windowed symbol and is late as well. A commit is late exactly when it applies at a symbol whose number differs from S, or when it was pending at any time while the channel was in SEARCH (including the cycle it applies). A late commit sets ``LATE`` and counts in ``LATE_COMMIT``.
#. Every bank has an in-flight count. It counts one up when the window tags a symbol with the bank, and one down when that symbol's pass 2 ends or the symbol is freed without passes (cut or stale). A channel reset clears both counts, and frames discarded by that reset never count down.
#. The shadow is locked while a commit is pending, and after a commit has applied until the old bank's in-flight count is zero. A write to a locked shadow is dropped and answered with SLVERR. Reads of the shadow are always allowed.
#. A cancel withdraws a pending commit. Once the commit has applied, a cancel is ignored, ``APPLIED`` stays set and the shadow stays locked until the old bank has drained.
#. A new commit while one is pending replaces it (the new symbol number counts). A commit with nothing changed is allowed and swaps the banks as usual.
#. A commit waits while the map is still expanding the shadow's pilot references (``EXPAND_BUSY``). The expansion runs after every write to the CP list, ``CP_COUNT``, the CP LFSR fields or the exclusion bitmap, and ends within 1,500 cycles of the last such write for a list that keeps the ascending order. A commit held up past its symbol applies at a later symbol and is late by rule 2.
#. A commit that changes ``MODE`` or ``PREFIX`` makes the channel leave lock and re-acquire from the symbol where it applies (state SEARCH, epoch bumped, estimator store swept).
#. A commit or cancel written while its channel is in reset is ignored.

A commit is written as one write to ``COMMIT`` with the symbol number and the ``COMMIT`` bit. It reaches the channel in the cycle in which the write response is first offered, and only symbols that start after that cycle can take it.

For example, firmware writes a new exclusion bitmap while the channel tracks at symbol 1,000, then commits with S = 1,010. Symbols up to 1,009 use the old bank and 1,010 onward the new one, with ``LATE`` clear. ``SHADOW_LOCKED`` stays set until the last symbol tagged with the old bank (1,009) has left pass 2, and firmware can then write the new shadow, which holds the old tables.

Register map
------------

All registers are 32 bits wide at byte addresses. Address bits [17:16] select the page.

.. list-table:: Pages
   :header-rows: 1

   * - Base
     - Page
   * - 0x0_0000
     - global
   * - 0x1_0000
     - channel 0
   * - 0x2_0000
     - channel 1 (large build only)
   * - 0x3_0000
     - unmapped

Access rules:

* Bits [1:0] of the address are ignored.
* Every write must have ``wstrb`` = 0xF. Any other write is dropped and answered with SLVERR.
* An unmapped address reads 0 with SLVERR, and a write to it is dropped with SLVERR. This includes the reserved gaps inside a page, page 3 and, in the small build, page 2.
* A write to a read-only register is dropped with SLVERR.
* Reserved bits of a mapped register read 0 and ignore writes.
* Reads have no side effects.

Global page
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4A44_4231
     - identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x0001_0000
     - [31:16] major, [15:0] minor
   * - 0x008
     - ``NUM_CHANNELS``
     - RO
     - 2 or 1
     - [3:0] number of channels
   * - 0x00C
     - ``SCRATCH``
     - RW
     - 0
     - [31:0] free for software
   * - 0x010
     - ``IRQ_STATUS``
     - RO
     - 0
     - bit c: channel c has a pending interrupt that its ``INT_ENABLE`` passes
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - bit c: channel c may drive ``o_irq``, bits [31:NUM_CHANNELS] reserved

Channel page
~~~~~~~~~~~~

Offsets are from the channel's page base. The live settings (0x000 to 0x0FF) are used as written, from the cycle after the write. Their meaning belongs to the unit that uses them, and the loop gains are in the formats the Tracking page gives.

With scattered pilots on every 8th subcarrier or sparser, the reset values lock the 4K and 8K links without any live setting written. A fixed loop gain removes a larger share of the error per symbol the longer the symbol is, so the gains are set for the longest symbol (8K with the 1,024 prefix, 9,216 samples), where they remove half of a frequency error per symbol in the acquisition gear and a tenth in the tracking gear. Shorter symbols then track more slowly, at 4K with the 192 prefix with about half that bandwidth. ``LOCK_THRESHOLD`` must lie below the true trial's ratio to the mean of the 17 trials, which with pilots 6 dB above data is about 68 / (20 + 48 / ``SP_SPACING``) (2.6 at spacing 8, 2.1 at 4), less a margin for noise. The reset value of 2.0 serves spacings of 8 and more.

.. list-table:: Live settings
   :header-rows: 1

   * - Offset
     - Name
     - Fields (reset value)
   * - 0x000
     - ``CTRL``
     - [0] ``ENABLE`` (0), [1] ``BLIND`` (1), [2] ``COUPLE`` (0)
   * - 0x004
     - ``CHAN_RESET``
     - [0] ``RESET`` (0): 1 holds the channel in reset
   * - 0x008
     - ``ACQ``
     - [15:0] ``ACQ_THRESHOLD`` (0x4000), [19:16] ``ACQ_CONFIRM`` (3), [27:24] ``CAND_COUNT`` (5)
   * - 0x010 + 4·i, i = 0..7
     - ``CAND_PREFIX<i>``
     - [10:0] candidate prefix length in samples (192, 256, 512, 768, 1,024, 0, 0, 0)
   * - 0x030
     - ``CAR_GAIN_ACQ``
     - [15:0] ``KP`` (0), [31:16] ``KI`` (910), carrier loop, acquisition gear
   * - 0x034
     - ``CAR_GAIN_TRACK``
     - [15:0] ``KP`` (0), [31:16] ``KI`` (182), carrier loop, tracking gear
   * - 0x038
     - ``TIM_GAIN_ACQ``
     - [15:0] ``KP`` (9,830), [31:16] ``KI`` (9), timing loop, acquisition gear
   * - 0x03C
     - ``TIM_GAIN_TRACK``
     - [15:0] ``KP`` (5,243), [31:16] ``KI`` (4), timing loop, tracking gear
   * - 0x040
     - ``GEAR``
     - [7:0] ``GEAR_COUNT`` (16): symbols after lock before the tracking gear
   * - 0x044
     - ``COUPLE_RATIO``
     - [31:0] signed ratio of sample rate to center frequency (0)
   * - 0x048
     - ``LOCK``
     - [15:0] ``LOCK_THRESHOLD`` (0x2000), [19:16] ``LOCK_CONFIRM`` (2), [31:24] ``MAX_CORRECTIONS`` (4)
   * - 0x04C
     - ``LOSS``
     - [15:0] ``FIT_THRESHOLD`` (0x2000), [19:16] ``LOSS_COUNT`` (4)
   * - 0x050
     - ``MER_THRESHOLD``
     - [15:0] ``MER_THRESHOLD`` in quarter decibels (0), see `Symbol MER`_

.. list-table:: Commit, status, counters and interrupts
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x100
     - ``COMMIT``
     - RW
     - [15:0] ``SYMBOL``, [16] ``COMMIT``, [17] ``CANCEL``; bits 16 and 17 act on write and read 0, ``SYMBOL`` reads back the last value written (reset 0)
   * - 0x104
     - ``COMMIT_STATUS``
     - RO
     - [0] ``PENDING``, [1] ``APPLIED``, [2] ``LATE``, [3] ``SHADOW_LOCKED``, [4] ``ACTIVE_BANK``
   * - 0x110
     - ``STATE``
     - RO
     - [2:0] ``STATE``, [7:4] ``EPOCH``, [12:8] ``INT_OFFSET`` (signed), [24:16] ``SP_PHASE`` (reset 0, then the pattern phase last found)
   * - 0x114
     - ``ACQ_RESULT``
     - RO
     - [10:0] ``PREFIX``, [16] ``MODE``
   * - 0x118
     - ``ACQ_BOUNDARY``
     - RO
     - [23:0] boundary sample count
   * - 0x11C
     - ``ACQ_CFO``
     - RO
     - [15:0] ``CFO_ANGLE`` (signed, 2^16 = one turn), [31:16] ``METRIC``
   * - 0x120
     - ``NCO_FREQ``
     - RO
     - [31:0] signed NCO frequency
   * - 0x124
     - ``RESAMPLER_STEP``
     - RO
     - [31:0] resampler step, Q2.30
   * - 0x128
     - ``MER``
     - RO
     - [15:0] MER of the last output symbol in quarter decibels (reset 0), see `Symbol MER`_
   * - 0x12C
     - ``FIT_PHASE``
     - RO
     - [31:0] unwrapped common phase (2^32 = one turn)
   * - 0x130
     - ``FIT_DELAY``
     - RO
     - [31:0] tracked delay (phase slope), signed OFDM samples Q13.19, wrapping modulo 8,192 samples
   * - 0x134
     - ``WINDOW_ALIGN``
     - RO
     - [31:0] total shift that the window alignment has given the resampler since lock, signed OFDM samples Q12.20 (±2,048), positive when the windows moved earlier (0 outside FILL and TRACK)
   * - 0x140 + 4·e, e = 0..11
     - counters
     - RW
     - [31:0] event count (see `Errors and counters`_)
   * - 0x180
     - ``INT_STATUS``
     - W1C
     - bit e: event e has happened since the bit was last cleared
   * - 0x184
     - ``INT_ENABLE``
     - RW
     - bit e: event e can interrupt (reset 0)

``COMMIT_STATUS`` fields: ``PENDING`` is set from the commit until it applies or is cancelled. ``APPLIED`` and ``LATE`` describe the last commit and are cleared by the next commit. ``SHADOW_LOCKED`` is set while shadow writes are refused. ``ACTIVE_BANK`` is the bank that the next symbol without a commit uses. ``PENDING``, ``APPLIED`` and ``LATE`` read 0 after a global or channel reset, and ``SHADOW_LOCKED`` clears with the counts. ``ACTIVE_BANK`` is 0 after a global reset and keeps its value through a channel reset.

Shadow bank
~~~~~~~~~~~

Offsets 0x0400 to 0x3FFF reach the shadow bank of the channel's map over the table bus. A write takes effect within 4 cycles of its acceptance at the map, and is answered after it. A read of a table whose bank still holds symbols in flight waits for a cycle in which the datapath leaves that table free, at most one symbol.

.. list-table:: Bank scalars
   :header-rows: 1

   * - Offset
     - Name
     - Fields (reset value)
   * - 0x400
     - ``MODE``
     - [0] ``MODE``: 0 4K, 1 8K (0)
   * - 0x404
     - ``PREFIX``
     - [10:0] prefix length in samples (192)
   * - 0x408
     - ``ROLLOFF``
     - [10:0] roll-off length in samples (0)
   * - 0x40C
     - ``BACKOFF``
     - [10:0] window backoff in samples (0)
   * - 0x410
     - ``SCALE``
     - [12:0] FFT scaling schedule (0x1FFF), bit meaning in the Shared FFT page
   * - 0x414
     - ``CP_COUNT``
     - [7:0] number of CP list entries used, 0 to 128 (0)
   * - 0x418
     - ``SP_PATTERN``
     - [8:0] ``SP_SPACING`` (128), [23:16] ``SP_SHIFT`` (1)
   * - 0x41C
     - ``SP_PHASE``
     - [8:0] ``SP_OFFSET`` (0), [24:16] ``SP_PERIOD`` (128)
   * - 0x420
     - ``PILOT_GAIN``
     - [15:0] 1/A, unsigned Q1.15 (0x4000)
   * - 0x424
     - ``PLC``
     - [12:0] ``PLC_START`` (0), [23:16] ``PLC_WIDTH`` (0)
   * - 0x428
     - ``CP_LFSR_POLY``
     - [15:0] (0)
   * - 0x42C
     - ``CP_LFSR_SEED``
     - [15:0] (0)
   * - 0x430
     - ``CP_LFSR_LENGTH``
     - [4:0] (0)
   * - 0x434
     - ``SP_LFSR_POLY``
     - [15:0] (0)
   * - 0x438
     - ``SP_LFSR_SEED``
     - [15:0] (0)
   * - 0x43C
     - ``SP_LFSR_LENGTH``
     - [4:0] (0)
   * - 0x440
     - ``EST``
     - [3:0] ``EST_HALF`` (0), [7:4] ``EST_AVG_ACQ`` (0), [11:8] ``EST_AVG_TRACK`` (0), [15:12] ``EST_NOISE_AVG`` (0), meanings in the Channel estimator, equalizer and output page
   * - 0x444
     - ``EST_AGE_LIMIT``
     - [15:0] age limit in symbols (0)
   * - 0x4FC
     - ``TABLE_STATUS``
     - RO: [0] ``EXPAND_BUSY``, [1] ``INIT_BUSY`` (clearing the tables after a global reset)

.. list-table:: Tables
   :header-rows: 1

   * - Offset
     - Name
     - Entries
     - Fields (reset value 0)
   * - 0x0800 + 4·i
     - ``CP_LIST<i>``
     - 128
     - [12:0] subcarrier index; read only: [16] reference bit, [17] excluded (valid while ``EXPAND_BUSY`` = 0, free for skipped entries and for entries at or above ``CP_COUNT``)
   * - 0x1000 + 4·w
     - ``EXCL<w>``
     - 256
     - bit b = subcarrier 32·w + b, 1 = excluded
   * - 0x2000 + 4·i
     - ``COEF<i>``
     - 256
     - [17:0] signed coefficient; reads return it sign-extended to 32 bits

Addresses 0x0400 to 0x3FFF not listed here are unmapped. The shadow tables of bank b read as the bank's own contents, so after a commit the shadow shows the tables that were active before it.

Resets
------

The global reset sets every register and table to the reset value given in the tables above (tables to zero, counters to zero, interrupt status clear), both channels to SEARCH with bank 0 active. The tables are cleared by a sweep of 256 cycles after the global reset ends. Every access to offsets 0x0400 to 0x3FFF during the sweep, the bank scalars and ``TABLE_STATUS`` included, is answered once the sweep ends, so ``INIT_BUSY`` reads 0.

A channel is held in reset in every cycle in which ``i_rst_n`` is low, ``i_chan_rst_n[c]`` is low or its ``RESET`` bit is 1. The ``RESET`` bit takes a written value in the cycle in which the response to the write is first offered (``bvalid`` first high), the same cycle in which a commit reaches the channel. ``o_sample_ready`` is high in cycle n + 1 exactly when the channel is not held in cycle n. Around a register channel reset, with the response to the write of 1 first offered in cycle S and the response to the write of 0 in cycle E, this gives:

.. list-table::
   :header-rows: 1

   * - Cycle
     - ``RESET``
     - ``o_sample_ready``
     - A sample offered in the cycle
   * - S − 1
     - 0
     - 1
     - accepted
   * - S
     - 1
     - 1
     - accepted and lost with the datapath
   * - S + 1 to E − 1
     - 1
     - 0
     - refused
   * - E
     - 0
     - 0
     - refused
   * - E + 1
     - 0
     - 1
     - accepted

The channel reset port works the same way, with the cycles in which ``i_chan_rst_n[c]`` is sampled low in place of S to E − 1. For example, a port reset held low in cycles 100 to 139 makes ``o_sample_ready`` low in cycles 101 to 140, and a sample is accepted again in cycle 141. When resets overlap, the channel is held as long as any of them holds it.

A channel reset clears the channel's datapath, loops, lock, buffers, pending commit, in-flight counts, pattern phase, estimator store and output FIFO, and bumps its epoch in its first cycle. Configuration, tables, counters, interrupt status and the ``COMMIT`` register stay. While the channel is in reset its input accepts no sample and its output presents no new beat. A beat already offered (``tvalid`` high) stays offered with stable data until it is accepted, and only the global reset clears that final output register. The other channel, the FFT and the registers carry on without a stall.

No AXI4-Lite handshake is accepted while the global reset is asserted (all ready outputs low, ``bvalid`` and ``rvalid`` low). A channel reset has no effect on the AXI4-Lite slave, and accesses to the channel's page, including its tables, complete normally.

Symbol MER
----------

The block measures the MER of every output symbol from its pilots, so that firmware can watch the link without looking at the stream. The channel estimator compares each pilot's least-squares estimate with the time average held for that subcarrier, and the MER is the inverse of the pilots' mean noise, each pilot's noise taken over its own channel power and scaled to a data cell of unit power.

For symbol m, let P be its pilots (continuous and scattered, not excluded) whose estimator entry was fresh before the update, so that they had a residual (Channel estimator, equalizer and output page, Learning and aging). Then

   MER = 10·log10(g² · \|P\| / Σ σ_k² / \|h_k\|²), summed over the pilots k in P, where \|P\| is their number

with

* h_k the subcarrier's new time-averaged estimate,
* σ_k² = e_k · (1 − q_k) the noise of one pilot estimate, from the pilot's residual energy in this symbol e_k = \|H_ls − h_old\|² (clamped to 2^27 − 1 and raised to at least 1), with q_k = 1/m when the update was the m-th pilot of the entry's running mean and q_k = 2^−(a+1) otherwise, a being the averaging shift in use (``EST_AVG_ACQ`` or ``EST_AVG_TRACK``),
* g = ``PILOT_GAIN`` / 2^15, which is 1/A of the symbol's own bank.

The factor 1 − q_k removes the share of the residual that comes from the noise left in the time average h_old. A pilot estimate carries the noise of its cell divided by A, so the factor g² brings the ratio to the noise of a data cell. Each pilot's noise is divided by its own channel power because a data cell sees its noise divided by the power of its subcarrier after equalization. The sums are taken in the estimator's fixed-point units, and only their ratio matters. We use each symbol's own residuals rather than the per-subcarrier noise averages (which the equalizer uses for the reliability), so that a symbol hit by a noise burst shows in its own MER.

The result is unsigned, in quarter decibels, rounded, with negative values reading 0 and a range up to 16,383.75 dB. For example 44.25 dB reads 177 (0xB1). The logarithms use a 64-entry table, so the value is within one step (0.25 dB) of the formula evaluated on the fixed-point sums.

Only output symbols (those whose pass 2 starts in TRACK) update ``MER`` and meet the threshold. A symbol without any pilot in P has no MER, leaves the register unchanged and is never counted. The MER of a symbol is ready at the end of its pass 2, before its ``tlast`` beat is offered, and the register holds it until the next output symbol's MER is ready. ``MER`` reads 0 after a global reset and keeps its value through a channel reset.

``MER`` estimates the MER of the data cells, 10·log10(Σ\|X\|² / Σ\|Y − X\|²) over the data cells of the same symbol with X sent and Y output. On a link whose impairment is mainly white noise, at the recommended FFT schedules, with echoes of -10 dB and weaker inside the prefix, ``EST_AVG_TRACK`` of 3 and the estimator in the steady state (one scattered-pilot period after the first output symbol), the two agree within 1.5 dB for every symbol. On channels with deeper fades the register follows the few pilots in them, and single symbols can differ by several decibels. The register sees little of the error that the receiver itself adds, which is why they can differ.

Every output symbol whose MER is below ``MER_THRESHOLD`` (compared as unsigned quarter decibels, strictly below) counts one in the ``MER_LOW`` counter. ``MER_THRESHOLD`` is a live setting, so a new value applies to the first symbol whose MER is ready after the write. At its reset value of 0 nothing is ever counted. For example, with ``MER_THRESHOLD`` = 140 (35 dB) a symbol measured at 34.75 dB counts and one at 35.00 dB does not.

Errors and counters
-------------------

Every per-channel error drops whole symbols at most, never part of one. Each of the events below has a 32-bit counter at 0x140 + 4·e and an interrupt status bit e.

.. list-table::
   :header-rows: 1

   * - e
     - Counter
     - Counts
   * - 0
     - ``LOCK``
     - lock declared (PILOT_LOCK to FILL)
   * - 1
     - ``LOSS_OF_LOCK``
     - return to SEARCH from PILOT_LOCK, FILL or TRACK on loss of lock or a mode-changing commit
   * - 2
     - ``WINDOW_DROP``
     - symbol dropped because the FFT input buffer had no room (input buffer overflow)
   * - 3
     - ``FRAME_CUT``
     - symbol dropped because its frame was cut (input underrun)
   * - 4
     - ``BANK_COLLISION``
     - symbol dropped because no symbol bank was free under backpressure
   * - 5
     - ``FFT_SATURATION``
     - symbol in which the FFT saturated
   * - 6
     - ``LATE_COMMIT``
     - commit applied late
   * - 7
     - ``MODE_MISMATCH``
     - acquisition found a mode or prefix other than the next bank's
   * - 8
     - ``SYMBOL_OUT``
     - symbol output whole (counted at its ``tlast`` beat)
   * - 9
     - ``INT_CORRECTION``
     - integer carrier offset correction applied
   * - 10
     - ``ACQ_FOUND``
     - acquisition found a boundary
   * - 11
     - ``MER_LOW``
     - output symbol whose MER is below ``MER_THRESHOLD``

Counters are read-only in effect and clear on write: any write with full strobes sets the counter to zero. An event in the same cycle as the clearing write is counted, so the counter then reads 1. A counter saturates at 0xFFFF_FFFF. Counters keep their values through a channel reset.

Interrupts
----------

``INT_STATUS`` bit e is set by event e whether or not it is enabled, and cleared by writing 1 to it. An event in the same cycle as the clearing write leaves the bit set. ``MER_LOW`` (bit 11) is the exception. Its bit is set only by the event that takes the ``MER_LOW`` counter to 1, which is the first low symbol after a global reset or after the counter was cleared, so a link that stays poor interrupts once and not at every symbol. Firmware re-arms it by clearing the counter. A channel interrupts when any bit is set in both ``INT_STATUS`` and ``INT_ENABLE``, which shows in the global ``IRQ_STATUS``. ``o_irq`` is high while ``IRQ_STATUS`` and ``IRQ_ENABLE`` share a set bit. It is a registered level. It rises two cycles after the event (for ``SYMBOL_OUT``, the cycle in which the ``tlast`` beat is taken) and falls in the cycle after the response to the clearing write is first offered.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - AXI4-Lite read and write ready to execute in the same cycle
     - The write executes first, then the read, which sees the written value. AW and W can arrive in either order, and the slave takes one write and one read at a time.
   * - Shadow write while a commit is pending or the old bank drains
     - Write dropped, SLVERR.
   * - Shadow read while the shadow is locked
     - Allowed, returns the shadow contents.
   * - Commit and cancel in one write
     - The cancel acts on the pending commit, and no new commit is made.
   * - Cancel in the cycle the commit applies
     - The commit applies and the cancel is ignored.
   * - Cancel in the cycle a window takes the committed bank
     - The commit applies at that window's symbol and the cancel is ignored.
   * - Commit whose symbol is the lock symbol
     - The lock symbol uses the new bank, since it is tagged at its start. Lock is not disturbed unless the commit changes ``MODE`` or ``PREFIX``, in which case the channel returns to SEARCH at that symbol.
   * - Commit and mode-changing application while in FILL
     - The channel returns to SEARCH; the fill count starts again after the next lock.
   * - Channel reset during an AXI4-Lite access to that channel
     - The access completes normally. Registers and tables are in the global scope.
   * - Channel reset while a commit is pending or the old bank drains
     - The commit is dropped, the counts clear and the shadow unlocks. ``ACTIVE_BANK`` keeps its value.
   * - Event and clearing write of its counter or status bit in one cycle
     - The event is kept (counter reads 1, status bit stays set).
   * - Shadow write and a running pilot-reference expansion
     - The write is accepted and the expansion starts again.
   * - First AXI4-Lite access in the cycle after the global reset ends
     - Accepted normally (a table access is answered after ``INIT_BUSY`` clears).
   * - First AXI4-Lite access in the cycle after a channel reset ends
     - Accepted normally; it is unaffected by the channel reset in any case.
   * - First sample in the cycle after a reset ends
     - Not accepted; ``o_sample_ready`` rises in the second cycle after the reset ends.
   * - Two channels' streams
     - Independent. Neither stalls or alters the other, in any state of either.
