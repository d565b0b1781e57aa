Equalizer solve and update
==========================

``tic_eq_solve`` turns the epoch sums of the equalizer's estimator into the
next loop state of every channel and order. At an epoch end it reads each
mode's right-hand side ``U`` and Hermitian matrix ``S``, solves the ridged
system by an LDL^T factorisation in fixed point, forms each channel's
estimate by the inverse mode DFT without mode 0, steps the loop state by
``2^-k`` of the estimate, applies leakage, the clamps and the mean removal,
and writes the result to the shadow bank of ``tic_eq_coef``. A commit pulse
with the tags of the epoch end then asks the bank to make the set active.

All arithmetic is on integers and is exact unless a rounding is written. One
pipelined 48 x 48 multiplier, built from nine 16 x 16 partial products, does
every product of the solve and the inverse DFT for all modes. Reciprocals of
the pivots come from the restoring divider of the calibration engine
(``tic_loop_recip``), so no divide operator is used. The run takes a fixed number of cycles for a
given ``NUM_CH`` and ``EQ_SHAPES``.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Name
     - Default
     - Meaning
   * - ``NUM_CH``
     - 8
     - channels ``M`` (4, 8 or 16), modes ``k = 1 .. M/2``
   * - ``EQ_SHAPES``
     - 3
     - shapes (2 or 3), so ``R = EQ_SHAPES + 2`` orders ``p = 0 .. R - 1``

Package constants of ``tic_eq_pkg`` used here:

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``EQ_SOLVE_FRAC`` (``F``)
     - 30
     - fraction bits of the normalised matrix, factors and solution
   * - ``EQ_SOLVE_W``
     - ``F + 18`` (48)
     - width of every solve value and multiplier operand
   * - ``EQ_REC_W``
     - ``F + 2`` (32)
     - width of the pivot reciprocals
   * - ``EQ_STATE_W``, ``EQ_STATE_FRAC``
     - 28, 10
     - loop state, in units of ``2^-30`` (``2^-10`` coefficient LSB)
   * - ``eq_coef_clamp(p)``
     - 65,536, 32,768, 131,071
     - clamp of order 0, order 1 and the shapes, in coefficient LSBs
   * - ``eq_sels(EQ_SHAPES)``
     - 28 or 40
     - sums per mode on the read port

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1 each
     - word clock and synchronous active-low reset
   * - ``i_start``
     - in
     - 1
     - epoch end with the sums ready, one cycle, must be low while ``o_busy``
       is high
   * - ``i_tag_swap``, ``i_tag_track``
     - in
     - ``SWAP_W`` each
     - swap counter and tracking-entry count at the epoch end, sampled with
       ``i_start``
   * - ``o_busy``
     - out
     - 1
     - a run is in progress, from the cycle after ``i_start`` to the
       ``o_done`` cycle included
   * - ``o_rd_en``
     - out
     - 1
     - read of sum ``o_rd_sel`` of mode ``o_rd_mode + 1``
   * - ``o_rd_mode``
     - out
     - ``max(1, log2(M/2))``
     - mode of the read, less one
   * - ``o_rd_sel``
     - out
     - ``EQ_SEL_W``
     - sum within the mode: ``U_0`` to ``U_(R-1)``, then ``S_pq`` for
       ``p <= q`` row by row, each entry as its real part and then its
       imaginary part
   * - ``i_rd_data``
     - in
     - ``EQ_SUM_W``
     - the sum read in the previous cycle, two's complement
   * - ``i_state``
     - in
     - ``M`` x ``MAX_ORDERS`` x ``EQ_STATE_W``
     - committed loop state, stable while busy
   * - ``o_shd_we``
     - out
     - 1
     - shadow write of ``o_shd_state`` to channel ``o_shd_ch``, order
       ``o_shd_order``
   * - ``o_shd_ch``, ``o_shd_order``
     - out
     - ``log2(M)``, 3
     - address of the shadow write
   * - ``o_shd_state``
     - out
     - ``EQ_STATE_W``
     - new loop state
   * - ``o_commit``
     - out
     - 1
     - the shadow set is complete, one cycle after its last write
   * - ``o_commit_swap``, ``o_commit_track``
     - out
     - ``SWAP_W`` each
     - the tags of the run, valid with ``o_commit``
   * - ``i_order_en``
     - in
     - ``MAX_ORDERS``
     - order enables, bit ``p`` for order ``p``
   * - ``i_ridge``
     - in
     - 5
     - RIDGE, the ridge is ``2^-RIDGE`` of each diagonal entry
   * - ``i_k_track``, ``i_k_cold``
     - in
     - ``MAX_ORDERS`` x 4 each
     - tracking and cold step shifts per order
   * - ``i_n_cold``
     - in
     - 4
     - N_COLD, updates made with the cold steps
   * - ``i_kl``
     - in
     - 5
     - leakage shift KL, 0 is off
   * - ``i_conv_th``
     - in
     - ``MAX_ORDERS`` x 16
     - convergence threshold per order, in state units
   * - ``i_conv_epochs``
     - in
     - 4
     - CONV_EPOCHS
   * - ``i_cold_restart``
     - in
     - 1
     - clears the update count and the quiet count while high (an apply or
       a return to tracking)
   * - ``o_converged``
     - out
     - 1
     - CONVERGED
   * - ``o_held``
     - out
     - ``M/2``
     - held modes of the last run, bit ``k - 1`` for mode ``k``
   * - ``o_clamp``
     - out
     - ``MAX_ORDERS``
     - a clamp acted on order ``p`` in this run, with ``o_done``
   * - ``o_done``
     - out
     - 1
     - the run has ended, one cycle

