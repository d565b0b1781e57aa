Equalizer interface specification
=================================

The bandwidth-mismatch equalizer, ``tic_eq_top``, corrects the
frequency-dependent gain and phase mismatch between the sub-ADCs of a
time-interleaved converter. It works on the same 16-sample word stream as the
calibration engine, either alone on the converter's output or behind the
engine, and its latency is 10 word clocks in every mode and build. Each output
sample is its input minus a weighted sum of basis filter outputs, with one
coefficient per channel and order. This page specifies what is visible at the
ports and registers. The arithmetic of the correction is given in
:doc:`eq_datapath`, which is part of this specification.

This release corrects with foreground coefficients written by firmware. The
estimator and the tracking loop are not yet part of the block, so tracking mode
behaves as frozen mode, no loop commit is ever presented and STATUS.DISCARDED
stays zero. The commit rules below hold for the release that adds them.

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
   * - ``IN_W``
     - 16
     - 10 to 16
     - input sample width, two's complement
   * - ``EQ_SHAPES``
     - 3
     - 2, 3
     - pole-offset shape filters
   * - ``BASIS_TAPS``
     - 15
     - odd, 7 to 23
     - length of each basis filter

An illegal value stops elaboration with a message that names the parameter.
The block has ``P + 1`` correction orders, ``P = EQ_SHAPES + 1``. The output
width (16), the lane count (16) and ``EQ_LATENCY`` (10) are fixed constants of
``tic_eq_pkg``.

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
     - 16 x ``IN_W``
     - samples, lane 0 in the least significant bits
   * - ``i_ovr``
     - in
     - 16
     - overrange flag per lane
   * - ``o_valid``
     - out
     - 1
     - ``i_valid`` delayed by 10 cycles
   * - ``o_data``
     - out
     - 16 x 16
     - corrected samples, lane 0 in the least significant bits
   * - ``o_ovr``
     - out
     - 16
     - ``i_ovr`` of a valid word delayed by 10 cycles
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

The stream format is the engine's. There is no backpressure and the block never
stalls. Lane ``l`` of word ``w`` is sample ``16w + l`` of the interleaved
stream, lane 0 is the earliest sample of a word, and lane ``l`` belongs to
channel ``l mod NUM_CH``.

A word presented in cycle ``t`` leaves on ``o_data`` in cycle ``t + 10``, in
every mode and for every parameter set, and ``o_valid`` and ``o_ovr`` follow
with the same delay. A word with ``i_valid`` low enters the datapath as sixteen
zero samples with no overrange flag. It still occupies its slot, so the basis
filters of the valid words around it see zero samples there. ``o_data`` of a
word with ``o_valid`` low carries no meaning, and ``o_ovr`` is zero for it.

The output is on a 16-bit scale, so input full scale maps to output full scale
(a left shift by ``16 - IN_W``). In bypass mode ``o_data`` is exactly that
shift of ``i_data``. In frozen and tracking mode each sample is

.. code-block:: text

   y[n] = x[n] - sum over p = 0 .. P of c(m, p) * b_p[n]

rounded to nearest and saturated to 16 bits, where ``x`` is the shifted input,
``m`` is the channel of sample ``n``, ``b_0 = x``, ``b_1`` is the
differentiator output and ``b_2 .. b_P`` are the pole-offset shape outputs.
With the coefficients fixed and no saturation, every output sample is within
1 LSB of the double-precision correction of the same input.

Reset
-----

All state is in the one clock domain, so a reset always resets the whole
block. While ``i_rst_n`` is low, ``o_valid``, ``o_pready`` and ``o_irq`` are
held low combinationally, so no word leaves and no APB transfer completes,
including in the first cycle of the reset. Words presented while ``i_rst_n``
is low are not accepted and enter the datapath as invalid words. The first word
and the first APB access (its setup cycle) are accepted in the first cycle
after ``i_rst_n`` returns high.

A reset returns every register to its reset value and the mode to bypass. It
clears the active bank, the shadow bank and the loop state to zero, which is
the identity set, clears the swap and tracking counters, and discards a pending
apply. Words that were in the pipeline when reset was asserted leave with
``o_valid`` low.

An APB transfer that overlaps a reset has no effect. A master that is not
reset with the block keeps such a transfer in its access phase, and that access
phase completes in the first cycle after the reset with ``o_pslverr`` high and
``o_prdata`` zero.

Modes
-----

.. list-table::
   :header-rows: 1

   * - Mode
     - Datapath
     - Loop commits
   * - bypass (0)
     - output is the shifted input; the active bank is left alone
     - refused
   * - frozen (1)
     - active bank
     - refused
   * - tracking (2)
     - active bank
     - accepted under the tag rule below

