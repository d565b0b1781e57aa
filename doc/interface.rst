Interface specification
=======================

Anahuac-TIADC sits between the sub-ADC outputs of an eight-way (by default)
time-interleaved converter and the digital downconverters. It corrects each
sub-ADC's offset, gain and sampling-time skew on the live stream with a fixed
latency of 12 word clocks, and it estimates those mismatches from the same
stream on fixed windows. This page specifies everything that is visible at the
ports and registers. The arithmetic behind the visible values is given in
:doc:`microarchitecture`, which is part of this specification.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Name
     - Default
     - Legal values
     - Meaning
   * - ``NUM_CH``
     - 8
     - 4, 8, 16
     - sub-ADC channels
   * - ``DATA_W``
     - 12
     - 10 to 14
     - input sample width, two's complement
   * - ``DIFF_TAPS``
     - 15
     - odd, 7 to 23
     - differentiator length

An illegal value stops elaboration. ``LANES`` (16), ``OUT_W`` (16) and
``LATENCY`` (12) are fixed constants of ``tic_pkg``.

Ports
-----

There is one clock, ``i_clk``, the 333.33 MHz word clock, and one synchronous
active-low reset, ``i_rst_n``. Every input is sampled on the rising edge of
``i_clk``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - word clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_valid``
     - in
     - 1
     - the word on ``i_data`` is valid
   * - ``i_data``
     - in
     - 16 x ``DATA_W``
     - samples, lane 0 in the least significant bits
   * - ``i_ovr``
     - in
     - 16
     - overrange flag per lane
   * - ``o_valid``
     - out
     - 1
     - ``i_valid`` delayed by 12 cycles
   * - ``o_data``
     - out
     - 16 x 16
     - corrected samples, lane 0 in the least significant bits
   * - ``o_ovr``
     - out
     - 16
     - ``i_ovr`` of a valid word delayed by 12 cycles
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``i_paddr``
     - in
     - 12
     - byte address
   * - ``i_pwdata``
     - in
     - 32
     - write data
   * - ``i_pstrb``
     - in
     - 4
     - byte strobes of a write
   * - ``i_pprot``
     - in
     - 3
     - accepted and ignored
   * - ``o_prdata``
     - out
     - 32
     - read data, zero outside the last cycle of a read
   * - ``o_pready``
     - out
     - 1
     - transfer completes in this cycle
   * - ``o_pslverr``
     - out
     - 1
     - error response, meaningful when ``o_pready`` is high
   * - ``o_irq``
     - out
     - 1
     - level interrupt, active high

Stream
------

The stream has no backpressure and the block never stalls. Lane ``l`` of word
``w`` is sample ``16w + l`` of the interleaved stream, so lane 0 is the earliest
sample of a word, and it belongs to channel ``l mod NUM_CH``.

A word presented in cycle ``t`` leaves on ``o_data`` in cycle ``t + 12``, in
every mode and for every parameter set. ``o_valid`` and ``o_ovr`` follow the
same delay. A word with ``i_valid`` low enters the datapath as sixteen zero
samples with no overrange flag. It still occupies its slot, so the valid words
on either side of it see zero samples as their neighbours. ``o_data`` of a word
with ``o_valid`` low carries no meaning. ``o_ovr`` is zero for such a word.

The output is the corrected sample on a 16-bit scale, so input full scale
maps to output full scale. In bypass mode ``o_data`` is exactly ``i_data``
shifted left by ``16 - DATA_W``. In frozen and tracking mode it is the
corrected value defined in :doc:`microarchitecture`, rounded to nearest and
saturated to the 16-bit range. With the coefficients fixed and no saturation,
every output sample is within 1 LSB of the double-precision correction of the
same input.

Reset
-----

All state of the block is in the one clock domain, so a reset always resets the
whole block. While ``i_rst_n`` is low, ``o_valid``, ``o_pready`` and ``o_irq``
are held low combinationally, so no word leaves and no APB transfer completes,
including in the first cycle of the reset. Words presented while ``i_rst_n`` is
low are not accepted: they enter the datapath as invalid words. The first word
and the first APB access (setup phase) are accepted in the first cycle after
``i_rst_n`` returns high, and the first window starts with that word.

