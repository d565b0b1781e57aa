Microarchitecture
=================

The block is a 12-stage correction pipeline with estimation running beside it.
``tic_coef`` sits at the head of the pipeline and owns the window counter and the
coefficient banks. ``tic_ingest`` and ``tic_diff`` form the datapath.
``tic_stats`` and ``tic_qual`` watch the corrected output, and ``tic_loop``
turns each eligible window's statistics into new coefficients. ``tic_regs`` is
the APB4 register file. Every unit runs on ``i_clk`` with the synchronous
active-low reset, and there is no clock gate or clock crossing. The only RAMs
are the one-port arrays of the spectral path in ``tic_stats``, each behind the
``tic_ram_sp`` wrapper.

.. code-block:: text

             +-----------+  z, ovr, tag    +----------+  y, ovr, tag     o_data
   i_data -->| tic_ingest|---------------->| tic_diff |-----------------> o_ovr
   i_ovr     +-----------+                 +----------+        |         o_valid
                 ^ tag, offset, gain           ^ skew          | y, tag
             +-----------+  shadow writes  +-----------+ snapshot +-----------+
             | tic_coef  |<----------------| tic_loop  |<---------| tic_stats |
             +-----------+                 +-----------+          +-----------+
                 ^ fg, apply, mode             ^ verdict     accept ^  | blocks
             +-----------+                 +-----------+------------+  |
   APB4 <--->| tic_regs  |<--------------->| tic_qual  |<---------------+
   o_irq <---+-----------+                 +-----------+

Datapath arithmetic
-------------------

All arithmetic is two's complement. ``floor`` is the arithmetic right shift, so
a rounding step adds half an LSB and then shifts. Saturation clamps to the
stated range and raises the lane's saturation flag.

For the word presented in cycle ``t``, let ``x`` be a lane's sample, forced to
zero when ``i_valid`` is low or ``i_rst_n`` is low, and let ``off``, ``G`` and
``Δt`` be its channel's coefficients from the set that corrects the word (zero
for a bypass word). Then

.. code-block:: text

   v  = x * 2^6 - off                                    exact, DATA_W + 7 bits
   z  = satZ( floor((v * (2^18 + G) + 2^(SH-1)) / 2^SH) )  SH = DATA_W + 6
   d  = floor( (sum_{k=1..K} h_k * (z[n+k] - z[n-k]) + 2^13) / 2^14 )
   y  = sat16( floor((z * 2^16 - Δt * d + 2^17) / 2^18) )

``satZ`` clamps to [-2^17, 2^17 - 1], so ``z`` is the 16-bit output scale with
two fraction bits. ``K = (DIFF_TAPS - 1) / 2`` and ``h_k`` are the integer
coefficients of ``tic_diff_coef_pkg`` (14 fraction bits). ``z[n±k]`` are the
neighbouring samples of the interleaved stream, each corrected with its own
word's set, and taken from the previous and next word slots where ``n±k`` leaves
the word. A slot whose word was invalid contributes its zero samples after
correction, like any other word. ``sat16`` clamps to [-32768, 32767]. A lane's
output saturation flag is set when either ``satZ`` or ``sat16`` clamped.

With ``off = G = Δt = 0`` the result is exactly ``x * 2^(16 - DATA_W)``, which
is the bypass output. With fixed coefficients and no saturation, the rounding
of ``z`` (1/8 LSB), the rounding of ``d`` scaled by ``|Δt| <= 0.05`` and the
final rounding keep ``y`` within 1 LSB of the same expression evaluated in
double precision with the same ``h_k``.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Unit
     - Work
   * - 1
     - ``tic_ingest``
     - input register, zero invalid words, tag from ``tic_coef``
   * - 2
     - ``tic_ingest``
     - offset subtract
   * - 3
     - ``tic_ingest``
     - gain multiply
   * - 4
     - ``tic_ingest``
     - gain add, round, saturate to ``z``
   * - 5
     - ``tic_diff``
     - lookahead word
   * - 6
     - ``tic_diff``
     - pre-subtract ``z[n+k] - z[n-k]``
   * - 7, 8
     - ``tic_diff``
     - constant multiplies as one carry-save tree, one carry-propagate add,
       round ``d``
   * - 9
     - ``tic_diff``
     - skew multiply
   * - 10
     - ``tic_diff``
     - subtract and round
   * - 11
     - ``tic_diff``
     - saturate
   * - 12
     - ``tic_diff``
     - output register