A mode write that completes in cycle ``t`` takes effect from the word presented
at ``i_data`` in cycle ``t + 1``. Bypass is decided per word and travels with
the word, so a change into or out of bypass never changes the latency and never
splits a word. An apply takes effect in every mode, bypass included, and its
set is used by the first non-bypassed word.

Coefficients
------------

Every channel has one coefficient per order, 18 bits signed with a resolution
of 2^-20. Order 0 is a gain deviation (a positive value lowers the channel's
gain), order 1 a skew in units of 2^-20 of a sample period (a positive value
corrects a channel that samples late) and orders 2 to ``P`` weight the
pole-offset shapes. The clamp is the largest magnitude a foreground value may
have and the largest the loop may produce.

.. list-table::
   :header-rows: 1

   * - Order
     - Meaning
     - Clamp
     - Clamp as a fraction
   * - 0
     - gain
     - ±65,536
     - 6.25%
   * - 1
     - skew
     - ±32,768
     - 3.1% of a sample period
   * - 2 to ``P``
     - shape
     - ±131,071
     - 0.125 of the shape response

The block holds three banks for every channel and order:

* the active bank, 18 bits per coefficient, read by the datapath;
* the loop state, ``EQ_STATE_W`` (28) bits per coefficient in units of 2^-30,
  from which the loop computes its next step;
* the shadow of the loop state, written by the loop one coefficient at a time.

An active coefficient taken from a loop state value ``s`` is
``floor((s + 2^9) / 2^10)`` (round to nearest, a tie rounds up), limited to
its order's clamp. A foreground value ``v`` loads the active bank with ``v``
and the loop state with ``v * 2^10``, which has no extra fraction bits.

The swap
--------

A swap changes every coefficient of every channel at one clock edge and
increments the swap counter (SWAP_COUNT) by one. The coefficients of a word
are read once, five cycles after the word was presented at ``i_data``, so every
word is corrected by exactly one set. A swap at the edge
that ends cycle ``e`` is therefore used by the words presented from cycle
``e - 4`` on, which leave ``o_data`` from cycle ``e + 6`` on, while every
earlier word keeps the previous set.

A swap has one of two sources, in this order of priority:

1. An apply. An APPLY write that completes in cycle ``t`` makes the apply
   pending in cycle ``t + 1``, and the swap takes place at the edge that ends
   that cycle. The active bank and the loop state take the foreground values
   that the FG registers hold in cycle ``t + 1``. From cycle ``t + 2`` the ACT
   registers return the new set and SWAP_COUNT the incremented count, and the
   first word corrected by the new set is the one presented in cycle ``t - 3``,
   leaving ``o_data`` in cycle ``t + 7``.
2. A loop commit. The loop writes its next state to the shadow and then
   presents a commit tagged with the swap counter and the tracking counter it
   sampled at the end of its estimator epoch. The tracking counter increments
   at the end of the first cycle in which the mode is no longer tracking. The
   commit is accepted only if, in its cycle, the mode is tracking, both tags
   equal the current counters and no apply is pending. The active bank then takes the
   rounded shadow and the loop state the shadow, at the edge that ends that
   cycle. A commit that is not accepted changes nothing and is counted in
   STATUS.

Every apply and every accepted commit is a swap, even one that leaves every
value as it was. A swap with a new value for some coefficients only still
swaps the whole bank.

Registers
---------

The register file is an APB4 slave with 32-bit data in a 4 KiB space. Writes
complete with no wait state, reads with one. Addresses are byte addresses and
every register is 32 bits wide and word aligned. Bits not listed read as zero
and ignore writes. Access types: RO read only, RW read and write, W1C read and
write one to clear, W1S write one to set.