A reset returns every register to its reset value, the mode to bypass, the
active bank and the loop state to zero (the identity set), and it discards an
apply or loop result that was pending. Words that were in the pipeline when
reset was asserted leave with ``o_valid`` low.

An APB transfer that overlaps a reset has no effect. A master that is not
reset with the block keeps such a transfer in its access phase, and that access
phase completes in the first cycle after the reset with ``o_pslverr`` high and
``o_prdata`` zero.

Coefficients
------------

Each channel has three coefficients. Firmware writes and reads them in the units
below. The clamp is the largest magnitude a foreground value may have and the
largest that the loops produce before the mean of gain and skew is removed.
The register field holds the value after mean removal, which can reach about
twice the clamp.

.. list-table::
   :header-rows: 1

   * - Coefficient
     - Unit
     - Clamp
     - Field
     - Correction range of the requirement
   * - offset
     - 2^-6 input LSB
     - ±4096 (±64 LSB)
     - 14 bits signed
     - ±64 LSB
   * - gain deviation ``G``, applied as ``1 + G``
     - 2^-18
     - ±15729 (±6%)
     - 16 bits signed
     - ±3%
   * - skew ``Δt``
     - 2^-16 sample period
     - ±1638 (±2.5%)
     - 13 bits signed
     - ±1%

Offset is subtracted from the input. A positive skew means the sub-ADC samples
late, and it is corrected by subtracting ``Δt`` times the derivative.

Gain and skew are corrected relative to the mean of the channels, because only
their spread causes spurs. A channel at +3% among channels at -3% needs a
correction of up to ``(2 - 2/NUM_CH)`` times 3%, and the skew correction must
also make up the differentiator's lowest in-band gain, which is why the clamps
exceed the requirement's ranges. Where a coefficient may move by no more than
1% of its range, the range is the requirement's: 1.28 LSB of offset (82 units),
0.06% of gain (157 units) and 0.02% of skew (13 units).

Modes
-----

.. list-table::
   :header-rows: 1

   * - Mode
     - Datapath
     - Loops
   * - bypass (0)
     - identity set for every word; the active bank is left alone
     - no update
   * - frozen (1)
     - active bank
     - no update
   * - tracking (2)
     - active bank
     - update from every eligible window

A mode write takes effect from the word presented in the cycle after the write
completes. Bypass is decided per word and travels with the word, so a change
into or out of bypass never changes the latency and never splits a word.

Windows and the swap
--------------------

The block divides time into windows of ``2^WIN_LOG2`` samples per channel,
that is ``2^WIN_LOG2 x NUM_CH / 16`` word cycles. The window counter counts
every clock cycle, valid or not, so windows keep time while the link is down.
The first cycle after reset starts a window. ``WIN_LOG2`` is sampled from the
WINDOW register in the cycle a window starts and holds for that window.

The word presented in the first cycle of a window is its first word. The active
bank can change only in that cycle, and the first word of the window and every
later word are corrected with the new bank, while every earlier word keeps the
set it was corrected with. Every word is thus corrected by exactly one set of
coefficients. The swap epoch counter (EPOCH) increments by one with every swap.

At each window start the swap is decided in this order:

1. An apply is pending. The active bank and the loop state take the foreground
   values, a pending loop result is discarded and the apply is no longer
   pending.
2. A loop result is pending, the mode is tracking, and since the loop engine
   started on that result the mode has been tracking in every cycle and no loop
   enable that was set when it started has been cleared. The active bank takes
   the rounded result and the loop state takes the full-precision result.
3. Otherwise nothing changes, and a pending loop result is discarded.

Loop results come from windows of live statistics, one window behind: the
statistics of window ``W`` are judged early in window ``W+1`` and the result
is swapped in at the start of window ``W+2``.

Loop engine start
-----------------

Let ``t0`` be the cycle in which the first word of window ``W+1`` is
presented at ``i_data``. The verdict on window ``W`` is made in cycle
``t0 + V``, and if the window is eligible the loop engine starts in cycle
``t0 + V + 1``. Both are fixed for a build, whatever the traffic, mode or
window length.

