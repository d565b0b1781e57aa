Loop engine
===========

``tic_loop`` turns the snapshot of an eligible window into the next loop state
of every channel. It is a sequential engine with one shared 26 x 26 signed
multiplier and one shift-and-subtract divider. It estimates each channel's
offset, gain and skew error from the snapshot sums, moves the committed loop
state by a fraction ``2^-k`` of the error, applies leakage and the clamps,
removes the mean of gain and skew, and writes the result into the shadow bank
of ``tic_coef``. ``tic_coef`` swaps the result in at the next window start
under the rules of :doc:`interface`.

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
   * - ``i_snap_s1``, ``i_snap_s2``, ``i_snap_x``
     - in
     - ``NUM_CH`` x 48
     - snapshot sums S1, S2 and X per channel
   * - ``i_snap_cnt``
     - in
     - 26
     - accepted words of the snapshot
   * - ``i_state_off``, ``i_state_gain``, ``i_state_skew``
     - in
     - ``NUM_CH`` x 24, 26, 23
     - committed loop state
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

The module has the parameters ``NUM_CH`` and ``DATA_W`` of the block, because
the offset step converts ``s`` units into offset units.

Operation
---------

The engine is idle after reset. In a cycle where ``i_verdict_valid`` and
``i_eligible`` are both high and the engine is idle, it starts, and
``o_loop_start`` is high in the next cycle. An ineligible verdict does
nothing, and a verdict that arrives while the engine is busy is ignored. In
the cycle ``o_loop_start`` is high the engine samples ``i_loop_en`` and
``i_cfg`` and holds them for the run. The snapshot and the committed state
must not change between ``o_loop_start`` and ``o_loop_done``, which holds in
the block because a verdict arrives early in a window and the engine finishes
long before the next window start or snapshot.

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
   * - 4
     - 138
   * - 8
     - 173
   * - 16
     - 261

A parameter whose enable was low at the start keeps its committed value. Its
shadow value is the value of ``i_state_*``, it takes no leakage, no clamp and
no mean removal, and it plays no part in CONVERGED or ``o_clamp_hit``. The
estimates of the other parameters are computed in the same way whatever the
enables are.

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

The snapshot gives, per channel ``c``, the sums ``S1_c``, ``S2_c`` and
``X_c`` (48-bit signed) and the word count ``cnt``. The committed state of a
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
   p   = 2 Em - (L + 1 - eN)                  0 or 1
   sa  = eN + Em - 23
   sb  = L - 23

A window with ``N = 0`` is void. Its offset, gain and skew estimates are all
zero, and the update steps below still run with those zeros.

Channel statistics
------------------

For every channel, with ``m_c`` in units of ``2^(Em - 24)`` ``s`` and
``P_c``, ``C_c`` in units of ``2^(2 Em - 48)`` ``s`` squared:

.. code-block:: text

   S1m_c = sat25( sh(S1_c, sa) )
   m_c   = sat25( rnd(S1m_c * rN, 23) )        mean
   S2m_c = sh(max(S2_c, 0), sb)                 below 2^24
   Xm_c  = sat25( sh(X_c, sb) )
   q_c   = sh(S2m_c * rN, p)
   x_c   = sh(Xm_c * rN, p)
   P_c   = q_c - m_c * m_c                      power about the mean
   C_c   = x_c - m_c * m_(c+1)                  covariance with the next channel

The common exponent follows the largest power of the window, so every power
and covariance keeps at least 22 significant bits however quiet the signal
is. The centring terms use the same ``rN`` as the sums, and the error of
``rN`` (below ``2^-23``) leaves a bias of that order times ``m_c^2``, which
vanishes as the offsets converge.

Window power and normalisation
------------------------------

.. code-block:: text

   Pbar = sh(sum_c P_c, lc)
   Cbar = sh(sum_c C_c, lc)

If ``Pbar <= 0`` or the window is void, every gain and skew estimate is zero.
Otherwise:

.. code-block:: text

   sc    = lo(Pbar) - 22
   Pn    = sh(Pbar, sc)                         in [2^22, 2^23)
   Cn    = sat25( sh(Cbar, sc) )
   Pn_c  = sat25( sh(P_c, sc) )
   Cn_c  = sat25( sh(C_c, sc) )
   rP    = rec(2 Pn)                            1/(2 Pbar) in Pn units ~ rP * 2^-47
   Dc    = Pn - Cn

