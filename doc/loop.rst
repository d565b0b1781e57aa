Loop engine
===========

``tic_loop`` turns the snapshot of an eligible window into the next loop state
of every channel. It is a sequential engine with one shared 26 x 26 signed
multiplier and one shift-and-subtract divider. It estimates each channel's
offset error from the snapshot sums. At a run that ends an estimator epoch,
``tic_loop_solve`` also solves the epoch sums of the spectral estimator for
the gain and skew errors (:doc:`estimator`). The engine moves the committed
loop state by a fraction ``2^-k`` of each error, applies leakage and the
clamps, removes the mean of gain and skew, and writes the result into the
shadow bank of ``tic_coef``. ``tic_coef`` swaps the result in at the next
window start under the rules of :doc:`interface`.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_cfg``
     - in
     - ``loop_cfg_t``
     - steps, leakage shift and convergence settings from STEP and CONV_*
   * - ``i_est_cfg``
     - in
     - ``est_loop_cfg_t``
     - HOLD_LOG2, KG_COLD, KS_COLD, N_COLD and CONV_EPOCHS
   * - ``i_loop_en``
     - in
     - 3
     - loop enables, bit ``EN_OFF``, ``EN_GAIN``, ``EN_SKEW``
   * - ``i_verdict_valid``
     - in
     - 1
     - a window has been judged
   * - ``i_eligible``
     - in
     - 1
     - the judged window is eligible, valid with ``i_verdict_valid``
   * - ``i_epoch_end``
     - in
     - 1
     - the run ends an estimator epoch, valid with ``i_verdict_valid``
   * - ``i_cold_restart``
     - in
     - 1
     - start the cold phase of the step schedule again, held while the mode is
       not tracking and pulsed at an override
   * - ``i_override``
     - in
     - 1
     - an override is swapped in, clears the count of quiet gain and skew
       updates
   * - ``i_snap_s1``, ``i_snap_s2``
     - in
     - ``NUM_CH`` x 48
     - snapshot sums S1 and S2 per channel
   * - ``i_snap_cnt``
     - in
     - 26
     - accepted words of the snapshot
   * - ``i_state_off``, ``i_state_gain``, ``i_state_skew``
     - in
     - ``NUM_CH`` x 24, 26, 23
     - committed loop state
   * - ``i_beat``
     - in
     - ``est_beat_ctx_t``
     - beat context in force for the blocks of the epoch, sampled with
       ``o_loop_start`` at a run that ends an epoch (:doc:`estimator`, Beat
       row)
   * - ``o_sum_rd``, ``o_sum_mode``, ``o_sum_sel``
     - out
     - 1, ``log2(NUM_CH / 2)``, 4
     - read of epoch sum ``o_sum_sel`` (``est_sum_e``) of mode
       ``o_sum_mode + 1``, or of a beat sum, which has no mode
   * - ``i_sum_data``
     - in
     - 64
     - the epoch sum read in the previous cycle, with BN in bits 15:0
   * - ``o_loop_start``
     - out
     - 1
     - the engine starts, one cycle
   * - ``o_loop_done``
     - out
     - 1
     - the last shadow write has been made, one cycle
   * - ``o_shd_we``
     - out
     - 1
     - shadow write of channel ``o_shd_ch``
   * - ``o_shd_ch``
     - out
     - ``log2(NUM_CH)``
     - channel of the shadow write
   * - ``o_shd_off``, ``o_shd_gain``, ``o_shd_skew``
     - out
     - 24, 26, 23
     - new full-precision loop state of that channel
   * - ``o_converged``
     - out
     - 1
     - CONVERGED status
   * - ``o_clamp_hit``
     - out
     - 3
     - a clamp acted on the parameter in this run, one cycle
   * - ``o_cold``
     - out
     - 1
     - the step schedule is in its cold phase
   * - ``o_est_held``
     - out
     - ``NUM_CH / 2``
     - EST_HELD, the held modes of the last run that ended an epoch
   * - ``o_gs_update``
     - out
     - 1
     - the result moves gain or skew, valid with ``o_loop_done``

The module has the parameters ``NUM_CH`` and ``DATA_W`` of the block, because
the offset step converts ``s`` units into offset units.

Operation
---------

