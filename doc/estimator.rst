Gain and skew estimator
=======================

The estimator measures the gain and skew residuals of the corrected output
from the cross-spectrum of short FFT blocks. A block of 512 consecutive output
samples is windowed and transformed, and for every spatial mode ``k`` the
products ``Y(f + s_k) Y*(f)`` are summed with weights that favour bins whose
image falls where the spectrum is empty. At the end of an estimator epoch
``tic_loop`` solves a 2 x 2 system per mode and turns the mode estimates into
per-channel gain and skew steps. The offset loop, the correction datapath, the
swap rules and the 12-cycle latency are unchanged.

The spectral path sits in ``tic_stats`` beside the window statistics. It reads
the same 13-bit sample ``s`` as the statistics and the invalid part of their
word gate, both of which ``tic_qual`` supplies (:doc:`microarchitecture`). All
arithmetic below is on integers and is exact unless a rounding is written.

Notation
--------

``M`` is ``NUM_CH``, ``L = 512 / M`` is the bin spacing of the modes and
``s_k = k L`` is the shift of mode ``k``. Bins are numbered ``f = 0 .. 511``
and taken modulo 512. ``nu(f)`` is the signed bin, ``f`` for ``f < 256`` and
``f - 512`` otherwise. ``sh``, ``rnd``, ``lo`` and ``satW`` are those of
:doc:`loop`. ``>>>`` is an arithmetic shift right, that is ``floor`` of the
division by the power of two.

A bin is masked when its circular distance to the nearest multiple of ``L``
is at most ``MASK``. DC, the offset lines at ``k fs / M`` and their window
spread sit in the masked bins. ``MASK`` is 2.

Timeline
--------

The estimator counts word slots from the first window after reset, every slot
whether or not it holds a valid word, in an 11-bit slot counter that wraps
every 2,048 slots. A capture can start only where the counter is 512, so there
is at most one block every 2,048 word slots. Windows are multiples of 1,024
word slots long and start where the count since reset is a multiple of 1,024,
so a capture never straddles a window start, and it lies in one qualifier
block. The offset of 512 puts every completion 576 slots after a multiple of
1,024, after the verdict of a window that ended there. With captures at 0 every
completion would fall 64 slots after a window start, before its verdict, and
every block would be dropped at the shortest windows.

.. list-table::
   :header-rows: 1

   * - Word slots from the capture start
     - Work
   * - 0 to 31
     - capture of the 32 words of the block
   * - 32 to about 1,300
     - window, 256-point complex FFT and split stage into spectrum buffer ``j mod 2``
   * - 2,048 to 4,095
     - cross-spectral sums and ``P`` of the block, read from that buffer
   * - 4,160
     - completion: the block's sums are folded or the block is dropped

The completion instant is fixed at 4,160 word slots after the capture start,
so the block's fate does not depend on the engines' own latency. Every engine
is sized to finish its work on one block within 2,048 word slots.

A capture starts at every slot where the counter is 512, except while weights
are being formed (below). Every capture is counted
as used or dropped at its completion. The block is dropped, and counted in
EST_DROP, when any of these holds:

* one of its 32 words was invalid-gated by the word gate of the statistics
  (:doc:`microarchitecture`), is a bypass word, or carries an overrange flag
  in any lane;
* one of the four qualifier sub-blocks of its capture is quiet, that is
  ``L^2 < POW_MIN * 2^14`` in the sub-block test (:doc:`microarchitecture`,
  qualifier);
* the qualifier block that holds it fails any of the qualifier's block tests
  (:doc:`microarchitecture`, qualifier);
* its completion falls after a window end and no later than the verdict of
  that window;
* a restart (below) took effect after its capture start and no later than
  its completion;
* an estimator epoch ended after its capture start and no later than its
  completion.

Within one word slot a restart takes effect first, then a verdict with its
fold and any epoch end, then a completion, then a capture start.

A tone-gated word does not drop its block. The tone gate protects the channel
means of the offset loop, while a tone at ``k fs / M`` falls in the masked
bins, and a block that a tone leaves blind still fails its qualifier block.
Noise near 3 fs/8 can tone-gate most words, and dropping on them would leave
too few blocks to end an epoch.

A quiet sub-block marks a capture that holds the edge of a burst, and such a
capture passes the qualifier block around it because that block holds plenty
of signal. The edge spreads a tone over every bin, the fit reads the spread in
the upper bin of each pair as an image, and the small ``P`` of those bins gives
them large weights.

Otherwise the block is used, and in every epoch after the first its
cross-spectral sums are added to the window sums. A block is attributed to the
window in which it completes.