.. list-table::
   :header-rows: 1

   * - ``NUM_CH``
     - ``V``
   * - 4
     - 124
   * - 8
     - 196
   * - 16
     - 340

``V`` is ``2^(4 + log2(NUM_CH)) + 2 NUM_CH + 52``, the length of one block in
word slots plus the statistics delay, the block test, the fold of the last
block into the window sums, the window test and the hand-over. The engine
starts well inside window ``W+1`` because every window is at least 16 blocks
long.

The engine uses the loop enables, STEP, EST_SCHED, HOLD_LOG2 and the CONV
registers in force in its start cycle, and the mode must be tracking in that
cycle. A CTRL write that completes in the verdict cycle is therefore seen by
the engine, and one that completes in the start cycle is not. From the cycle after the start to the
next window start, both included, a write that clears an enable the engine
started with, or that leaves tracking, discards the result at that window
start. Setting an enable after the start changes nothing in the run, and that
parameter keeps its committed value until a later run. A write that completes
in the window start cycle itself is not seen by that swap, as the next section
states.

Eligibility
-----------

Statistics are accumulated in blocks of ``2^8`` samples per channel, aligned to
the window. Each block is judged by the qualifier, and a block contributes to
its window's statistics only if it and both its neighbours (which can lie in
the adjacent windows) pass. A block fails when it holds no accepted word, holds
more than 1/64 of its word slots with an overrange flag on a valid word, or is
judged blind by one of the tests of
:doc:`microarchitecture`: silence, a tone on its own images, or energy near DC
or fs/2.

A word is accepted only if it and both neighbours are valid and no tone was
found in its sub-block of 8 word slots or in the sub-block before or after it.
An isolated overranged word is kept, because removing it would remove one
channel's peaks and bias that channel's offset estimate. The snapshot of a
window is taken once the first block of the next window has been judged. The window is eligible for a loop
update only if all of these hold:

* the accepted words reach ``MIN_FILL/256`` of the window's words;
* the words gated for an invalid word (the word itself or a neighbour) do not
  exceed ``GATE_MAX/256`` of the window's words, while words gated for a tone
  count only against MIN_FILL;
* no power or correlation sum of the window saturated;
* no word of the window was in bypass;
* the mode was tracking when the window ended;
* no apply took effect at the window's end.

A window that fails only the last three is not a freeze event. Any other
failure of a window that ended in tracking mode is a freeze event. Gating for
a tone is not a freeze event in itself.

The qualifier samples its thresholds once per block, in the cycle the block's
first word leaves on ``o_data``. A threshold write therefore takes effect from
the next block, and the window test of a window uses the values of the first
block of the window after it.

Registers
---------

The register file is an APB4 slave with 32-bit data in a 4 KiB space. Writes
complete with no wait state, reads with one. Addresses are byte addresses and
every register is 32 bits wide and word aligned. Bits not listed read as zero
and ignore writes. Channel-indexed registers exist for channels 0 to
``NUM_CH - 1``, at a stride of 4 bytes (32 bytes for the snapshot records).