Coefficient registers are indexed by order ``p`` and channel ``c`` at
``base + 0x40 p + 4 c``. They exist for orders 0 to ``P`` and channels 0 to
``NUM_CH - 1``, and every other address of their range is unmapped. Addresses
0x018 to 0x1FC and 0x604 to 0x6FC are reserved for the estimator and loop
registers of later releases, and are unmapped in this one.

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
     - 0x54494551
     - block identifier
   * - 0x004
     - VERSION
     - [31:16] MAJOR, [15:0] MINOR
     - RO
     - 0x00010000
     - release of the block and its register map, 1.0
   * - 0x008
     - CONFIG
     - [4:0] NUM_CH, [12:8] IN_W, [15:13] EQ_SHAPES, [20:16] BASIS_TAPS,
       [28:24] EQ_LATENCY
     - RO
     - build
     - build parameters
   * - 0x010
     - CTRL
     - [1:0] MODE
     - RW
     - 0
     - 0 bypass, 1 frozen, 2 tracking; 3 is illegal
   * - 0x014
     - APPLY
     - [0] APPLY
     - W1S
     - 0
     - writing 1 requests an apply of the FG values; reads 1 while the apply
       is pending, which is only the cycle after the write, so a read by the
       same master returns 0
   * - 0x200 + 0x40p + 4c
     - FG[p][c]
     - [17:0] signed
     - RW
     - 0
     - foreground coefficient; a magnitude beyond the order's clamp is illegal
   * - 0x400 + 0x40p + 4c
     - ACT[p][c]
     - [31:0] sign-extended
     - RO
     - 0
     - active coefficient
   * - 0x600
     - SWAP_COUNT
     - [15:0]
     - RO
     - 0
     - swaps since reset, wrapping
   * - 0x700
     - STATUS
     - [1:0] MODE, [3] APPLY_PENDING, [31:16] DISCARDED
     - RO
     - 0
     - current mode, pending apply, and loop commits not accepted since reset,
       saturating at 65,535
   * - 0x704
     - STICKY_OVR
     - [NUM_CH-1:0]
     - W1C
     - 0
     - overrange flag seen on a valid word, per channel
   * - 0x708
     - STICKY_OSAT
     - [NUM_CH-1:0]
     - W1C
     - 0
     - output saturated on a valid word, per channel
   * - 0x710
     - IRQ_EN
     - [1] SATURATION
     - RW
     - 0
     - interrupt enables
   * - 0x714
     - IRQ_STATUS
     - [1] SATURATION
     - W1C
     - 0
     - interrupt status, set by events whether enabled or not

Bits 0 and 2 of IRQ_EN and IRQ_STATUS are kept for the converged and hold
interrupts of a later release. They read as zero and ignore writes.

An overrange flag on a lane of a valid word presented in cycle ``t`` sets the
lane's channel bit of STICKY_OVR, in every mode, from cycle ``t + 2``. A lane
of a valid word in frozen or tracking mode whose corrected value was saturated
sets its channel bit of STICKY_OSAT from the cycle after the word leaves
``o_data``. Either event sets IRQ_STATUS.SATURATION at the same time, each time
one is seen and not only when a sticky bit first sets. ``o_irq`` is high while
``IRQ_STATUS & IRQ_EN`` is not zero, from the first cycle in which both bits
read as set.

APB transfers
-------------

A transfer has a setup cycle (``i_psel`` high, ``i_penable`` low) and one or
more access cycles (both high). A write completes in its first access cycle,
with ``o_pready`` high, and its effect is visible from the next cycle. A read
has ``o_pready`` low in its first access cycle and high in its second, with
``o_prdata`` and ``o_pslverr`` valid there. The read data is the register's
value in the first access cycle.

``o_pslverr`` is returned, and the transfer changes nothing, for:

* an address that is not mapped, including an order above ``P``, a channel of
  ``NUM_CH`` or more, a reserved address and an address not aligned to 4 bytes;
* a write to a read-only register;
* a write whose resulting field value is illegal (MODE 3, a foreground value
  beyond its order's clamp).

A read that returns ``o_pslverr`` returns zero data. FG registers read back
their 18-bit field zero-extended, while ACT registers are sign-extended.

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
   * - APPLY write and an accepted loop commit
     - the commit swaps at that edge and the apply swaps at the next, so the
       foreground set is active after both and SWAP_COUNT advances by two
   * - a pending apply and a loop commit
     - the apply swaps, and the commit is discarded and counted in STATUS
   * - FG write in the cycle its apply is pending
     - the swap takes the FG value from before the write; the new value waits
       for the next apply
   * - CTRL write and a loop commit
     - the commit is judged with the mode from before the write
   * - CTRL write that leaves tracking, completing in cycle ``t``
     - the tracking count advances at the end of cycle ``t + 1``, so every
       commit tagged in cycle ``t + 1`` or earlier is discarded
   * - CTRL write and a pending apply
     - the apply swaps in any mode; the words follow the mode rule above
   * - W1C write and a new event on the same bit
     - the bit stays set
   * - IRQ_EN write and a new event
     - ``o_irq`` follows ``IRQ_STATUS & IRQ_EN`` after both, from the next cycle
   * - reset and a pending apply
     - the apply is discarded and the banks are cleared to zero

Reading several registers that describe one coefficient set can straddle a
swap. Firmware reads SWAP_COUNT before and after and reads again if it changed.