The engine is idle after reset. In a cycle where ``i_verdict_valid`` and
``i_eligible`` are both high and the engine is idle, it starts, and
``o_loop_start`` is high in the next cycle. An ineligible verdict does
nothing, and a verdict that arrives while the engine is busy is ignored. In
the cycle ``o_loop_start`` is high the engine samples ``i_loop_en``, ``i_cfg``
and ``i_est_cfg`` and holds them for the run. The snapshot and the committed
state must not change between ``o_loop_start`` and ``o_loop_done``, which
holds in the block because a verdict arrives early in a window and the engine
finishes long before the next window start or snapshot.

The engine writes channels 0 to ``NUM_CH - 1`` in order, one per cycle with
``o_shd_we`` high, each write carrying all three parameters of the channel.
``o_loop_done`` is high in the cycle after the last write, together with
``o_clamp_hit``, and ``o_converged`` takes its new value in the same cycle.
The run takes a fixed number of cycles from ``o_loop_start`` to
``o_loop_done``.

.. list-table::
   :header-rows: 1

   * - ``NUM_CH``
     - Cycles from ``o_loop_start`` to ``o_loop_done``
     - At a run that ends an epoch
   * - 4
     - 53
     - 265
   * - 8
     - 65
     - 517
   * - 16
     - 89
     - 1,213

A parameter whose enable was low at the start keeps its committed value. Its
shadow value is the value of ``i_state_*``, it takes no leakage, no clamp and
no mean removal, and it plays no part in CONVERGED or ``o_clamp_hit``. Gain
and skew are treated as disabled at a run that does not end an epoch, and at
one that ends an epoch with every mode held. ``o_gs_update`` is high with
``o_loop_done`` when the run ended an epoch with gain or skew enabled and not
every mode held, and ``tic_coef`` then restarts the estimator at the swap.

Notation
--------

All quantities are integers. ``NC`` is ``NUM_CH`` and ``lc = log2(NC)``.

.. list-table::
   :header-rows: 1

   * - Function
     - Value
   * - ``sh(x, k)``
     - ``floor(x / 2^k)`` for ``k >= 0``, ``x * 2^-k`` for ``k < 0``
   * - ``rnd(x, k)``
     - ``floor((x + 2^(k-1)) / 2^k)`` for ``k > 0``, ``sh(x, k)`` for
       ``k <= 0``
   * - ``satW(x)``
     - ``x`` clamped to ``[-2^(W-1), 2^(W-1) - 1]``
   * - ``lo(x)``
     - ``floor(log2(x))`` for ``x > 0``, the position of the leading one
   * - ``norm(x)``
     - ``sh(x, lo(x) - 23)``, which lies in ``[2^23, 2^24)`` for ``x > 0``
   * - ``rec(n)``
     - ``floor((2^47 - 1) / n)`` for ``n`` in ``[2^23, 2^24)``, in
       ``[2^23, 2^24 - 1]``

``rec`` is computed by a restoring divider that produces one quotient bit per
cycle, so ``1 / n`` is known to one part in ``2^23`` with no division
operator and no table.

The snapshot gives, per channel ``c``, the sums ``S1_c`` and ``S2_c`` (48-bit
signed) and the word count ``cnt``. The committed state of a
channel is ``O_c``, ``G_c`` and ``T_c`` (offset, gain and skew, in units of
``2^-10`` of the active units). ``c + 1`` is taken modulo ``NC``.

Window scalars
--------------

.. code-block:: text

   N   = cnt * 16 / NC                        samples per channel
   eN  = lo(N)
   rN  = rec(norm(N))                         1/N ~ rN * 2^-(24 + eN)
   W2  = bitwise OR over c of max(S2_c, 0)
   L   = lo(W2), or 0 when W2 = 0
   Em  = ceil((L + 1 - eN) / 2)               exponent of the channel means
   sa  = eN + Em - 23

A window with ``N = 0`` is void. Its offset estimates are zero, and the update
steps below still run with them.

Channel means
-------------

For every channel, with ``m_c`` in units of ``2^(Em - 24)`` ``s``:

.. code-block:: text

   S1m_c = sat25( sh(S1_c, sa) )
   m_c   = sat25( rnd(S1m_c * rN, 23) )

The exponent follows the largest power of the window, so a mean keeps its
precision however quiet the signal is.

Estimates
---------

The offset step is:

.. code-block:: text

   KOe   = min(KO, lo(n))
   so    = 21 + KOe - Em - DATA_W
   f_c   = sat25( rnd(m_c, so) )               offset step in state units