Access types: RO read only, RW read and write, W1C read and write one to clear,
W1S write one to set.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Field
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - [31:0]
     - RO
     - 0x54494143
     - block identifier
   * - 0x004
     - VERSION
     - [31:16] MAJOR, [15:0] MINOR
     - RO
     - 0x00010001
     - release of the block and its register map, 1.1
   * - 0x008
     - CONFIG
     - [4:0] NUM_CH, [12:8] DATA_W, [20:16] DIFF_TAPS, [28:24] LATENCY
     - RO
     - build
     - build parameters
   * - 0x010
     - CTRL
     - [1:0] MODE, [4] OFF_EN, [5] GAIN_EN, [6] SKEW_EN
     - RW
     - MODE 0, enables 1
     - mode and per-loop enables; MODE 3 is illegal
   * - 0x014
     - APPLY
     - [0] APPLY
     - W1S
     - 0
     - writing 1 requests an override; reads 1 while pending
   * - 0x018
     - WINDOW
     - [4:0] WIN_LOG2
     - RW
     - 12
     - window length, legal 12 to 24
   * - 0x020
     - STEP
     - [3:0] KO, [11:8] KG, [19:16] KS, [28:24] KL
     - RW
     - KO 8, KG 1, KS 1, KL 0
     - loop steps 2^-k and leakage shift (KL 0 turns leakage off), see
       :doc:`loop`
   * - 0x024
     - CONV_OFF
     - [15:0]
     - RW
     - 16384 x 2^(DATA_W - 12), at most 65535
     - convergence threshold of an offset update, loop-state units
   * - 0x028
     - CONV_GAIN
     - [15:0]
     - RW
     - 32768
     - convergence threshold of a gain update, loop-state units
   * - 0x02C
     - CONV_SKEW
     - [15:0]
     - RW
     - 4096
     - convergence threshold of a skew update, loop-state units
   * - 0x030
     - CONV_WIN
     - [7:0]
     - RW
     - 48
     - consecutive eligible windows needed for CONVERGED; 0 is illegal
   * - 0x040
     - POW_MIN
     - [23:0]
     - RW
     - 64
     - silence threshold, mean power per sample in ``s`` units squared
   * - 0x044
     - TONE_TH
     - [15:0]
     - RW
     - 19661 (0.30)
     - tone test threshold, fraction of 2^16
   * - 0x048
     - RHO_DC_TH
     - [15:0]
     - RW
     - 65208 (0.995)
     - near-DC test threshold, fraction of 2^16
   * - 0x04C
     - RHO_NYQ_TH
     - [15:0]
     - RW
     - 55706 (0.85)
     - near-fs/2 test threshold, fraction of 2^16
   * - 0x050
     - GATE_MAX
     - [7:0]
     - RW
     - 128
     - largest share of invalid-gated words, in 1/256 of a window
   * - 0x054
     - MIN_FILL
     - [7:0]
     - RW
     - 16
     - smallest share of accepted words, in 1/256 of a window
   * - 0x060
     - EST_CFG
     - [3:0] EST_LOG2, [11:8] EST_COLD_LOG2, [20:16] FLOOR_LOG2, [28:24] HOLD_LOG2
     - RW
     - EST_LOG2 4, EST_COLD_LOG2 4, FLOOR_LOG2 16, HOLD_LOG2 6
     - folded blocks that end an estimator epoch (2^EST_LOG2, 2^EST_COLD_LOG2 in the
       cold phase), weight floor and hold threshold, see :doc:`estimator`
   * - 0x064
     - EST_SCHED
     - [1:0] KG_COLD, [9:8] KS_COLD, [19:16] N_COLD, [27:24] CONV_EPOCHS
     - RW
     - KG_COLD 0, KS_COLD 0, N_COLD 6, CONV_EPOCHS 3
     - cold gain and skew steps 2^-k, epoch updates in the cold phase, and
       consecutive quiet epoch updates needed for CONVERGED; CONV_EPOCHS 0 is
       illegal
   * - 0x100 + 4c
     - FG_OFF[c]
     - [13:0] signed
     - RW
     - 0
     - foreground offset; magnitude above 4096 is illegal
   * - 0x140 + 4c
     - FG_GAIN[c]
     - [15:0] signed
     - RW
     - 0
     - foreground gain; magnitude above 15729 is illegal
   * - 0x180 + 4c
     - FG_SKEW[c]
     - [12:0] signed
     - RW
     - 0
     - foreground skew; magnitude above 1638 is illegal
   * - 0x200 + 4c
     - ACT_OFF[c]
     - [31:0] sign-extended
     - RO
     - 0
     - active offset
   * - 0x240 + 4c
     - ACT_GAIN[c]
     - [31:0] sign-extended
     - RO
     - 0
     - active gain
   * - 0x280 + 4c
     - ACT_SKEW[c]
     - [31:0] sign-extended
     - RO
     - 0
     - active skew
   * - 0x2C0
     - EPOCH
     - [31:0]
     - RO
     - 0
     - swaps since reset, wrapping
   * - 0x2C4
     - WIN_COUNT
     - [31:0]
     - RO
     - 0
     - snapshots taken since reset, wrapping
   * - 0x2D0
     - EST_EPOCH
     - [15:0]
     - RO
     - 0
     - estimator epochs ended since reset, wrapping
   * - 0x2D4
     - EST_USED
     - [15:0]
     - RO
     - 0
     - blocks folded into the current estimator epoch (in the first epoch, the
       blocks added to ``P``)
   * - 0x2D8
     - EST_DROP
     - [31:0]
     - RO
     - 0
     - estimator blocks dropped since reset, saturating
   * - 0x2DC
     - EST_HELD
     - [NUM_CH/2-1:0]
     - RO
     - 0
     - modes held at the last epoch end, bit ``k - 1`` for mode ``k``
   * - 0x400 + 32c
     - SNAP[c]
     - eight words
     - RO
     - 0
     - S1, A, S2 and X of channel ``c``, each as a low word (bits 31:0) and
       a high word (bits 47:32 sign-extended), in that order
   * - 0x600
     - SNAP_CNT
     - [25:0]
     - RO
     - 0
     - accepted words of the snapshot
   * - 0x604
     - SNAP_INFO
     - [4:0] WIN_LOG2, [8] SAT
     - RO
     - 0
     - window length of the snapshot and whether a sum saturated
   * - 0x608
     - SNAP_GATED
     - [25:0]
     - RO
     - 0
     - invalid-gated words of the snapshot's window
   * - 0x700
     - STATUS
     - [1:0] MODE, [2] CONVERGED, [3] APPLY_PENDING, [4] RESULT_PENDING,
       [5] ELIGIBLE, [6] VERDICT_SEEN, [14:8] block reasons, [21:16] window
       reasons
     - RO
     - 0
     - current mode, convergence, pending swaps, and the verdict of the last
       judged window
   * - 0x704
     - STICKY_OVR
     - [NUM_CH-1:0]
     - W1C
     - 0
     - overrange seen on a valid word, per channel
   * - 0x708
     - STICKY_OSAT
     - [NUM_CH-1:0]
     - W1C
     - 0
     - correction saturated on a valid word, per channel
   * - 0x70C
     - STICKY_MISC
     - [0] ACC_SAT, [1] CLAMP_OFF, [2] CLAMP_GAIN, [3] CLAMP_SKEW, [4] FREEZE,
       [5] EST_SAT
     - W1C
     - 0
     - statistics saturation, clamp hits per parameter, freeze events, saturation
       of an estimator sum
   * - 0x710
     - IRQ_EN
     - [0] CONVERGED, [1] SATURATION, [2] FREEZE
     - RW
     - 0
     - interrupt enables
   * - 0x714
     - IRQ_STATUS
     - [0] CONVERGED, [1] SATURATION, [2] FREEZE
     - W1C
     - 0
     - interrupt status, set by events whether enabled or not