Every input of the settings group and both tags are sampled in the cycle of
``i_start`` and held for the run, except ``i_cold_restart``, which acts in
every cycle. The sums must not change while the unit is busy.

Operation
---------

A run reads the sums of mode 1 to mode ``M/2`` in turn and solves each mode
before the next is read. After the last mode it forms the estimates of every
order and channel and updates them. It then writes the new state for every
channel of orders ``0 .. R - 1`` in the order ``p`` outer, channel inner, one
write per cycle. A disabled order writes its committed state. ``o_commit``
and ``o_done`` are high in the cycle after the last write, together with
``o_clamp``, ``o_commit_swap`` and ``o_commit_track``. ``o_converged`` and
``o_held`` take their new values in the cycle after ``o_done``.

A run in which every mode is held, or no order is enabled, makes no shadow
write and no commit. ``o_done`` is then high alone, ``o_held`` is updated,
and the update count, the quiet count and CONVERGED keep their values.

The estimator must scale its sums so that ``S a = U`` holds with ``a`` in
coefficient units, a coefficient of 1.0 being ``2^20`` coefficient LSBs. Any
scaling of its response table is undone there.

Notation
--------

``F`` is ``EQ_SOLVE_FRAC`` and ``W`` is ``EQ_SOLVE_W``. ``R`` is the number of
orders, ``en_p`` is bit ``p`` of ``i_order_en`` for ``p < R``, ``M`` is
``NUM_CH`` and ``lc = log2(M)``.

.. list-table::
   :header-rows: 1

   * - Function
     - Value
   * - ``sh(x, t)``
     - ``floor(x / 2^t)`` for ``t >= 0``, ``x 2^-t`` for ``t < 0``
   * - ``rnd(x, t)``
     - ``floor((x + 2^(t-1)) / 2^t)`` for ``t > 0``, ``sh(x, t)`` for
       ``t <= 0``
   * - ``satN(x)``
     - ``x`` clamped to ``[-2^(N-1), 2^(N-1) - 1]``
   * - ``lo(x)``
     - ``floor(log2(x))`` for ``x > 0``
   * - ``|x|``
     - magnitude of a 64-bit sum, as a 64-bit unsigned number

A complex value ``x`` has parts ``x.re`` and ``x.im``, each an integer. A
product of complex values is formed from its four real products, and every
sum of products is exact before the rounding that is written.

Normalisation
-------------