If ``Dc <= 0`` every skew estimate is zero. Otherwise:

.. code-block:: text

   Q     = Pn * Dc
   LD    = lo(Q)
   rD    = rec(norm(Q))                         1/Q ~ rD * 2^-(24 + LD)

Estimates
---------

The gain error ``e_c`` is ``(P_c - P) / (2 P)`` in units of ``2^-28``, and
the skew error ``a_c`` is in units of ``2^-26`` sample period:

.. code-block:: text

   e_c   = sat27( rnd((Pn_c - Pn) * rP, 19) )

   num_j = Cn_j * (2 Pn) - Cn * (Pn_j + Pn_(j+1))     j = 0 .. NC-1
   v_j   = sat26( sh(num_j, LD - 25) )
   u_j   = rnd(v_j * rD, 24)                   spacing error at boundary j
   t_0   = 0
   t_c   = t_(c-1) - u_(c-1)                   c = 1 .. NC-1
   a_c   = t_c - rnd(sum_c t_c, lc)

   so    = 21 + KO - Em - DATA_W
   f_c   = sat25( rnd(m_c, so) )               offset step in state units

``u_j`` is the spacing error between channel ``j`` and channel ``j + 1``
times the slope of the autocorrelation at one sample, divided by
``P - C``. ``u_(NC-1)`` is not needed, because the spacing errors around the
ring sum to zero. ``f_c`` is ``2^-KO`` times the mean of channel
``c`` converted from ``s`` units to offset state units, one ``s`` unit being
``2^(DATA_W + 3)`` state units.

Update
------

For every enabled parameter and every channel, in this order:

.. code-block:: text

   offset    o1 = O_c + f_c
   gain      g1 = G_c - rnd(e_c, KG)
   skew      k1 = T_c + rnd(a_c, KS)

   leakage   x2 = x1 - rnd(x1, KL)     when KL > 0, else x2 = x1
   clamp     x3 = x2 clamped to [-LIM * 2^10, LIM * 2^10]
   mean      g4 = g3 - rnd(sum_c g3_c, lc)
             k4 = k3 - rnd(sum_c k3_c, lc)
             o4 = o3

``LIM`` is 4096 for offset, 15729 for gain and 1638 for skew. ``x4`` is the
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
     - ``rN``, ``rP``, ``rD``
     - 24 unsigned
   * - ``S1m``, ``Xm``, ``m``
     - 25
     - ``S2m``
     - 24 unsigned
   * - ``q``, ``x``
     - 49, 50
     - ``P_c``, ``C_c``
     - 50, 51
   * - ``Pbar``, ``Cbar``
     - 50, 51
     - ``Pn``, ``Cn``, ``Pn_c``, ``Cn_c``
     - 25
   * - ``Dc``
     - 26
     - ``Q``
     - 48 unsigned
   * - ``e``
     - 27
     - ``num``
     - 51
   * - ``v``, ``u``
     - 26
     - ``t``, ``a``
     - 30, 31
   * - ``f``
     - 25
     - ``o1``, ``g1``, ``k1``
     - 26, 28, 32

Clamp hits and convergence
--------------------------

``o_clamp_hit`` bit ``EN_OFF``, ``EN_GAIN`` or ``EN_SKEW`` is high in the
``o_loop_done`` cycle when that parameter is enabled and ``x3 != x2`` for at
least one channel.

A run is quiet when ``|x4_c - x_c| < CONV_x`` for every enabled parameter
and every channel, where ``x_c`` is the committed value and ``CONV_x`` the
threshold of the parameter (CONV_OFF, CONV_GAIN or CONV_SKEW). A run with no
enabled parameter is quiet. An 8-bit counter of consecutive quiet runs is
cleared by a run that is not quiet and otherwise counts up, stopping at 255.
At the end of every run ``o_converged`` is set to whether that run was quiet
and the counter has reached ``CONV_WIN``, so it is cleared by the first
eligible window that is not quiet. Reset clears the counter and
``o_converged``.

Loop gains and default steps
----------------------------

Statistics of window ``W`` are turned into a result during window ``W + 1``
and swapped in at the start of window ``W + 2``, and the engine reads the
state committed at the start of window ``W + 1``. An error ``x`` thus
follows ``x(n+2) = x(n+1) - mu x(n)``, which is stable for ``mu < 1`` and
free of overshoot for ``mu <= 1/4``. The loop gains ``mu`` are:

.. list-table::
   :header-rows: 1

   * - Loop
     - Gain ``mu``
     - Default step
     - ``mu`` at the default
   * - offset
     - ``2^-KO``
     - KO = 4
     - 1/16
   * - gain
     - ``2^-KG``
     - KG = 4
     - 1/16
   * - skew
     - ``kappa 2^-KS``
     - KS = 4
     - 0.05 to 0.125

For the skew loop ``kappa = -2 pi f cot(pi f)`` for a tone at ``f`` cycles
per sample, and the spectrum-weighted value of that for a broadband signal.
It is 2 near DC, 1.57 at 0.25 fs and 0.82 at 0.40 fs, so the skew gain stays
below 1/8. The differentiator's droop near the band edge lowers it further
and does not bias the result.

With ``mu = 1/16`` an error falls by a factor of ``e`` in about 17 windows.
Offsets of 64 LSB fall to 0.3 LSB, gains of 3% to 0.02% and skews of 1% to
0.01% of a sample period in 80 to 100 windows of ``2^12`` samples, well inside
the 512 windows that ``2^24`` samples per channel allow at ``NUM_CH`` 8.
Smaller steps lower the loop noise from random traffic by ``sqrt(2)`` per
step, and larger steps up to ``k = 2`` remain stable. Leakage is off by
default (KL = 0), because it pulls every coefficient towards zero and leaves
a residual of ``2^-KL`` of the correction in proportion to ``1/mu``.

The default CONV thresholds are set from the spur target of -72 dBFS for a
-1 dBFS tone at ``DATA_W`` 12. A residual error ``x`` that the loop is still
removing moves the state by ``mu x`` per run, so a run can only be quiet when
the residual is below ``CONV_x / mu``. CONV_WIN is 48, three time constants at
``mu = 1/16``, and the residual falls by a further factor of ``e^3`` (at
least ``e^2.5`` for the skew loop) before CONVERGED rises. The table gives the
largest residual left at that point and the worst image it can cause.

.. list-table::
   :header-rows: 1

   * - Register
     - Default
     - Residual when CONVERGED rises
     - Worst image
   * - CONV_OFF
     - 16384
     - 13100 offset units, 0.2 LSB
     - -78 dBFS
   * - CONV_GAIN
     - 32768
     - 26200 gain units, 0.01%
     - -81 dBFS
   * - CONV_SKEW
     - 4096
     - 7000 skew units, 0.01% of a sample period
     - -72.5 dBFS at 0.40 fs
   * - CONV_WIN
     - 48
     -
     -

The table is for ``DATA_W`` 12. The offset unit is tied to the input LSB, so
the same spur margin needs CONV_OFF scaled by ``2^(DATA_W - 12)``, and its
reset value is scaled that way and saturated to the field: 4096 at ``DATA_W``
10, 8192 at 11, 32768 at 13 and 65535 at 14.

Steady updates that do not come from a residual are larger than the residual
they leave. A coherent tone leaves a channel mean of alternating sign in
every window, which moves the offset state by a full update and back, so the
state error is about half an update. This is why the thresholds are not
smaller. A tone within about 0.035 fs of a blind band still moves the offset
by more than CONV_OFF at the default window, and broadband noise moves the
skew state by more than CONV_SKEW at the default step, so CONVERGED stays low
in both cases.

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
     - ``N``, ``eN``, ``L`` and the shift amounts
   * - reciprocal of ``N``
     - 24 divider cycles
   * - means
     - ``m_c``, one multiply per channel
   * - statistics
     - ``q_c``, ``m_c^2``, ``x_c``, ``m_c m_(c+1)``, four multiplies per
       channel, and the sums of ``P_c`` and ``C_c``
   * - normalisation
     - ``Pn``, ``Cn`` and ``Q``, then ``rP`` in 24 divider cycles while every
       ``P_c`` and ``C_c`` is scaled to ``Pn_c`` and ``Cn_c``
   * - estimates
     - ``e_c`` and ``num_j``, three multiplies per channel, while ``rD`` is
       computed
   * - spacing
     - ``u_j`` and the running sum ``t_c``, one multiply per boundary
   * - update
     - ``x1`` to ``x3``, one channel per cycle, and the sums for the mean
   * - write
     - one channel per cycle, then ``o_loop_done``