The block reasons in STATUS are the OR, over the blocks of the last judged
window, of the reasons each block failed and of the tone reasons of its
tripped sub-blocks, in the bit order empty, overrange,
silence, DC-class tone, alternating tone, near DC, near fs/2. The window reasons
are, in bit order, too few accepted words, too many gated words, saturation,
bypass word, not tracking at the end, and apply at the end. ELIGIBLE is set when
the window was eligible and VERDICT_SEEN once any window has been judged.
RESULT_PENDING rises when the loop engine finishes a run and stays set until
the next window start, also for a result that will be discarded there.

``o_irq`` is high while ``IRQ_STATUS & IRQ_EN`` is not zero. The interrupt
events are:

* CONVERGED: the CONVERGED status bit rises;
* SATURATION: an overrange, a correction saturation, a statistics saturation or
  an estimator saturation is seen, each time one is seen (not only when its
  sticky bit first sets);
* FREEZE: a window that ended in tracking mode is judged not eligible for a
  qualifier reason.

APB transfers
-------------

A transfer has a setup cycle (``i_psel`` high, ``i_penable`` low) and one or
more access cycles (both high). A write completes in its first access cycle,
with ``o_pready`` high, and its effect is visible from the next cycle. A read
has ``o_pready`` low in its first access cycle and high in its second, with
``o_prdata`` and ``o_pslverr`` valid there. The read data is the register's
value in the first access cycle. A swap changes the ACT registers, EPOCH, APPLY
and STATUS.APPLY_PENDING at the end of the window-start cycle, and a verdict
changes STATUS at the end of cycle ``t0 + V``, so a read whose first access
cycle is that cycle returns the values from before.