``f_c`` is ``2^-KOe`` times the mean of channel ``c`` converted from ``s`` units
to offset state units, one ``s`` unit being ``2^(DATA_W + 3)`` state units.
``n`` numbers the offset updates since the last cold restart, this one
included, in a 16-bit count that stops at 65,535. An offset update is a run
that writes a new offset, that is a run of an eligible window with the offset
loop enabled. The count is cleared by reset and while ``i_cold_restart`` is
asserted, so the step ramps from 1 through 1/2, 1/4 and so on to ``2^-KO``,
one halving per doubling of ``n``.

The run that follows the first offset update after a cold restart (``n`` = 1)
writes the committed offsets and is not counted. Its window was corrected by the set from before that update,
so its step would add half the start error again and take an offset of more
than 43 LSB into the clamp.

The gain error ``ge_c`` (37 bits, units of ``2^-28``) and the skew error
``te_c`` (35 bits, units of ``2^-26`` sample period) of a run that ends an
epoch are those of :doc:`estimator`, section Channel estimates.
``tic_loop_solve`` reads the epoch sums mode by mode through the read port
while the offset phases run, on its own pipelined multiplier and restoring
divider.

Update
------

For every enabled parameter and every channel, in this order:

.. code-block:: text

   offset    o1 = O_c + f_c
   gain      g1 = G_c - sat31( rnd(ge_c, KGe) )
   skew      k1 = T_c + sat31( rnd(te_c, KSe) )

   leakage   x2 = x1 - rnd(x1, KL)     when KL > 0, else x2 = x1
   clamp     x3 = x2 clamped to [-LIM * 2^10, LIM * 2^10]
   mean      g4 = g3 - rnd(sum_c g3_c, lc)
             k4 = k3 - rnd(sum_c k3_c, lc)
             o4 = o3

``KGe`` and ``KSe`` are KG_COLD and KS_COLD in the cold phase of the step
schedule and KG and KS of STEP after it (:doc:`estimator`, section Update).
The saturation to 31 bits changes no written value, because a larger step
takes the state past its clamp either way. ``LIM`` is 4096 for offset, 15729
for gain and 1638 for skew. ``x4`` is the
value written to the shadow bank, and a disabled parameter writes its
committed value instead. The mean removal leaves a mean of at least ``-1/2``
and below ``1/2`` state unit.

Widths
------

No intermediate value wraps. The table gives the signed width that holds
each value for any input, with saturation where stated above.

.. list-table::
   :header-rows: 1

   * - Value
     - Bits
     - Value
     - Bits
   * - ``N``
     - 28 unsigned
     - ``rN``
     - 24 unsigned
   * - ``S1m``, ``m``
     - 25
     - ``f``
     - 25
   * - ``ge``, ``te``
     - 37, 35
     - ``o1``, ``g1``, ``k1``
     - 26, 32, 32

Clamp hits and convergence
--------------------------

``o_clamp_hit`` bit ``EN_OFF``, ``EN_GAIN`` or ``EN_SKEW`` is high in the
``o_loop_done`` cycle when that parameter is enabled and ``x3 != x2`` for at
least one channel.

A run is quiet for the offset when ``|x4_c - x_c| < CONV_OFF`` for every
channel, where ``x_c`` is the committed value, or when the offset loop is
disabled. An 8-bit counter of consecutive quiet runs is cleared by a run that
is not quiet and otherwise counts up, stopping at 255. Gain and skew have a
second counter of quiet updates, which counts only at runs that update gain
or skew, under the rule of :doc:`estimator` (section Convergence) with the
thresholds CONV_GAIN and CONV_SKEW. It is cleared by an update that is not
quiet, by ``i_override`` and by reset. At the end of every run
``o_converged`` is set when the run was quiet for the offset, the first
counter has reached ``CONV_WIN`` and the second has reached CONV_EPOCHS, or
neither GAIN_EN nor SKEW_EN was set in the run's start cycle. Reset clears
both counters and ``o_converged``.

Loop gains and default steps
----------------------------