``S_pq`` (``p <= q``) and ``U_p`` are the sums of one mode as read. The
imaginary part of ``S_pp`` is not used. Each order gets its own power-of-two
scale from its diagonal entry, so that the normalised diagonal lies in
``[2^(F-2), 2^F)``, and the right-hand side gets one more exponent:

.. code-block:: text

   s_p  = floor((lo(S_pp.re) - F + 2) / 2)     en_p and S_pp.re > 0
   s_p  = 0                                    otherwise
   m_p  = lo(|U_p.re| OR |U_p.im|) - s_p       en_p and U_p != 0
   nu   = max over those p of m_p - F + 1, or 0 when there is none

   T_pq = satW( rnd(S_pq, s_p + s_q) )         en_p and en_q, p <= q
   T_pp = T_pp + rnd(T_pp, RIDGE)              en_p
   V_p  = satW( rnd(U_p, s_p + nu) )           en_p

Every ``V_p`` has a magnitude below ``2^F`` in each part. For a disabled order
the row and column of ``T`` are zero, ``T_pp = 2^F`` and ``V_p = 0``, so its
estimate is zero and it takes no part in the fit of the other orders. The
lower triangle is ``T_qp.re = T_pq.re`` and ``T_qp.im = satW(-T_pq.im)``, and
the imaginary part of ``T_pp`` is zero. In these units the system reads
``T x = V`` with ``x_p = 2^(s_p - nu) a_p`` for the estimate ``a_p`` in
coefficient units (1.0 is a coefficient of 1).

A scale per order costs one exponent per order and keeps a weakly excited
shape at full precision. It also bounds the factors of a positive
semidefinite ``S``: every ridged pivot is at least ``2^-RIDGE`` of its
diagonal entry, so with diagonals within a factor of 4 every ``|L_ij|`` stays
below ``2^(RIDGE/2 + 2)``, and the 17 integer bits of ``W`` hold it for RIDGE
up to 28. The solution ``x`` can reach about ``2^(RIDGE + 3)`` on a system
that only the ridge keeps regular, so above RIDGE 14 it can saturate in that
case.

Hold rule
---------

A mode is held when an enabled order has ``S_pp.re <= 0`` (which includes a
mode whose diagonal is all zero), or when a pivot ``d_j`` below is at or below
zero. A held mode has ``a = 0`` and adds nothing to the estimates. Its sums
are still read and its factorisation still runs, so the cycle count does not
depend on the data.

Factorisation
-------------

For ``j = 0 .. R - 1`` in turn, with ``E`` and ``L`` the lower triangles
written by the earlier columns:

.. code-block:: text

   v_ij = satW( rnd(2^F T_ij - sum_{k<j} E_ik conj(L_jk), F) )    i = j .. R - 1
   d_j  = v_jj.re,  E_ij = v_ij (i > j)
   e_j  = lo(d_j)
   n_j  = sh(d_j, e_j - (REC - 1))                   in [2^(REC-1), 2^REC)
   q_j  = floor((2^(2 REC - 1) - 1) / n_j)           in [2^(REC-1), 2^REC - 1]
   L_ij = satW( rnd(E_ij q_j, REC + e_j - F) )        i = j + 1 .. R - 1

``REC`` is ``EQ_REC_W``. The imaginary part of ``v_jj`` is not formed, and
``v_i0 = T_i0``. ``L_ij`` is ``E_ij / d_j`` with ``F`` fraction bits, and each
of its parts is rounded on its own. When ``d_j <= 0`` the mode is held, and
``e_j = 0`` and ``n_j = 2^(REC-1)`` are used instead, which keeps the cycle
count.

Solution
--------

.. code-block:: text

   z_i = satW( rnd(2^F V_i - sum_{k<i} L_ik z_k, F) )          i = 0 .. R - 1
   y_i = satW( rnd(z_i q_i, REC + e_i - F) )
   x_i = satW( rnd(2^F y_i - sum_{k>i} conj(L_ki) x_k, F) )    i = R - 1 .. 0

``z_0 = V_0`` and ``x_(R-1) = y_(R-1)``. Each value is written over the
previous one in a single vector, so ``z``, ``y`` and ``x`` need one vector of
``R`` complex entries.

Mode estimates
--------------