Every word travels with a tag (``word_tag_t``): valid, window start, bypass,
apply (an override took effect at this window start) and tracking (the mode was
tracking in the cycle the word entered). The tag's valid bits are reset, the
data registers are not. The stage count does not depend on a parameter or a
mode. Each stage that applies a coefficient (offset, gain, skew) keeps its own
copy of that coefficient for every channel and loads it from the active bank
when a word with the window-start flag reaches that stage. The bypass bit of a
word selects zero in each stage instead of the copy.

Window counter and banks
------------------------

``tic_coef`` counts every clock cycle. Its count is zero in the first cycle of a
window, and the word presented in that cycle gets the window-start flag. The
count returns to zero after ``2^(WIN_LOG2 + log2(NUM_CH) - 4)`` cycles, where
``WIN_LOG2`` was sampled in the window's first cycle. The count is reset to
zero, so the first cycle after reset starts a window.

The banks hold, per channel:

.. list-table::
   :header-rows: 1

   * - Bank
     - Contents
     - Width (offset, gain, skew)
   * - foreground
     - firmware values, in ``tic_regs``
     - 14, 16, 13
   * - loop state
     - committed loop values with 10 extra fraction bits
     - 24, 26, 23
   * - shadow
     - the next loop result, written by ``tic_loop``
     - 24, 26, 23
   * - active
     - values applied to the stream
     - 14, 16, 13

The active value of a loop result is ``floor((state + 2^9) / 2^10)``, clamped
to the field, because the top 512 state codes would otherwise round one past
it. An
override sets the loop state to the foreground value times 2^10. The swap
rules of :doc:`interface` decide which of these, if any, takes effect in a
window's first cycle. ``tic_coef`` records the loop enables when ``tic_loop``
starts its engine and marks the result cancelled if any recorded enable is
cleared, or the mode leaves tracking, before the swap. The mode is checked from
the start cycle itself and the enables from the cycle after it. A window start
between the engine's start and its done also cancels the result, because the
loop state it was built on may have changed.

Statistics
----------

``tic_stats`` works on ``s``, the output rounded to 13 bits:
``s = min(floor((y + 4) / 8), 4095)``. The rounding is made once, in
``tic_qual`` ahead of its statistics delay (see Qualifier), and ``tic_stats``
receives the 13-bit samples. A word slot ``w`` of a window counts from 0 at
the window's first word. For every accepted word and every lane ``l``, with
channel ``c = l mod NUM_CH``:

.. code-block:: text

   S1_c += s_l
   A_c  += s_l   if floor((16 w + l) / NUM_CH) is even, else  -s_l
   S2_c += s_l * s_l
   X_c  += s_l * s_(l+1)       lane 15 pairs with lane 0 of the next word slot
   cnt  += 1

The sums are first made per block. A block is ``2^(8 + log2(NUM_CH) - 4)``
consecutive word slots (64, 128 or 256), aligned to the window, so a block
holds 256 samples per channel when every word is accepted. Block sums are 21
bits (S1, A) and 34 bits (S2, X) and cannot overflow.

When a block ends, its sums are handed to ``tic_qual`` and held for one block.
``tic_qual`` returns a pass or fail within 48 cycles. A block is added to its
window's sums once the verdict of the block after it is known, and only if the
block before it, the block itself and the block after it all passed. The first
block after reset has no block before it and is never added. Window sums are 48
bits. S1 and A cannot overflow. S2 and X saturate at -2^47 and 2^47 - 1, and a
saturation sets the window's SAT flag and raises a statistics-saturation event.

One adder per sum is shared by the channels. Every block verdict starts a fold
of ``NUM_CH`` cycles in the cycle after it, whether or not the held block is
added. In each of these cycles the adders take channel 0 of the window sums
and of the held block, the result is written to channel ``NUM_CH - 1``, and
every other channel of both moves down by one. The window sums are therefore
back in channel order when the fold ends. A held block that is not added
contributes zero. Each step is one 48-bit add with saturation between
registers. The accepted word count is added in the last cycle of the fold, and
the statistics-saturation event is raised once after the fold if any channel
saturated.