``P`` only weights the fit, so it takes blocks on a simpler rule. A block adds
``|Y(f)|^2`` to ``P`` during its cross-spectral pass when none of the first
three drop reasons holds, whatever happens to it later. The first epoch counts
the blocks added to ``P``.

Transform
---------

Capture
~~~~~~~

The block is ``s[n]``, ``n = 16 w + l``, for word ``w = 0 .. 31`` and lane
``l = 0 .. 15``, so ``n`` is the sample's position in time and lane 0 of word
0 is channel 0.

Window
~~~~~~

.. code-block:: text

   win[n] = round(32767 * (0.35875 - 0.48829 cos(2 pi n / 512) + 0.14128 cos(4 pi n / 512)
                                    - 0.01168 cos(6 pi n / 512)))
   x[n]   = (s[n] * win[n] + 2^11) >>> 12                  16 bits signed

``win`` is the periodic four-term Blackman-Harris window, rounded to nearest,
15 bits unsigned. It runs from 2 at ``n = 0`` (1.97 before rounding) to 32,767
at ``n = 256``. It is a generated constant table, computed in double
precision. No value is a tie, and the nearest, ``win[42]`` and ``win[470]``,
come from 204.499413. ``x`` lies in ``[-32767, 32759]``.

The highest sidelobe of the window is 92 dB below its peak, which keeps a
tone's own product out of the pairs beyond its main lobe (Normalisation and
hold).

Packing
~~~~~~~

The 512 real samples are packed into 256 complex points,
``z[m] = x[2m] + j x[2m+1]``, ``m = 0 .. 255``.

FFT stages
~~~~~~~~~~

Eight constant-geometry radix-2 stages with decimation in frequency take
``v_0 = z`` to ``v_8``. Stage ``t = 0 .. 7`` computes, for ``i = 0 .. 127``:

.. code-block:: text

   a = v_t[i],  b = v_t[i + 128]
   u = a + b
   d = a - b
   e = (i >>> t) << t                       twiddle index, 0 .. 127
   p = d * W(2 e)                           exact complex product
   v_(t+1)[2 i]     = (u + h) >>> sg_t       componentwise
   v_(t+1)[2 i + 1] = (p + 2^14 h') >>> (15 + sg_t)

with ``h = 2^(sg_t - 1)`` when ``sg_t > 0`` and ``h = 0`` otherwise, and
``h' = 2^sg_t``, so both outputs are rounded half up. ``W`` is the 17-bit
twiddle table:

.. code-block:: text

   Wre(q) = round( 32768 cos(pi q / 256))
   Wim(q) = round(-32768 sin(pi q / 256))        q = 0 .. 255

so ``W(q)`` is ``2^15 exp(-j 2 pi q / 512)`` and ``W(2 e)`` is the 256-point
twiddle ``2^15 exp(-j 2 pi e / 256)``. No value is a tie. The product
``p = d * W`` is ``(dre Wre - dim Wim) + j (dre Wim + dim Wre)`` with ``d``
17 bits signed.

The stage shift ``sg_t`` is the block scaling. It is chosen from the stage's
whole input ``v_t``:

.. list-table::
   :header-rows: 1

   * - Largest input component
     - ``sg_t``
   * - every component of ``v_t`` in ``[-2^13, 2^13)``
     - 0
   * - otherwise, every component in ``[-2^14, 2^14)``
     - 1
   * - otherwise
     - 2

With these shifts every component of ``v_(t+1)`` has a magnitude of at most 23,172,
so every stage input and output fits 16 bits signed. The engine knows ``sg_t``
before stage ``t`` starts, because it tracks the range of every value it
writes in stage ``t - 1`` (of ``z`` for stage 0).

After the eight stages ``Z[q] = v_8[bitrev8(q)]`` for ``q = 0 .. 255``, where
``bitrev8`` reverses the eight bits of ``q``. ``Z`` is the 256-point DFT of
``z`` scaled by ``2^-(sg_0 + .. + sg_7)`` and rounded.

Split stage
~~~~~~~~~~~

The split stage turns ``Z`` into the 512-point real DFT of ``x``. For
``q = 0 .. 128``, with indices of ``Z`` modulo 256:

.. code-block:: text

   A  = Z[q]
   B  = conj(Z[256 - q])
   S  = A + B
   D  = A - B
   p  = W(q) * D                              exact complex product
   jp = j p = -pim + j pre
   Y[q]       =       (2^15 S - jp + 2^(15 + sg_8)) >>> (16 + sg_8)
   Y[256 - q] = conj( (2^15 S + jp + 2^(15 + sg_8)) >>> (16 + sg_8) )

each componentwise. For ``q = 0`` the two lines give bins 0 and 256. For
``q = 128`` only the first line is used, and it gives bin 128. ``sg_8`` is chosen from ``Z`` by the same table as the
stages. Every component of ``Y`` has a magnitude below 19,779 and fits 16 bits
signed.

The block exponent is ``E = sg_0 + sg_1 + .. + sg_8``, from 0 to 18, so
``Y[f] 2^E`` approximates ``sum_n x[n] exp(-j 2 pi f n / 512)``. The bins
above 256 follow from ``Y[512 - f] = conj(Y[f])``. ``Y[0]`` and ``Y[256]``
are real.

Cross-spectral sums
-------------------

Per-block sums
~~~~~~~~~~~~~~

The weights ``r[f]`` are 16 bits unsigned with ``r[512 - f] = r[f]``, and
``r[f] = 0`` for a masked bin. For every mode ``k = 1 .. M/2`` and every bin
``f = 0 .. 511``, with ``g = (f + s_k) mod 512``, a pair where neither ``f`` nor
``g`` is masked adds:

.. code-block:: text

   Cre = Yre[g] Yre[f] + Yim[g] Yim[f]          C = Y[g] conj(Y[f])
   Cim = Yim[g] Yre[f] - Yre[g] Yim[f]
   q   = Yre[f]^2 + Yim[f]^2
   ure = (r[g] Cre) >>> 16
   uim = (r[g] Cim) >>> 16
   w   = (r[g] q) >>> 16

   bU_k += ure + j uim
   bV_k += nu(f) ure + j nu(f) uim
   bS0_k += w
   bS1_k += nu(f) w
   bS2_k += nu(f)^2 w

``Cre``, ``Cim`` and ``q`` are below ``2^30`` in magnitude, so ``ure``, ``uim``
and ``w`` are too. Over the 512 bins of one block the sums fit the widths
below and never wrap.

.. list-table::
   :header-rows: 1

   * - Block sum
     - Bits, signed
   * - ``bU`` (each part), ``bS0``
     - 40
   * - ``bV`` (each part), ``bS1``
     - 48
   * - ``bS2``
     - 56

The order of the additions does not change the result, because every sum is
exact.

Power
~~~~~

For ``f = 1 .. 255`` a block that passes the rule of the timeline adds to the weight statistic
``P[f] += sat48u( (q[f] << 2E) >>> 16 )``, saturating at ``2^48 - 1``. ``P[0]``
and ``P[256]`` are masked at every ``NUM_CH`` and are not kept. A saturated
``P[f]`` gives that bin a weight near zero, which is harmless, so it sets no
flag. ``P`` is zero after reset.

Folding
~~~~~~~

At its completion a used block's sums are scaled by its exponent and added to
the window sums, ``x_win = sat64(x_win + sh(x_blk, 16 - 2E))`` for each of the
seven sums of each mode. The sum is formed exactly (the shifted block sum can
reach 76 bits) and then saturated to ``[-2^63, 2^63 - 1]``, and a saturation
sets the estimator's sticky flag (STICKY.EST_SAT). The window sums and the epoch sums are 64 bits signed.

At the verdict of a window the window sums fold into the epoch sums with the
same saturating add when the window is eligible (:doc:`loop`), and are cleared
either way, together with the window's used-block count. Between a window end
and its verdict no block completes into the window sums, which is why such a
block is dropped.

Epochs
------

The estimator runs in epochs. The first epoch after reset only gathers ``P``:
it ends at the first window verdict at which ``P`` holds at least 16 used
blocks, and it gives no update. Every later epoch gathers ``P`` and the sums,
and ends at the verdict of an eligible window after whose fold the epoch holds
at least ``2^EST_LOG2`` folded blocks, or ``2^EST_COLD_LOG2`` while the step
schedule is in its cold phase (:doc:`loop`). ``EST_LOG2`` and
``EST_COLD_LOG2`` are sampled at that verdict.

When an epoch ends:

1. ``tic_loop`` is told, with the verdict, that the run ends an epoch (the
   first epoch excepted), and it
   reads the epoch sums during the run. They do not change until the next
   verdict.
2. Every block in flight is dropped, and no capture and no cross-spectral
   pass starts until new weights are formed. A pass that is running at the
   epoch end runs to its end, and its block still adds to ``P`` under the rule
   of the timeline.
3. Weights are formed from ``P`` (below), starting in the cycle after that
   pass ends, or after the epoch end when no pass runs. ``P`` is cleared as
   they are formed, and the epoch counter EST_EPOCH counts up.

The epoch sums and the epoch's folded-block count are cleared at the next
verdict, before that verdict's fold.

A restart is a swap that takes a loop result with a gain or skew update, or an
override. It takes effect in the word slot where the first word of the window
that it starts reaches ``tic_stats``. The epoch sums, the window sums and the
folded-block count are cleared, and every block in flight is dropped, so an
epoch restarts under the set that its blocks measure. ``P`` and the weights are
kept across a restart. Gain and skew change at no other swap, because a loop
run that gives no gain or skew update writes their committed values.

Weights
~~~~~~~

.. code-block:: text

   Ptot  = sum of P[f] over the unmasked f in 1 .. 255
   F     = max(1, Ptot >> (8 + FLOOR_LOG2))
   r[f]  = min(65535, floor(2^16 F / (P[f] + F)))     unmasked f in 1 .. 255
   r[f]  = 0                                          masked f

``r[256 + f]`` and ``r[256 - f]`` follow by symmetry. ``F`` is
``2^-FLOOR_LOG2`` times the mean power per bin, because the unmasked bins of
1 to 255 hold about half of the 512. The quotient is formed by a restoring
divider, one bit per cycle, so weight forming takes about 5,000 cycles. The
new ``r`` replaces the old one only when it is complete, and it is in force for
every block captured after that. Before the first forming every weight is 0,
which the first epoch never uses.

Solve and update
----------------

A run that ends an epoch solves each mode ``k = 1 .. M/2`` from its epoch sums
``U = Ure + j Uim``, ``V``, ``S0``, ``S1``, ``S2``. The normal equations of
the weighted fit of ``C / |Y|^2`` by ``a_k + j 2 pi (nu / 512) b_k`` are

.. code-block:: text

   [ S0  S1 ] [ a    ]   [ U ]
   [ S1  S2 ] [ beta ] = [ V ]         beta = j 2 pi b_k / 512

with complex ``a``, ``beta``, ``U`` and ``V``. ``a_k`` is the mode-``k``
DFT of the channels' gain residuals, ``(1/M) sum_c g_c exp(-j 2 pi k c / M)``,
and ``b_k`` that of their skew residuals in sample periods.

Normalisation and hold
~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: text

   m0   = bitwise OR of |Ure|, |Uim|, max(S0, 0)
   m1   = bitwise OR of |Vre|, |Vim|, |S1|
   m2   = max(S2, 0)
   ns   = max(lo(m0) - 29, lo(m1) - 37, lo(m2) - 45)    over the nonzero m
   U'   = rnd(U, ns)         S0' = rnd(S0, ns)
   V'   = rnd(V, ns + 8)     S1' = rnd(S1, ns + 8)
   S2'  = rnd(S2, ns + 16)
   det  = S0' S2' - S1' S1'
   D    = S0' S2'

The three groups take shifts 8 bits apart because ``|nu|`` reaches 256, so each
keeps its own precision, and every primed value has a magnitude of at most
``2^30``. In primed values the system reads
``[S0' S1'; S1' S2'] [a; 2^8 beta] = [U'; V']``.

A mode is held, and its ``a`` and ``beta`` are zero, when ``m0``, ``m1`` and
``m2`` are all 0, when
``S0' <= 0`` or ``S2' <= 0``, when ``det <= 0``, or when
``lo(det) + HOLD_LOG2 < lo(D)``, that is when the normalised determinant
``det / D`` is below about ``2^-HOLD_LOG2``. A tone or a narrow band whose
images all lie under the signal leaves the mode unobservable this way. The
held modes of the last run that ended an epoch are read in EST_HELD.

A tone at an odd multiple of ``fs / (2 M)`` puts the images of two modes on one
bin, and its own product ``conj(Y)^2`` falls on the pairs of the mode whose
shift is twice the tone frequency. That product has the same phase in every
block, so it would not average out. The weights keep it out of the sums. A bin
whose ``P`` exceeds ``(2^16 - 1) F`` gets ``r = 0``, and every bin within 2
bins of a tone does. No joint solve and no hold of the modes that share bins
is built (DR-20 of the design review).

The same product reaches a mode whose shift lies a few bins from twice the
tone frequency. The pair of that mode that starts on the tone's
negative-frequency main lobe then ends 5 to 7 bins from the tone, where the
weight is not zero. The first sidelobes of a Blackman window (-58 dB) hold
enough of the tone there to bias the mode, and the loop settles on the biased
estimate. The four-term Blackman-Harris window leaves at least 92 dB between
the tone and those bins. A tone whose double frequency lies within about 4 bins
of a mode shift still puts the edge of its main lobe on bins with a weight
(DR-20).

Mode estimates
~~~~~~~~~~~~~~

For a mode that is not held, with ``ed = lo(det)`` and
``rd = rec(norm(det))`` (``1/det`` is about ``rd 2^-(24 + ed)``):

.. code-block:: text

   na   = S2' U' - S1' V'                 complex, 64 bits signed each part
   nb   = S0' V' - S1' U'                 2^8 beta det
   ea   = lo(max(|nare|, |naim|, 1)) - 23
   eb   = lo(max(|nbre|, |nbim|, 1)) - 23
   ma   = sh(na, ea)                      each part 25 bits signed
   mb   = sh(nb, eb)
   A    = sat32( rnd(ma rd, 24 + ed - ea - 28) )      a in 2^-28
   B    = sat32( rnd(mb rd, 24 + ed - eb - 26) )      beta in 2^-34

``A`` is ``a_k`` in gain state units (``2^-28``, :doc:`loop`). ``B`` is
``beta_k`` in units of ``2^-34``.

Channel estimates
~~~~~~~~~~~~~~~~~

The channel estimates are the real parts of the inverse mode DFT, mode 0
excluded, so that gain stays referenced to the channel mean and the mean skew
stays at zero. ``cw[i]`` and ``sw[i]`` are ``round(2^14 cos(2 pi i / 16))`` and
``round(2^14 sin(2 pi i / 16))``, ``i = 0 .. 15``, a fixed table. For channel
``c``, with ``i_kc = (k c mod M) 16 / M`` and ``m_k = 2`` for ``k < M/2`` and
1 for ``k = M/2``:

.. code-block:: text

   ge_c = rnd( sum_k m_k (Are_k cw[i_kc] - Aim_k sw[i_kc]), 14 )
   tb_c = rnd( sum_k m_k (Bre_k sw[i_kc] + Bim_k cw[i_kc]), 14 )
   te_c = rnd( tb_c * 20861, 16 )

``ge_c`` is the gain residual of channel ``c`` in ``2^-28``. ``tb_c`` is
``Im(sum m_k beta_k exp(j 2 pi k c / M))``, and because
``b_k = -j 512 beta_k / (2 pi)`` the skew residual in sample periods is
``(256 / pi) tb_c``. ``te_c`` is that residual in skew state units
(``2^-26`` sample period), since ``20861 / 2^16`` is ``(256 / pi) 2^-8``,
that is ``1 / pi``, rounded. A held mode adds nothing.

Update
~~~~~~

A run that ends an epoch replaces the gain and skew estimates of
:doc:`loop` by ``ge_c`` and ``te_c``:

.. code-block:: text

   gain   g1 = G_c - rnd(ge_c, KGe)
   skew   k1 = T_c + rnd(te_c, KSe)

followed by the leakage, clamps and mean removal of :doc:`loop`. ``KGe`` and
``KSe`` are the cold steps ``KG_COLD`` and ``KS_COLD`` for the first
``N_COLD`` epochs that give an update after reset, after an override and after
the mode returns to tracking, and the tracking steps KG and KS of the STEP
register after that. A run that does not end an epoch writes the committed
gain and skew, so gain and skew move only at runs that end an epoch.

A run that ends an epoch with every mode held gives no gain or skew update
and does not count towards N_COLD or CONV_EPOCHS. The first epoch gives no run
of its own.

Convergence
~~~~~~~~~~~

CONVERGED needs both the offset count of :doc:`loop` (CONV_WIN quiet runs) and
a count of quiet updates of gain and skew. An update is quiet when
``|x4_c - x_c| < CONV_x`` for every channel of every enabled parameter among
gain and skew. The count goes up at every quiet update and saturates (any bound of at least
15 gives the same CONVERGED), and it is
cleared by an update that is not quiet, by an override and by reset. Runs that
give no gain or skew update leave it alone. CONVERGED is set at the end of a
run when the offset count has reached CONV_WIN, the run was quiet for the
offset, and the gain and skew count has reached CONV_EPOCHS or neither gain
nor skew is enabled. It is cleared at
the end of a run that fails either.

Readback
~~~~~~~~

EST_EPOCH counts epoch ends, the first included, and wraps at 16 bits.
EST_USED is the folded-block count of the current epoch, and during the first
epoch the count of blocks added to ``P``. EST_DROP counts dropped blocks and
stops at ``2^32 - 1``. EST_HELD holds the held-mode mask of the last run that
ended an epoch, bit ``k - 1`` for mode ``k``.

Parameters
----------

The reset values come from the double-precision closed loop of ``make study``,
which runs this estimator on the block's timeline with an ideal corrector, the
capture offset, the short first epoch, the pause for the weights and the swap
delay, from cold starts within 2^24 aggregate samples, seeds 1 to 3. The study
preferred one capture per 1,024 word slots, which needs twice the transform and
cross-spectral rate of the block. At the block's 2,048 slots it chose the
values in the first column. The second column is its choice at 1,024 slots.

.. list-table::
   :header-rows: 1

   * - Value
     - In the block (2,048 slots)
     - Study at 1,024 slots
   * - ``MASK``
     - 2
     - 2
   * - EST_LOG2, EST_COLD_LOG2, N_COLD
     - 4, 4, 6
     - 5, 5, 4
   * - KG_COLD, KS_COLD, then STEP's KG, KS
     - 0, 0, then 1, 1
     - 0, 0, then 1, 1
   * - FLOOR_LOG2, HOLD_LOG2
     - 16, 6
     - 16, 6
   * - window
     - four-term Blackman-Harris
     - Blackman

The worst figures of the study at 2,048 slots over the three seeds with the
Blackman window, as own spur, worst probe over 0.02 to 0.40 fs (all dBFS):

.. list-table::
   :header-rows: 1

   * - Input
     - (8, 12, 15)
     - (16, 14, 23)
     - (4, 10, 7)
   * - noise over the four wide bands
     - -72.0, -72.0
     - -74.5, -74.5
     - -58.2, -56.1
   * - noise fs/16 wide, 0.05 to 0.37 fs
     - -81.6, -71.4
     - -86.5, -75.1
     - -57.7, -56.3
   * - noise fs/64 wide
     - -81.2, -72.1
     - -85.9, -82.9
     - -71.0, -59.0
   * - noise fs/256 wide
     - -83.8, -73.3
     - -86.2, -83.0
     - -78.5, -58.8
   * - tones drawn over the band
     - -91.1, -83.5
     - -79.6, -70.8
     - -83.0, -59.2
   * - tones whose images share bins
     - -36.8
     - -40.3
     - none
   * - drift, tone at 0.40 fs
     - -68.7
     - -68.5
     - -67.8
   * - drift, noise over 0.02 to 0.40 fs
     - -60.5
     - -65.1
     - -54.5

These exclude the offset lines, which belong to the offset loop. At
(4, 10, 7) the 7-tap differentiator's response ``H(w) / w`` runs from 1.13 to
0.87 across the band, so skew can only be nulled near the frequencies where
the loop converged. The study's tones whose images share bins stay at -36.8
and -40.3 dBFS, because its double-precision weights never reach zero and the
tone's own product enters the fit. The bit-exact closed loop of the block's
arithmetic (``closed_loop --tone 0.0625`` of ``make -C dv/modelrun``, and the
same for 0.1875 and 0.3125, (8, 12, 15), seed 1) takes exact fs/16, 3 fs/16
and 5 fs/16 to -74.5, -84.7 and -87.4 dBFS.

``make study SET=taper BUILDS=1`` runs the four-term Blackman-Harris window of
the block against the Blackman window at (8, 12, 15), seeds 1 to 3, and gives
these worst figures, as above:

.. list-table::
   :header-rows: 1

   * - Input
     - Four-term Blackman-Harris
     - Blackman
   * - noise over the four wide bands
     - -72.3, -72.3
     - -70.9, -70.9
   * - noise fs/16 wide, 0.05 to 0.37 fs
     - -78.7, -71.1
     - -81.3, -71.4
   * - noise fs/64 wide
     - -81.5, -72.5
     - -81.6, -72.0
   * - noise fs/256 wide
     - -83.9, -72.6
     - -83.9, -73.1
   * - tones drawn over the band
     - -90.7, -83.3
     - -90.9, -83.4
   * - tones whose images share bins
     - -37.4
     - -76.5
   * - drift, tone at 0.40 fs
     - -68.6
     - -68.7
   * - drift, noise over 0.02 to 0.40 fs
     - -60.5
     - -61.0

With the four-term window a single case moves by -5.0 to +2.8 dB, except exact
fs/16 at seed 1, which goes from -78.8 to -37.4 dBFS. The Blackman column does
not reproduce the table above on the tones whose images share bins (-76.5
against -36.8 dBFS), and the difference was not traced. The study's own
weights never reach zero, so it does not show the bias of coherent tones that
decided the window.

Units
-----

The spectral path is split into five modules inside ``tic_stats``, and the
solve is a module of ``tic_loop``. Arrays above 4,096 bits go through
``tic_ram_sp``, and smaller ones are flip-flops.

.. list-table::
   :header-rows: 1

   * - Module
     - Work
     - Arrays
   * - ``tic_est_ctrl``
     - slot counter, capture writes, block tags and drop rules, completion,
       window and epoch sums, epoch ends, the counters, the read port of the
       epoch sums
     - window and epoch sums in flip-flops
   * - ``tic_est_fft``
     - window, eight FFT stages at one butterfly per cycle, split stage
     - capture buffer 32 x 208, two stage buffers 128 x 64 (two points per
       word)
   * - ``tic_est_xspec``
     - spectrum buffers, cross-spectral pairs, block sums, ``|Y(f)|^2`` for
       ``P``
     - two spectrum buffers of bins 0 to 255 in ``M/2``
       banks (a bin above 256 is read as the conjugate of its mirror), weights
       in the same banks
   * - ``tic_est_weight``
     - ``P`` accumulation, the floor and the weight divider
     - ``P``, 256 x 48
   * - ``tic_ram_sp``
     - one-port RAM wrapper, one-cycle read, with its own simulation model
     - mapped to the PDK's one-port macros in synthesis
   * - ``tic_loop_solve``
     - normalisation, hold test, mode estimates, inverse mode DFT
     - none

``tic_est_ctrl`` ports:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_wstart``
     - in
     - 1
     - the word on ``i_s`` is the first word of a window
   * - ``i_s``
     - in
     - 16 x 13
     - ``s`` of lane ``l`` at bits ``13 l + 12 .. 13 l``, one word slot per cycle
   * - ``i_accept``, ``i_bypass``, ``i_ovr``
     - in
     - 1 each
     - the word is not invalid-gated (tone-gated words are taken), carries
       the bypass flag, is valid with an overrange flag
   * - ``i_quiet``
     - in
     - 1
     - the word's own qualifier sub-block is quiet
   * - ``i_restart``
     - in
     - 1
     - with ``i_wstart``: the swap of this window took a loop result with a
       gain or skew update, or an override
   * - ``i_blk_verdict_valid``, ``i_blk_pass``
     - in
     - 1 each
     - qualifier block verdicts in block order, as ``tic_stats`` receives them
   * - ``i_verdict_valid``, ``i_eligible``
     - in
     - 1 each
     - window verdict and its eligibility
   * - ``i_est_log2``, ``i_est_cold_log2``
     - in
     - 4 each
     - EST_LOG2 and EST_COLD_LOG2, used in the verdict cycle
   * - ``i_cold``
     - in
     - 1
     - the step schedule of ``tic_loop`` is in its cold phase
   * - ``o_cap_we``, ``o_cap_addr``, ``o_cap_data``
     - out
     - 1, 5, 16 x 13
     - capture writes to ``tic_est_fft``, one cycle after the word on ``i_s``
   * - ``o_fft_start``
     - out
     - 1
     - ``i_start`` of ``tic_est_fft``, the cycle after the write of word 31
   * - ``i_fft_busy``
     - in
     - 1
     - ``o_busy`` of ``tic_est_fft``
   * - ``o_xspec_wr_buf``, ``o_xspec_start``
     - out
     - 1 each
     - ``i_wr_buf`` and ``i_start`` of ``tic_est_xspec``. The buffer select
       follows the period of the slot counter, and the pass of a block
       starts with the first word of the next period
   * - ``i_xspec_busy``, ``i_xspec_done``
     - in
     - 1 each
     - ``o_busy`` and ``o_done`` of ``tic_est_xspec``
   * - ``i_xspec_sum``
     - in
     - ``M/2`` x 7 x 56
     - ``o_sum`` of ``tic_est_xspec``, sign-extended, sum ``j`` of mode ``k``
       at bits ``56 (7 (k - 1) + j)`` upwards in the order ``bUre``, ``bUim``,
       ``bVre``, ``bVim``, ``bS0``, ``bS1``, ``bS2``. Taken at ``i_xspec_done``
   * - ``i_xspec_exp``
     - in
     - 5
     - ``o_exp`` of ``tic_est_xspec``, taken at ``i_xspec_done``
   * - ``o_p_add``
     - out
     - 1
     - ``i_p_add`` of ``tic_est_weight``, constant through a pass
   * - ``o_form``, ``i_forming``
     - out, in
     - 1 each
     - ``i_form`` and ``o_forming`` of ``tic_est_weight``. ``o_form`` is one
       cycle, raised once no pass runs after an epoch end
   * - ``i_rd_en``, ``i_rd_mode``, ``i_rd_sel``
     - in
     - 1, ``log2(M/2)``, 3
     - read of the epoch sum ``i_rd_sel`` (0 to 6 in the order of
       ``i_xspec_sum``) of mode ``i_rd_mode + 1``
   * - ``o_rd_data``
     - out
     - 64
     - the sum read in the previous cycle, held until the next read. A read is
       never refused or delayed
   * - ``o_epoch_end``
     - out
     - 1
     - in the verdict cycle: the verdict ends an epoch after the first, so the
       run solves from the epoch sums
   * - ``o_epoch_count``, ``o_used``, ``o_drop``
     - out
     - 16, 16, 32
     - EST_EPOCH, EST_USED and EST_DROP
   * - ``o_sat``
     - out
     - 1
     - a fold saturated, one cycle per saturated sum, for STICKY.EST_SAT

``EST_USED`` counts the blocks added to ``P`` during the first epoch and the
folded blocks of the current epoch after it. ``o_epoch_end`` is low at the
end of the first epoch, which gives no update.

``tic_est_fft`` ports:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_cap_we``
     - in
     - 1
     - write word ``i_cap_addr`` of the capture buffer
   * - ``i_cap_addr``
     - in
     - 5
     - word ``w`` of the block
   * - ``i_cap_data``
     - in
     - 16 x 13
     - ``s`` of lane ``l`` at bits ``13 l + 12 .. 13 l``
   * - ``i_start``
     - in
     - 1
     - the block in the capture buffer is complete, start the transform
   * - ``o_busy``
     - out
     - 1
     - high from the cycle after ``i_start`` until the last bin is out
   * - ``o_bin_valid``
     - out
     - 1
     - a bin pair is on ``o_bin_*``
   * - ``o_bin_idx``
     - out
     - 8
     - ``q``, 0 to 128, each exactly once per block in any order
   * - ``o_bin_lo``
     - out
     - 32
     - ``Y[q]``, real part at bits 15 .. 0, imaginary part at 31 .. 16
   * - ``o_bin_hi``
     - out
     - 32
     - ``Y[256 - q]`` for ``q = 1 .. 127`` and ``Y[256]`` for ``q = 0``
   * - ``o_bin_exp``
     - out
     - 5
     - the block exponent ``E``, valid with every bin

``i_start`` may only be high while ``o_busy`` is low, and ``i_cap_we`` only
while ``o_busy`` is low. The last bin leaves within 1,500 cycles of
``i_start``.

``tic_est_xspec`` ports:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_bin_*``
     - in
     -
     - the bin pairs of ``tic_est_fft``, written to spectrum buffer
       ``i_wr_buf`` with their conjugate bins
   * - ``i_wr_buf``
     - in
     - 1
     - buffer that arriving bins are written to
   * - ``i_start``
     - in
     - 1
     - start the pass over the other buffer
   * - ``i_r_we``, ``i_r_idx``, ``i_r_data``
     - in
     - 1, 8, 16
     - write ``r[f]`` for ``f = i_r_idx`` (1 to 255); only while no pass runs
   * - ``o_busy``
     - out
     - 1
     - a pass runs
   * - ``o_q_valid``, ``o_q_idx``, ``o_q``, ``o_q_exp``
     - out
     - 1, 8, 30, 5
     - ``q[f]`` of ``f = 1 .. 255``, each once per pass, and ``E``
   * - ``o_done``
     - out
     - 1
     - one cycle when the pass is complete
   * - ``o_sum``
     - out
     - ``M/2`` x 7 sums
     - ``bU``, ``bV``, ``bS0``, ``bS1``, ``bS2`` of every mode, held from
       ``o_done`` until the next ``i_start``
   * - ``o_exp``
     - out
     - 5
     - ``E`` of the block of the pass

A pass ends within 2,040 cycles of its ``i_start`` at every ``NUM_CH``, so it
is over before the next pass starts 2,048 cycles later. ``o_q_valid`` is never
high in two consecutive cycles.

``tic_est_weight`` ports:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_q_valid``, ``i_q_idx``, ``i_q``, ``i_q_exp``
     - in
     - 1, 8, 30, 5
     - the ``q[f]`` stream of ``tic_est_xspec``
   * - ``i_p_add``
     - in
     - 1
     - the block of the current pass adds to ``P``; sampled with each
       ``q[f]``
   * - ``i_form``
     - in
     - 1
     - form the weights from ``P`` and clear ``P``
   * - ``i_floor_log2``
     - in
     - 5
     - FLOOR_LOG2, sampled at ``i_form``
   * - ``o_forming``
     - out
     - 1
     - high from the cycle after ``i_form`` until the last weight is written
   * - ``o_r_we``, ``o_r_idx``, ``o_r_data``
     - out
     - 1, 8, 16
     - weight writes to ``tic_est_xspec``

``i_form`` may only be high while no pass runs and ``o_forming`` is low, and no
pass starts while ``o_forming`` is high. Weight forming ends within 6,000
cycles.

``tic_ram_sp`` has the parameters ``DEPTH`` and ``WIDTH`` and the ports
``i_clk``, ``i_en``, ``i_we``, ``i_addr``, ``i_wdata`` and ``o_rdata``. A read
in cycle ``n`` (``i_en`` high, ``i_we`` low) gives the data in cycle ``n + 1``,
and ``o_rdata`` holds it until the next read. A write does not change
``o_rdata``. There is no write mask.