For a mode ``k`` that is not held, and every order:

.. code-block:: text

   A_kp = sat32( rnd(x_p, F - 30 - nu + s_p) )

``A_kp`` is ``a_kp`` in loop state units (``2^-30``). A held mode has
``A_kp = 0``. Saturation at 32 bits lies at 2.0 in coefficient units, sixteen
times the widest clamp, so a saturated estimate still takes the state to its
clamp.

Channel estimates
-----------------

The estimates are the real parts of the inverse mode DFT without mode 0, with
the convention of the calibration engine's estimator: ``a_k`` is the mode-``k``
DFT ``(1/M) sum_c g_c exp(-j 2 pi k c / M)`` of the channels' coefficient
errors, so the estimate is the error less its mean over channels. ``cw[i]``
and ``sw[i]`` are ``round(2^30 cos(2 pi i / 16))`` and
``round(2^30 sin(2 pi i / 16))``, ``i = 0 .. 15``, a fixed table. With
``i_kc = ((k c) mod M) 16 / M``, ``w_k = 2`` for ``k < M/2`` and ``w_{M/2} = 1``:

.. code-block:: text

   e_cp = rnd( sum_{k=1..M/2} w_k (A_kp.re cw[i_kc] - A_kp.im sw[i_kc]), 30 )

``e_cp`` is in state units and fits 38 bits.

Update
------

Every enabled order ``p`` and channel ``c``, with ``X_cp`` the committed state:

.. code-block:: text

   x1 = X_cp - rnd(e_cp, K_p)
   x2 = x1 - rnd(x1, KL)          when KL > 0, else x2 = x1
   x3 = x2 clamped to [-C_p 2^10, C_p 2^10],  C_p = eq_coef_clamp(p)
   x4 = sat28( x3 - rnd(sum_c x3_c, lc) )

``K_p`` is the cold step ``i_k_cold[p]`` when the update count ``n`` is below
N_COLD, and the tracking step ``i_k_track[p]`` otherwise, chosen at the start
of the run. ``x4`` is written to the shadow bank. The final saturation can
act only on a shape order, when its channels sit near opposite clamps. A disabled order writes
``X_cp`` and takes no step, leakage, clamp or mean removal.

The update count ``n`` (4 bits, stopping at 15) counts the runs that commit,
and goes up in the cycle after the commit. Reset clears it, and so does
``i_cold_restart`` in every cycle it is high, which takes priority over a
commit in the same cycle. A commit that the bank discards still counts.

Clamps and convergence
----------------------

``o_clamp[p]`` is high with ``o_done`` when order ``p`` is enabled and, for
some channel, ``x3 != x2`` or the final saturation acted.

A run that commits is quiet when ``|x4_cp - X_cp| < i_conv_th[p]`` for every
channel of every enabled order. A 4-bit quiet count (stopping at 15) goes up
at every quiet run and is cleared by a run that commits and is not quiet, by
``i_cold_restart`` and by reset. At the end of every committing run
``o_converged`` is set when the run was quiet and the count, this run
included, has reached CONV_EPOCHS, and is cleared otherwise. Reset clears it.
``i_cold_restart`` leaves ``o_converged`` alone until the next commit.

Note that the clamps act before the mean removal, so a state at a clamp can
leave it again by the mean of the other channels. At the next run the clamp
takes it back, and such runs are not quiet until the channels settle inside
the clamps.

Widths
------

.. list-table::
   :header-rows: 1

   * - Value
     - Bits (signed)
     - Value
     - Bits (signed)
   * - ``T``, ``V``, ``v``, ``L``, ``z``, ``y``, ``x``
     - 48, saturated
     - ``q``
     - 32 unsigned
   * - sums of products
     - 100
     - ``A``
     - 32, saturated
   * - ``e``
     - 38
     - ``x1``, ``x2``
     - 40
   * - ``x3``
     - 28
     - ``x4``
     - 28, saturated

Choice of the width
-------------------