A block lasts ``16 NUM_CH`` word slots, more than the 48 cycles of its verdict
and the ``NUM_CH`` cycles of the fold together, so a fold ends before the next
block is handed over or judged. A window start does not act on the fold. A reset
abandons a fold in progress. The window sums are not cleared by a snapshot or a
reset. Instead, the next fold takes zero in place of the window sums of every
channel it passes, which clears them whether or not it adds a block. The count
and the SAT flag are cleared directly.

The snapshot of window ``W`` is taken in the cycle after the fold of its last
block, that is ``NUM_CH + 1`` cycles after the first block of window ``W + 1``
has been judged. It holds the four sums per channel, the accepted word count of
the added blocks, the count of invalid-gated word slots of the window, the
window's own ``WIN_LOG2``, its SAT flag, whether any word slot of the window had
the bypass flag, and the apply and tracking flags of the first word of window
``W + 1``. The window sums then restart from zero with no block lost. WIN_COUNT
increments with every snapshot.

Spectral path
~~~~~~~~~~~~~

``tic_stats`` also holds the gain and skew estimator of :doc:`estimator`,
built from ``tic_est_ctrl``, ``tic_est_fft``, ``tic_est_xspec`` and
``tic_est_weight``. It takes the 16 values of ``s`` of a word from the
register stage that feeds the products of the sums above, with the word's
control registered once more so that both arrive together: the window start,
whether the word passed the invalid part of the word gate, the bypass flag,
whether a valid word carries an overrange flag in any lane, the quiet flag of
the word's own sub-block, and the restart flag. A tone-gated word is passed on
as taken (:doc:`estimator`). The restart flag is the ``restart`` bit of the
word tag, which ``tic_coef`` sets on the first word of a window whose swap
took a loop result with a gain or skew update, or applied an override. The block verdicts of ``tic_qual`` reach the
path in the cycle they reach the sums, and the window verdict and its
eligibility in the cycle they reach ``tic_loop``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Use
   * - ``o_epoch_end``
     - to ``tic_loop``
     - with the verdict, the run ends an estimator epoch and solves
   * - ``i_sum_rd``, ``i_sum_mode``, ``i_sum_sel``, ``o_sum_data``
     - with ``tic_loop``
     - read port of the epoch sums, data in the next cycle
   * - ``i_cold``
     - from ``tic_loop``
     - the step schedule is in its cold phase
   * - ``i_est_log2``, ``i_est_cold_log2``, ``i_floor_log2``
     - from ``tic_regs``
     - EST_CFG fields
   * - ``o_est_epoch``, ``o_est_used``, ``o_est_drop``
     - to ``tic_regs``
     - EST_EPOCH, EST_USED and EST_DROP
   * - ``o_est_sat``
     - to ``tic_regs``
     - a fold saturated, sets STICKY_MISC.EST_SAT

The slot counter of ``tic_est_ctrl`` starts with the first window-start word
that reaches the path after reset, 35 cycles after the word was presented at
``i_data``. The path takes one block every 1,024 word slots on the timeline
of :doc:`estimator`.

The spectrum buffers and the weights of ``tic_est_xspec`` and ``P`` of
``tic_est_weight`` are one-port macros behind ``tic_ram_sp``, one row of
``NUM_CH`` bins a word, ``256 / NUM_CH + 1`` words deep.

.. list-table::
   :header-rows: 1

   * - Array
     - ``NUM_CH`` 4
     - ``NUM_CH`` 8
     - ``NUM_CH`` 16
   * - spectrum buffer, each of two
     - 65 x 128, two ``fakeram7_128x64``
     - 33 x 256, one ``fakeram7_64x256``
     - 17 x 512, two ``fakeram7_64x256``
   * - weights
     - 65 x 64, one ``fakeram7_128x64``
     - 33 x 128, one ``fakeram7_64x256``
     - 17 x 256, one ``fakeram7_64x256``
   * - ``P``
     - 65 x 192, three ``fakeram7_128x64``
     - 33 x 384, two ``fakeram7_64x256``
     - 17 x 768, three ``fakeram7_64x256``

Qualifier
---------