Statistics of window ``W`` are turned into an offset result during window
``W + 1`` and swapped in at the start of window ``W + 2``, and the engine reads
the state committed at the start of window ``W + 1``. An offset error ``x``
thus follows ``x(n+2) = x(n+1) - mu x(n)`` with ``mu = 2^-KOe``, which is
stable for ``mu < 1`` and free of overshoot for ``mu <= 1/4``. The ramp of
``KOe`` makes the state follow the running mean of every window since the cold
restart until the step reaches ``2^-KO``. Because the run after the first
update is skipped, a cold start does not overshoot.

The default KO is 8, so after the ramp the loop averages over about 256
windows. A cold start thus ends with the mean of all its windows, which is
what keeps the offset lines low when the input holds signal near a multiple of
``fs / NUM_CH``. Such signal is indistinguishable from an offset within one
window, and it averages out only over many. In the double-precision study
(``make study SET=offset GROUPS=fs16,fs64 BUILDS=2``, noise fs/16 and fs/64
wide at 0.05 to 0.37 fs, seeds 1 to 3) the ramp to KO 8 takes the worst offset
line at (8, 12, 15) from -53.6 to -79.9 dBFS for fs/16 noise and from -44.0 to
-71.0 dBFS for fs/64 noise, against KO 4 without a ramp. At (16, 14, 23) it
takes fs/16 noise from -38.4 to -49.6 dBFS and fs/64 noise from -77.1 to
-93.7 dBFS. The worst lines come from the bands at 0.37 fs, which contain
3 fs/8, where signal and offset cannot be told apart within a window. A fixed
step of ``2^-8`` alone would need about
1,000 windows to remove a cold offset.

Gain and skew move once per estimator epoch. The swap of an update restarts
the epoch, so the next estimate measures the corrected set and an error
follows ``x(n+1) = (1 - 2^-k) x(n)``, which is stable and free of overshoot
for every ``k``. The cold steps KG_COLD and KS_COLD (0 at reset) take the
whole estimated error in the first N_COLD (6) updates, and the tracking steps
KG and KS (1 at reset) take half of it after that, which lowers the noise that
each estimate leaves in the state.

Smaller steps lower the loop noise from random traffic, and larger offset
steps up to ``KO = 2`` remain stable. Leakage is off by default (KL = 0),
because it pulls every coefficient towards zero and leaves a residual of
``2^-KL`` of the correction in proportion to the inverse loop gain.

The default CONV_OFF is set from the spur target of -72 dBFS for a -1 dBFS
tone at ``DATA_W`` 12. A residual offset ``x`` that the loop is still removing
moves the state by ``mu x`` per run, so a run can only be quiet when the
residual is below ``CONV_OFF / mu``. CONV_WIN is 48, three time constants at
``mu = 1/16``, so the residual falls by a further factor of ``e^3`` before
CONVERGED rises, to at most 13100 offset units (0.2 LSB), whose worst image is
-78 dBFS. An update of gain or skew by ``2^-k`` of its estimate is quiet when
the estimated error is below ``2^k`` CONV_GAIN or CONV_SKEW, that is 0.024% of
gain and 0.012% of a sample period at the tracking steps of reset.

The offset unit is tied to the input LSB, so the same spur margin needs
CONV_OFF scaled by ``2^(DATA_W - 12)``, and its reset value is scaled that way
and saturated to the field: 4096 at ``DATA_W`` 10, 8192 at 11, 32768 at 13 and
65535 at 14.

A coherent tone leaves a channel mean of alternating sign in every window,
which moves the offset state by a full update and back, so the state error is
about half an update. This is why CONV_OFF is not smaller. A tone within about
0.035 fs of a blind band still moves the offset by more than CONV_OFF at the
default window, so CONVERGED stays low in that case.

Schedule
--------

The engine runs in phases, and each phase issues at most one multiply per
cycle into the shared multiplier. The multiplier and every wide add or shift
have their own pipeline register, so no stage holds more than one multiply or
one wide add.

.. list-table::
   :header-rows: 1

   * - Phase
     - Work
   * - setup
     - ``N``, ``eN``, ``L`` and the shift amounts, and at a run that ends an
       epoch the start of ``tic_loop_solve``
   * - reciprocal of ``N``
     - 24 divider cycles
   * - means
     - ``m_c``, one multiply per channel
   * - solve
     - at a run that ends an epoch, wait for ``ge_c`` and ``te_c``
   * - update
     - ``x1`` to ``x3``, one channel per cycle, and the sums for the mean
   * - write
     - one channel per cycle, then ``o_loop_done``