``F = 30`` is the least width allowed for the equalizer's solve, 30 fraction
bits after normalisation, and is kept until the condition numbers of ``S``
are measured in the model. A system of condition number ``kappa`` loses about
``log2(kappa)`` bits, so at ``kappa`` up to ``10^4`` the estimate keeps about
17 significant bits, about one coefficient LSB for an estimate at the widest
clamp. A larger ``F`` needs
only the package constant, with ``EQ_SOLVE_W`` and ``EQ_REC_W`` following and
the reciprocal taking ``EQ_REC_W`` cycles.

Schedule
--------

The unit works in phases. Each issues at most one product per cycle into the
shared multiplier, whose product appears four cycles after issue. The sum of a
job's products, its rounding and its write take three more stages, so a phase
of ``n`` products lasts ``n + 7`` cycles and the next phase reads its results.
A job with a base term (``2^F T_ij``, ``2^F V_i``, ``2^F y_i``) issues it as
one more product with the constant ``2^F``. Every wide add has its own
pipeline stage.

.. list-table::
   :header-rows: 1

   * - Phase
     - Work
     - Cycles
   * - normalisation
     - read every sum, leading ones, ``s_p`` and ``nu``, read again, scale,
       ridge, write ``T`` and ``V``
     - ``2 SELS + 8``
   * - reciprocal ``j``
     - leading one of ``d_j``, the restoring divider
     - ``REC + 3``
   * - column ``j``
     - ``L_ij`` after the reciprocal, then ``v_i(j+1)``
     - ``2 (R - 1 - j) + 7``, then ``(2 (R - 2 - j) + 1)(2 j + 3) + 7``
   * - forward ``i``, back ``i``
     - ``z_i`` or ``x_i``
     - ``2 (2 i + 1) + 7`` and ``2 (2 (R - 1 - i) + 1) + 7``
   * - diagonal, estimates
     - ``y_i`` and ``A_kp``
     - ``2 R + 7`` each
   * - inverse DFT
     - ``e_cp``, ``M`` products each, streamed into the update
     - ``R M^2 + 7``
   * - update
     - step, leakage, clamp, mean, ``R M`` shadow writes, commit
     - ``R M + 9``

``SELS`` is ``eq_sels(EQ_SHAPES)``. With ``MODE`` the sum of the per-mode
phases (427 cycles at ``R = 4`` and 601 at ``R = 5``), a run that commits
has ``o_done`` high ``(M/2) MODE + R M^2 + R M + 16`` cycles after the
``i_start`` cycle. A run without a commit has ``o_done`` high
``(M/2) MODE + 1`` cycles after the ``i_start`` cycle.

Cycle count
-----------

The count is fixed for a build and does not depend on the data. The budget is
one epoch of the shortest length, 16,384 cycles at one block per 1,024 word
clocks and 2^4 blocks.

.. list-table::
   :header-rows: 1

   * - ``NUM_CH``, ``EQ_SHAPES``
     - Cycles
     - Share of the budget
   * - 4, 2
     - 950 (measured)
     - 6 %
   * - 4, 3
     - 1,318
     - 8 %
   * - 8, 2
     - 2,012
     - 12 %
   * - 8, 3
     - 2,780 (measured)
     - 17 %
   * - 16, 2
     - 4,520
     - 28 %
   * - 16, 3
     - 6,184 (measured)
     - 38 %

The measured counts come from the unit testbench, and the others from the
formula above.

Testbench
---------

The unit testbench (``dv/eq/unit/solve``) runs the builds (8, 3), (4, 2) and
(16, 3). Every run is compared bit for bit with a C++ model of this page, and
the model's channel estimates ``e_cp`` are compared with a double-precision
LDL^T solve of the same ridged sums and the inverse DFT. The bound is
``8 + 2^-18 kappa max|e|`` state units, where ``kappa`` is the 1-norm
condition number of the diagonally scaled ridged system of the mode. The
cases are random well-conditioned systems over sum magnitudes from ``2^20`` to
``2^58``, orders whose diagonals differ by up to ``2^24``, nearly singular
systems at RIDGE 2 to 16, the hold rule, every pattern of order enables, the
steps, the cold count and leakage, the clamps and the mean removal, CONVERGED
over a sequence of runs, the tags and the cycle count.