``o_pslverr`` is returned, and the transfer changes nothing, for:

* an address that is not mapped, including a channel index of ``NUM_CH`` or
  more and an address not aligned to 4 bytes;
* a write to a read-only register;
* a write whose resulting field value is illegal (MODE 3, WIN_LOG2 outside 12
  to 24, CONV_WIN 0, CONV_EPOCHS 0, a foreground value beyond its clamp).

A read that returns ``o_pslverr`` returns zero data. FG registers read back
their field zero-extended, while ACT registers are sign-extended.

A write merges ``i_pwdata`` into the register byte by byte under ``i_pstrb``,
and the legality check applies to the merged value. ``i_pstrb`` of a read and
``i_pprot`` are ignored. W1C and W1S bits act only on strobed bytes.

Events that meet
----------------

A register write takes effect at the clock edge that completes it. Any decision
taken in that same cycle sees the value from before the write.

.. list-table::
   :header-rows: 1

   * - Events in one cycle
     - Outcome
   * - APPLY write and a window start
     - the window start sees no apply pending; the override takes effect at
       the next window start
   * - FG write and the window start that takes the pending apply
     - the swap takes the foreground value from before the write; the new value
       waits for the next apply
   * - W1C write and a new event on the same bit
     - the bit stays set
   * - WINDOW write and a window start
     - the starting window takes the old length; the new one applies from the
       window after
   * - CTRL write and a window start
     - the swap decision sees the old mode and enables; the word of that cycle
       is corrected in the old mode
   * - CTRL write and the verdict on an eligible window
     - the engine, which starts in the next cycle, takes the new mode and
       enables
   * - CTRL write clearing an enable and the loop engine starting
     - the engine starts with the old enables, so its result is discarded at
       the swap
   * - APPLY write while an apply is pending
     - still one apply pending
   * - loop result and a pending apply at one window start
     - the apply wins and the loop result is discarded
   * - reset and a pending apply or loop result
     - both are discarded
   * - a window start while the loop engine runs
     - the result of that run is discarded at the next swap

The block changes the registers below in the cycles given, the same at every
``NUM_CH`` unless a value is given for each. A read whose first access cycle is
the cycle listed returns the new value. ``t`` is the cycle in which the word
is presented, ``t0`` and ``V`` are those of the loop engine start, ``ts`` is
the window-start cycle of the swap, and slots are counted on the block's
timeline in :doc:`estimator`.

.. list-table::
   :header-rows: 1

   * - Register
     - Event
     - New value from
   * - STICKY_OVR, IRQ_STATUS.SATURATION
     - overranged valid word
     - ``t + 2``
   * - STICKY_OSAT, IRQ_STATUS.SATURATION
     - saturated correction of a valid word
     - ``t + 13``, the cycle after the word leaves
   * - SNAP[c], SNAP_CNT, SNAP_INFO, SNAP_GATED, WIN_COUNT
     - snapshot of window ``W``
     - ``t0 + V - 2``
   * - EST_EPOCH
     - verdict that ends an estimator epoch
     - ``t0 + V + 1``
   * - EST_USED
     - block added to ``P`` in the first epoch
     - slot ``1,024 + T_pass``, after its pass
   * - EST_USED
     - verdict, from the one that ends the first epoch
     - ``t0 + V + 1``
   * - EST_USED
     - restart, which clears it
     - ``ts + 36``
   * - EST_DROP
     - dropped block
     - slot 2,113, after its completion
   * - EST_HELD
     - run that ends an epoch
     - ``t0 + V + 232``, ``t0 + V + 464`` and ``t0 + V + 1,120`` at ``NUM_CH``
       4, 8 and 16

Reading several registers that describe one window can straddle a swap or a
snapshot. Firmware reads EPOCH or WIN_COUNT before and after and reads again
if it changed.