``tic_qual`` gates words and judges sub-blocks, blocks and windows. It takes
the stream as it leaves on ``o_data``, rounds every sample to ``s`` and hands
the 13-bit samples, with their overrange flags and tags, to ``tic_stats``
through a delay line of ``QUAL_DELAY`` (21) word slots, so that every
sub-block verdict that concerns a word is known before the word is summed.
Only the statistics path is delayed. The output ports keep their latency of
12 cycles.

A word slot is invalid-gated if it or the slot before or after it is not
valid. It is tone-gated if its sub-block or the sub-block before or after it
tripped the sub-block test below, and these neighbours can lie in the adjacent
blocks and windows. A word slot is accepted if it is neither. Because whole
words are gated, every channel keeps the same sample count. A tone-gated word
is left out of every sum and of the accepted count that MIN_FILL checks, but
only invalid-gated words count towards GATE_MAX and drop an estimator capture.
A capture is also dropped for a word whose own sub-block is quiet (below).
Tone gating is not a freeze event in itself, while a window that fails
MIN_FILL because of it is one, like any other fill failure.

An overrange flag does not gate a word. A word carries an overrange flag when
any of its 16 lanes does, and the block counts its valid word slots that do.

Sub-block test
~~~~~~~~~~~~~~

A sub-block is ``2^SUB_WORDS_LOG2`` (8) consecutive word slots aligned to the
block, so it holds ``128 / NUM_CH`` samples per channel. The test runs on
the undelayed stream. Over the valid word slots of the sub-block, for every
lane ``l`` with channel ``c = l mod NUM_CH``:

.. code-block:: text

   S_c += s_l
   A_c += s_l   if j is even, else  -s_l
   L   += |s_l|

   MS = sum_c S_c^2        AS = sum_c A_c^2

``j`` is the sample's index within its channel, counted from the sub-block's
first word slot, so it is even when ``floor(l / NUM_CH)`` is even at
``NUM_CH`` 4 and 8, and when the word slot is an even one of the sub-block at
``NUM_CH`` 16.

An invalid word slot adds nothing, ``s`` is the 13-bit value used by the
statistics and ``|s|`` of -4096 is 4096. ``S_c`` and ``A_c`` fit in 18 bits
signed, ``L`` is at most 2^19, and every product and comparison is exact. The
sub-block meets the condition of a tone test when

.. code-block:: text

   L^2 >= POW_MIN * 2^14                     and
   NUM_CH * MS * 2^15 > TONE_TH * L^2        DC-class tone
   NUM_CH * AS * 2^15 > TONE_TH * L^2        alternating tone

with the TONE_TH and POW_MIN sampled for the block that holds the sub-block.
The first condition keeps a quiet sub-block, whose few LSB of offset would
otherwise read as a DC-class tone, out of the tone tests, so silence is still
judged by the block's silence test. A sub-block that fails the first
condition is quiet. ``tic_qual_sub`` passes the quiet flag of the gated word's
own sub-block to ``tic_stats`` on ``o_quiet``, in the cycle of the word gate,
and the estimator drops a capture that holds such a word (:doc:`estimator`).
The alternating test trips only at
``NUM_CH`` 4, like the block test. The sum of
magnitudes replaces the power because it needs no multiplier per lane, and
``L^2 / NUM_CH`` never exceeds ``128 / NUM_CH`` times the sum of ``s^2``, so a
sub-block that the block rule would judge a tone always trips. The threshold is
twice TONE_TH because so short a sum gives noise alone a ratio near
``pi NUM_CH / 256``,
and at TONE_TH itself a cold start at ``DATA_W`` 10 with ±64 LSB offsets and
noise at a quarter of full scale trips most of its sub-blocks. A tone at
``k fs / NUM_CH`` gives about 1.2 in every sub-block it fills.

The step tests take the change from the sub-block before, whose sums are
``S'_c``, ``A'_c`` and ``L'``:

.. code-block:: text

   DS = sum_c (S_c - S'_c)^2        DA = sum_c (A_c - A'_c)^2

   NUM_CH * DS * 2^16 > TONE_TH * (L + L')^2     DC-class step
   NUM_CH * DA * 2^16 > TONE_TH * (L + L')^2     alternating step

A step test applies only when every word slot of both sub-blocks is valid and
neither is quiet. A sub-block that meets a step test meets the condition of
the tone test of the same class. ``S_c - S'_c`` and ``A_c - A'_c`` fit in 19
bits signed and ``L + L'`` in 21 bits. The sums of a tone at
``k fs / NUM_CH + d`` turn by ``2 pi 128 d`` from one sub-block to the next,
so near the band edge consecutive sums are almost opposite and their change
carries nearly four times the power of one, while the ratio of the plain test
falls with ``sinc^2(128 d)`` and stops tripping at about 0.0036 fs. A channel
offset adds the same amount to both sums and drops out of the change, so the
step tests gate a steady tone out to the same distance whether the loops have
converged or not. The large offsets of a cold start raise only the plain test,
at most to about 0.0041 fs at ``DATA_W`` 10, which lies inside that distance.
A tone at the multiple itself leaves the change near zero and is gated by the
plain test.

A sub-block trips a test when it meets the test's condition or when the test
is held. A sub-block that does not meet the DC-class condition still trips
the DC-class test when all of the following are true, with the thresholds
sampled for its block:

- ``L^2 >= POW_MIN * 2^14``
- the sub-block before it tripped the DC-class test
- one of the 32 sub-blocks before it met the DC-class condition
- ``NUM_CH * (MS + floor(MS / 8) + floor(MS / 16)) * 2^15 > TONE_TH * L^2``,
  or the step test applies and
  ``NUM_CH * (DS + floor(DS / 4) + floor(DS / 16)) * 2^16 > TONE_TH * (L + L')^2``

The alternating test is held in the same way on AS and DA, at ``NUM_CH`` 4
only. A
held test counts as tripped in the tone gate, in the block reasons and in the
hold of the next sub-block. Before the first sub-block after reset no test has
tripped and no condition has been met, and a quiet sub-block ends every hold.

The hold makes the gating of a steady tone all or nothing. The ratio of a
steady tone near ``k fs / NUM_CH`` swings with the phase of its alias in each
sub-block, and its lowest value stays above 0.88 of its highest. Without the
hold, a tone near the edge of its blind band meets the condition in part of
its sub-blocks only, chosen by that phase, and the accepted words keep part of
the alias's slow swing, which the offset loop and the estimator take for
mismatch. The held threshold is 0.84 of the condition's, and near the band
edge the alias returns to the same phase within 19 sub-blocks, so such a tone
trips in every sub-block from its first trip on. Noise that meets the
condition by chance falls below the held threshold within a sub-block or two.
The limit of 32 sub-blocks releases a tone that no longer meets the condition
on its own, such as one that met it only while the large offsets of a cold
start raised its ratio.

A tripped sub-block does not fail its block, which is judged on the words
left. Its reason (DC-class or alternating tone) is added to the block reasons
that STATUS reports for the block's window. A steady tone at ``k fs / NUM_CH``
gates every word, so its blocks also fail as empty.

Let ``t`` be the cycle in which the last word slot of a sub-block leaves on
``o_data``. Its verdict is used from cycle ``t + 7``. A word slot that leaves
on ``o_data`` in cycle ``u`` reaches ``tic_stats`` in cycle ``u + 21`` and is
gated in cycle ``u + 22``, so the verdict of the sub-block after a word's own
arrives exactly in time for the sub-block's first word.

``tic_qual_sub`` meets that latency with the schedule below, where each step is
registered at the end of its cycle.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - ``t``
     - samples of the last word rounded to ``s``
   * - ``t + 1``
     - word sums per channel, magnitude sums per four lanes
   * - ``t + 2``
     - ``S_c``, ``A_c`` and ``L`` accumulated, with the step sums
       ``S_c - S'_c``, ``A_c - A'_c`` and ``L + L'``, whole in ``t + 3``
   * - ``t + 3``
     - first pass: ``S_c^2``, ``A_c^2``, ``(S_c - S'_c)^2`` and
       ``(A_c - A'_c)^2`` of the lower half of the channels, ``L^2`` and
       ``(L + L')^2``, and a copy of the upper half's sums
   * - ``t + 4``
     - second pass on the copy, sums of the first-pass squares, TONE_TH times
       each half of ``L^2`` and of ``(L + L')^2``, the POW_MIN test
   * - ``t + 5``
     - MS, AS, DS, DA and the two bounds
   * - ``t + 6``
     - tone and step tests and their holds, the verdict, the gate history and
       the quiet flag

The accumulators take the next sub-block's first word at the end of ``t + 3``,
which is why the upper half is copied. In the same cycle the step sums start
from the negated sums and from ``L`` of the sub-block that has just ended, so
that at its end each holds the change from the sub-block before without a
separate subtraction. The plain squares share ``NUM_CH`` squarers for signed
sums of 18, 17 or 16 bits (``NUM_CH`` 4, 8 and 16), and the step squares
another ``NUM_CH`` for 19, 18 or 17 bits, each used once per pass. A squarer
forms every cross product of the magnitude's bits once, about half the partial
products of a multiplier. ``L^2`` is formed on a 20 by 20 bit multiplier,
which in the next cycle takes TONE_TH times the low 20 bits of ``L^2`` while a
16 by 20 bit multiplier takes the high 20 bits. ``(L + L')^2`` is formed in
the same way on a 21 by 21 and a 16 by 21 bit multiplier. The bound is
``floor(TONE_TH * L^2 / 2^(15 + log2(NUM_CH)))`` and a tone test trips when MS
(or AS) exceeds it, which is exact because MS and AS are integers. The step
bound is ``floor(TONE_TH * (L + L')^2 / 2^(16 + log2(NUM_CH)))``, compared with
DS (or DA) in the same way. A flag records whether every word slot of the
sub-block was valid, and the flag of the sub-block before is kept only when
that sub-block was also loud. TONE_TH, POW_MIN and the block's last-sub-block
flag are captured with the last word slot and held until the next sub-block
ends, so a sub-block must always be 8 word slots long.

Block test
~~~~~~~~~~

A block is judged from its sums, with ``nb = cnt * 16 / NUM_CH`` the accepted
samples per channel, ``PB`` the sum of S2 over channels, ``M2`` the sum of
S1 squared, ``A2`` the sum of A squared and ``XB`` the sum of X:

.. list-table::
   :header-rows: 1

   * - Reason
     - Fails when
   * - empty
     - ``cnt = 0``
   * - overrange
     - more than ``BLK_WORDS / 64`` valid word slots (1, 2 or 4 at ``NUM_CH``
       4, 8 and 16) carried an overrange flag
   * - silence
     - ``PB < POW_MIN * nb * NUM_CH``
   * - DC-class tone, ``k fs / NUM_CH``
     - ``M2 * 2^16 > TONE_TH * nb * PB``
   * - alternating tone, odd ``k fs / (2 NUM_CH)``, ``NUM_CH`` 4 only
     - ``A2 * 2^16 > TONE_TH * nb * PB``
   * - near DC
     - ``XB * 2^16 > RHO_DC_TH * PB``
   * - near fs/2
     - ``-XB * 2^16 > RHO_NYQ_TH * PB``

Every qualifier threshold (POW_MIN, TONE_TH, RHO_DC_TH, RHO_NYQ_TH, GATE_MAX
and MIN_FILL) is sampled once per block, in the cycle the block's first word
slot leaves on ``o_data``, 12 cycles after it was presented at ``i_data``. A
write that completes in that cycle or later takes effect from the next block.
The sub-block and block tests of a block use the values sampled for it, and
the window test of window ``W`` uses those sampled for the first block of
window ``W + 1``, whose verdict completes the window. The gated-word and bypass
records of a window count every word slot, valid or not, from the first window
start after reset. The window verdict, its reasons and the block reasons hold
their values until the next verdict.

A tone at ``k fs / NUM_CH`` is constant within every sub-ADC and one at an odd
multiple of ``fs / (2 NUM_CH)`` alternates, so each falls on its own images.
The DC-class tone drags the offset loop and is masked at every ``NUM_CH``. At
``NUM_CH`` 8 and 16 an alternating tone is left to the spectral estimator,
so the alternating tests only trip at ``NUM_CH`` 4. The estimator gives the
tone's own bins no weight but builds no hold of the modes whose images share
them, so such a tone still moves gain and skew (DR-20). A masked tone that is on for
only part of a block keeps the block's ratio near its duty, below TONE_TH, while it
still drags every channel's mean, which is why the test also runs on
sub-blocks. Near DC or fs/2 the channel means
rotate slowly, which drags the offset loop as well as hiding skew, so every
blind block is excluded from every sum. A burst of overrange makes its block
blind, because long clipping biases every estimate. Isolated clipped words are
kept, because excluding either the words or their block removes exactly the
clipped channel's largest samples and lowers its mean, while the error of a
sample clipped near full scale is small.

The two correlation thresholds differ because the differentiator is an
odd-length antisymmetric FIR whose gain falls to zero at fs/2, and its error is
specified up to 0.40 fs only, while a tone at 0.02 fs (correlation 0.992) must
pass. A tone from 0.40 fs to about 0.412 fs (correlation -0.809 to -0.85)
passes every test and is calibrated like an in-band tone, because the loops
are closed on the corrected output and absorb the differentiator's gain error
at a single frequency. A cold start on such a tone meets the spur target. A
tone above about 0.412 fs fails the near-fs/2 test in every block, so the
coefficients hold. The loops are still specified for 0.02 to 0.40 fs only,
because energy spread on both sides of 0.40 fs meets a differentiator error
that no single skew value removes.

Reset defaults and their reasons:

.. list-table::
   :header-rows: 1

   * - Threshold
     - Default
     - Reason
   * - POW_MIN
     - 64
     - an rms of 8 ``s`` units, about 52 dB below full scale, is silence
   * - TONE_TH
     - 0.30
     - a cold start at ``DATA_W`` 10 with ±64 LSB offsets and noise at a quarter
       of full scale reaches 0.20, a block that is 80% blind tone reaches 0.6,
       and the sub-block test trips above 0.60 and holds above 0.51, its step
       test above 0.30 and 0.23
   * - RHO_DC_TH
     - 0.995
     - passes 0.02 fs (0.992), stops below about 0.016 fs
   * - RHO_NYQ_TH
     - 0.85
     - passes 0.40 fs (-0.809), stops above about 0.412 fs
   * - GATE_MAX
     - 128/256
     - one invalid word in ten gates three slots in ten
   * - MIN_FILL
     - 16/256
     - pulsed traffic with 20% duty keeps about half its blocks

The blind bands follow from these tests at the default thresholds. A steady
tone within 0.00465 fs of a multiple of ``fs / NUM_CH``, or at ``NUM_CH`` 4 of
an odd multiple of fs/8, is a use case 4 input, and the qualifier gates every
word of it from its first trip on, whether the loops have converged or not. A
steady tone 0.00475 fs or more from every such frequency is gated nowhere and
is an input of use case 2. Between the two, the swing of the step ratio with
the alias phase depends on the multiple, so the edge of the band does too:

.. list-table::
   :header-rows: 1

   * - ``NUM_CH``
     - Multiple
     - Gated whole up to
     - Gated nowhere from
   * - 4, 8
     - fs/4
     - 0.00465 fs
     - 0.00467 fs
   * - 4, 8
     - fs/8, 3 fs/8
     - 0.00467 fs
     - 0.00469 fs
   * - 16
     - fs/16
     - 0.00471 fs
     - 0.00475 fs
   * - 16
     - fs/8, 3 fs/8
     - 0.00467 fs
     - 0.00471 fs
   * - 16
     - 3 fs/16, fs/4, 5 fs/16
     - 0.00467 fs
     - 0.00469 fs

These distances hold on either side of the multiple, for steady tones whose
sub-block sums reach POW_MIN. The hold of the step test, at 0.76 of its
threshold, keeps a tone inside an edge gated in every sub-block. The block
tests trip only much nearer the tone. Every other tone from 0.02 to 0.40 fs
is an input of use case 2. This includes a tone near an odd multiple of
``fs / (2 NUM_CH)`` at ``NUM_CH`` 8 and 16, which no qualifier test removes.

Loops
-----

``tic_loop`` is described in :doc:`loop`. It starts in the cycle after a
window is judged eligible and writes its result into the shadow bank within
512 cycles, or within 1,213 cycles at a run that ends an estimator epoch. The start is timed from the window start in :doc:`interface`.

Differentiator
--------------

The coefficient design and its band error per length are in
:doc:`differentiator`.
