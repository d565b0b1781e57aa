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
whether or not it holds a valid word, in a 10-bit slot counter
(``EST_PERIOD_LOG2``) that wraps every 1,024 slots. Each period of 1,024 slots
has one capture slot ``o`` in 512 to 760 (Capture offset), and a capture can
start only where the counter equals the ``o`` of its period, so there is at
most one block every 1,024 word slots less 248, and every engine keeps up with
that rate. Windows are multiples of 1,024 word slots long and start where the
count since reset is a multiple of 1,024, so a capture never straddles a
window start, and it lies in one qualifier block. Every completion falls 576
to 824 slots after a multiple of 1,024, after the verdict of a window that
ended there. With captures at 0 every completion would fall 64 slots after a
window start, before its verdict, and every block would be dropped at the
shortest windows.

Capture offset
~~~~~~~~~~~~~~

A 16-bit Galois LFSR ``lf`` is 1 after reset. In every slot in which the slot
counter wraps from 1,023 to 0 it takes eight steps of
``lf = (lf >> 1) ^ (lf[0] ? 0xB400 : 0)``. The capture slot of the period is

.. code-block:: text

   a  = 512 + 8 lf[4:0]
   a0 = a - (a mod 16 M)                    start of the qualifier block of a
   o  = min(a, a0 + 16 M - 32)

so a capture of 32 words starts on a sub-block boundary and never crosses a
qualifier block (``16 M`` word slots). The offset turns the image of a tone's
mirror against the tone's own phase from block to block (Beat), which an
offset fixed at 512 cannot do for a tone near an odd multiple of
``fs / (2 M)``. Consecutive captures lie 776 to 1,272 slots apart: the
transform of a block ends at most 755 slots after its capture start, before
the next capture, and a pass ends at least 273 slots before the next pass
starts.

The work on block ``j`` is placed in slots counted from its capture start.
``M`` is ``NUM_CH``.

.. list-table::
   :header-rows: 1

   * - Word slots from the capture start
     - Work
   * - 0 to 31
     - capture of the 32 words of the block, word ``w`` written in slot ``w + 1``
   * - 33 to at most 1,024
     - window, 256-point complex FFT and split stage, started in slot 33, rows
       into spectrum buffer ``j mod 2``
   * - 1,024
     - the pass of the block starts, or is refused (below)
   * - 1,024 to ``1,024 + T_pass - 1``
     - cross-spectral sums and ``P`` of the block, read from that buffer from
       slot 1,026
   * - 2,112
     - completion: the block's sums are folded or the block is dropped

.. code-block:: text

   T_pass = 523 - 5 M        503, 483 and 443 slots at M = 4, 8 and 16

While block ``j`` is in its pass, block ``j + 1`` is captured and transformed
into the other buffer. The completion instant is fixed at 2,112 word slots
after the capture start, so the block's fate does not depend on the engines'
own latency. The pass of a block starts in slot 1,024 unless weights are being
formed or are waiting to be formed, or an epoch ends in that slot. A pass that
starts runs for ``T_pass`` slots. It counts as running in slots 1,024 to
``1,024 + T_pass - 1``, and a verdict in slot ``1,024 + T_pass`` or later
counts its block as held in ``P``. Outside the pause for the weights no capture is skipped and no block is
dropped because the transform or the pass is busy.

A capture starts at every slot where the counter equals the capture slot
``o`` of its period, except while weights are being formed or wait to be
formed (Weights). Every capture is counted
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

The transform works in one 64 x 256 one-port RAM (``tic_ram_sp``, one
``fakeram7_64x256`` macro). Capture word ``w`` is written to word ``w`` of the
lower half, lane ``l`` at bits ``13 l + 12 .. 13 l``. Otherwise a half holds
one array of 256 points, word ``a`` holding points ``8 a .. 8 a + 7``, with
point ``k`` at bits ``32 k + 31 .. 32 k`` and its real part in the lower 16
bits. The transform makes ten passes, and each pass reads one half and writes
the other.

.. list-table::
   :header-rows: 1

   * - Pass
     - Reads
     - Writes
     - Cycles
   * - window
     - ``s``, lower half
     - ``z = v_0``, upper half
     - 68
   * - stage ``t = 0 .. 7``
     - ``v_t``, upper half for even ``t``, lower half for odd ``t``
     - ``v_(t+1)``, the other half
     - 72 each
   * - split
     - ``v_8``, upper half
     - spectrum rows, to the output
     - 75 (NUM_CH 4 and 8), 77 (NUM_CH 16)

Cycles are counted from 0 at the start of each pass. A pass reads the RAM
only in even cycles and writes it only in odd cycles, so the one port serves
two butterflies per cycle. The capture is written only while the transform is
idle, and the first pass starts two cycles after ``i_start`` so that a capture
write that comes with ``i_start`` has reached the RAM. Once the window pass has
read it, the capture is no longer needed, and the next block may be captured
as soon as the transform is idle.

The window pass reads word ``w`` in cycle ``2 w``. It windows samples ``16 w ..
16 w + 7`` in cycle ``2 w + 1`` and samples ``16 w + 8 .. 16 w + 15`` in cycle
``2 w + 2``, with eight multipliers, and writes word ``w`` of ``z`` in cycle
``2 w + 5``.

Stage ``t`` runs in sixteen groups. Group ``k = 0 .. 15`` reads word ``k``
(``v_t[8 k .. 8 k + 7]``) in cycle ``4 k`` and word ``k + 16`` in cycle
``4 k + 2``. In cycle ``4 k + 3 + s``, ``s = 0 .. 3``, the two butterflies
take ``i = 8 k + 2 s`` and ``i = 8 k + 2 s + 1``. Their outputs
``v_(t+1)[16 k + 4 s .. 16 k + 4 s + 3]`` come five cycles later, and words
``2 k`` and ``2 k + 1`` of ``v_(t+1)`` are written in cycles ``4 k + 9`` and
``4 k + 11``. The last write of a stage is in cycle 71, and ``sg_(t+1)`` is
taken in cycle 0 of the next pass.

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

The split stage is evaluated row by row (Spectrum rows), two evaluations per
cycle and ``128 + M/2`` evaluations in all. ``Z[q]`` lies in word
``bitrev5(q mod 32)`` of the upper half, at point ``bitrev3(floor(q / 32))``,
so one word holds the eight ``Z[q]`` of one residue of ``q`` modulo 32, and
the ``A`` and ``B`` of an evaluation come from the words of the residues ``g``
and ``-g``. The evaluations run in 17 groups. Group ``g = 0 .. 16`` reads the
word of residue ``g`` in cycle ``4 g`` and that of residue ``(32 - g) mod 32``
in cycle ``4 g + 2``, and issues the evaluations of its rows in cycles
``4 g + 3`` to ``4 g + 6``, those of one row in consecutive cycles. A row is on
the output six cycles after its last issue.

The last row is out ``718 + n`` cycles after ``i_start``, where ``n`` is the
number of issue cycles of group 16, that is 720 cycles at NUM_CH 4 and 8
(``n = 2``) and 722 cycles at NUM_CH 16 (``n = 4``). ``o_busy`` falls in the
following cycle. A block is therefore complete at most 755 slots after its
capture start, before the next capture, which starts at least 776 slots
later (Capture offset).

The block exponent is ``E = sg_0 + sg_1 + .. + sg_8``, from 0 to 18, so
``Y[f] 2^E`` approximates ``sum_n x[n] exp(-j 2 pi f n / 512)``. The bins
above 256 follow from ``Y[512 - f] = conj(Y[f])``. ``Y[0]`` and ``Y[256]``
are real.

Spectrum rows
~~~~~~~~~~~~~

The transform delivers the spectrum in rows, and the consumer writes each row
as one word of its spectrum buffer. Row ``c``, ``c = 0 .. L/2``, holds the
``M`` bins ``c + L j``, ``j = 0 .. M - 1``, as entry ``j``. A bin ``b`` above
256 is given as ``conj(Y[512 - b])``, and ``Y[0]`` and ``Y[256]`` are real.
There are ``L/2 + 1`` rows (``tic_pkg::est_rows``), that is 65, 33 and 17 at
NUM_CH 4, 8 and 16.

Row ``c`` takes ``M/2`` split evaluations. For ``j = 0 .. M/2 - 1`` and
``q = c + L j``, bin ``c + L (M/2 + j)`` is ``256 + q``, whose value is
``conj(Y[256 - q])``, so one evaluation gives entries ``j`` and ``M/2 + j``.
An evaluation for ``q`` above 128 is made at ``256 - q``, because the split
stage defines those bins by its second line.

.. list-table::
   :header-rows: 1

   * - ``q``
     - Evaluated at
     - Entry ``j``
     - Entry ``M/2 + j``
   * - 0 to 127
     - ``q``
     - ``Y[q]``, the first line
     - ``conj(Y[256 - q])``, the second line without its conjugate
   * - 128
     - 128
     - ``Y[128]``, the first line
     - ``conj(Y[128])``
   * - 129 to 255
     - ``256 - q``
     - ``Y[q]``, the second line
     - ``conj(Y[256 - q])``, the conjugate of the first line

Every entry is the value that the split stage defines, conjugated after its
shift where the table says so. An evaluation of the two lines directly at a
``q`` above 128 is not equivalent, because its imaginary parts differ from
these wherever a line is an exact multiple of ``2^(16 + sg_8)`` before its
shift.

Split group ``g`` evaluates the rows ``c = g``, ``32 - g``, ``32 + g`` and
``64 - g`` in that order, for ``g = 1 .. 15``, and the rows ``c = g``,
``32 + g`` and ``64 + g`` for ``g = 0`` and 16, each only where ``c <= L/2``.
Rows leave in that order:

.. list-table::
   :header-rows: 1

   * - NUM_CH
     - Row order
   * - 4
     - 0, 32, 64, 1, 31, 33, 63, 2, 30, 34, 62, .. 15, 17, 47, 49, 16, 48
   * - 8
     - 0, 32, 1, 31, 2, 30, .. 15, 17, 16
   * - 16
     - 0, 1, 2, .. 16

Each row is presented for one cycle with ``o_row_valid``, with ``c`` on
``o_row_idx``, entry ``j`` in element ``j`` of ``o_row`` (real part in bits 15
.. 0 of the element, imaginary part in bits 31 .. 16) and ``E`` on
``o_row_exp``. Every row comes exactly once per block, at most one per cycle,
and there is no handshake.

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

Pass
~~~~

The spectrum is kept in rows. Row ``c``, ``c = 0 .. L/2``, holds in element
``j = 0 .. M-1`` the bin ``c + L j``, where a bin ``b`` above 256 is stored as
``conj(Y[512 - b])``, that is as its own value. Every bin of the class
``f mod L = c`` is in row ``c``, and the class ``L - c`` (``c = 1 .. L/2 - 1``)
is row ``c`` reversed and conjugated:

.. code-block:: text

   Y[c + L j]     = row_c[j]
   Y[L - c + L j] = conj(row_c[M - 1 - j])            j = 0 .. M-1

A bin and its partners ``f + k L`` lie in one class. The masking of a bin
depends only on its class, so a class with ``c <= MASK`` or
``c >= L - MASK`` holds no pair and every pair of another class counts. The
weights are kept in the same layout, element ``j`` of weight row ``c`` being
``r[c + L j]``.

The pass reads rows ``MASK + 1`` to ``L/2`` in increasing order, each once,
together with its weight row. In a row it visits class ``c`` for
``j = 0 .. M-1``, then, for ``c < L/2``, class ``L - c`` for
``j = 0 .. M-1``. It takes one bin ``f`` per cycle and forms its ``M/2`` pairs
in that cycle. For the bins of class ``L - c`` the pair is formed from the
stored values and its ``Cim`` is negated, which is exact. The pass visits
``N = 512 - 5 M`` bins (492, 472 and 432 at ``M`` = 4, 8 and 16) and its
``o_done`` follows its ``i_start`` by ``N + 8`` cycles, which gives the
``T_pass`` of the timeline.

Power
~~~~~

For every unmasked ``f`` in ``1 .. 255`` a block that passes the rule of the
timeline adds to the weight statistic
``P[f] += sat48u( (q[f] << 2E) >>> 16 )``, saturating at ``2^48 - 1``. The
``P`` of a masked bin is not kept, because no weight depends on it. A
saturated ``P[f]`` gives that bin a weight near zero, which is harmless, so it
sets no flag. ``P`` is zero after reset.

``P`` is kept in the row layout of the weights. The ``q[f]`` of the bins below
256 leave the pass as they are formed, ``M`` of them for each row except
``L/2``, which has ``M/2``, and the row of ``P`` is read once and written once
for each row of the pass.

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

1. EST_EPOCH counts up with the verdict that ends the epoch. ``tic_loop`` is
   told, with that verdict, that the run ends an epoch (the first epoch
   excepted), and it reads the epoch sums during the run. They do not change
   until the next verdict.
2. Every block in flight is dropped, and no capture and no cross-spectral
   pass starts until new weights are formed. A pass that is running at the
   epoch end runs to its end, and its block still adds to ``P`` under the rule
   of the timeline.
3. Weights are formed from ``P`` (below), starting in the slot after that
   pass ends, or in the slot after the epoch end when no pass runs. ``P`` is
   cleared as they are formed.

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
1 to 255 hold about half of the 512. The new ``r`` replaces the old one only
when it is complete, and it is in force for every block captured after that.
Before the first forming every weight is 0, which the first epoch never uses.

Weights are formed in row order. The total is taken one bin per cycle over the
``B = 256 - 5 M / 2`` unmasked bins of 1 to 255. Then each row
``c = MASK + 1 .. L/2`` of ``P`` is read, its ``M`` quotients are formed four
at a time on four restoring dividers (one cycle to load and 16 cycles of one
quotient bit each), the weight row is written and the row of ``P`` is cleared.
Rows 0 to ``MASK`` get zero weights. In row ``L/2`` the elements
``j >= M/2`` are the bins of elements ``M - 1 - j`` and take their weights.

Forming starts in the slot after the epoch end when no pass runs, or in slot
``1,024 + T_pass`` of the block whose pass runs at the epoch end. Captures are
paused from the epoch end until ``T_form`` slots after the forming start, and
the first capture can start in the first slot at or after that whose counter
equals the capture slot ``o`` of its period.

.. code-block:: text

   T_form = 6 + B + (256 / M - 2) (1 + 17 M / 4) + 48      1,416, 1,340 and 1,236 slots at M = 4, 8 and 16

The last 48 slots of forming find the beat line (Beat) from the peak that
the total pass finds and the ``P`` around it that the weight pass reads, and
they take 48 slots whatever the line.

Beat
----

A tone at ``f0 = (2p + 1) fs / (2 M) + d`` with ``d`` within about one bin
has images of two modes under one main lobe, and the image that mode
``m = 2p + 1`` makes of the tone's negative-frequency component lies ``2d``
below the tone, in bins of zero weight, where no pair observes it. The beat
measures that image from the tone's own bin: the block holds
``Y(b) = A D(b - f1) + H conj(A) D(b - f1 + e)``, where ``A`` is the tone's
complex amplitude at the capture start, ``f1`` its frequency in bins, ``H``
the image relative to the tone and ``D`` the window's kernel. The capture
offset turns the phase of ``A`` from block to block, so ``|Y(b)|^2`` swings
with ``Y(b)^2`` by an amount set by ``H``. The beat adds one observation of
``H`` to the sums of its mode before the solve. It applies at every ``M``.

Tables
~~~~~~

With the window table ``win`` of Window,

.. code-block:: text

   R(x)    = sum_n win[n] cos(2 pi x (n - 256) / 512)                 n = 0 .. 511, x in bins
   THR[i]  = round(2^16 R(1 + (i + 1/2) / 64)^2 / R(1 - (i + 1/2) / 64)^2)      i = 0 .. 31
   RN[i]   = round(2^15 R(i / 64) / R(0))                                i = 0 .. 32
   RI[i]   = round(2^11 R(0) / R(i / 64))                                i = 0 .. 160

are generated constant tables, computed in double precision. ``R`` is the
kernel with its linear phase removed: ``D(x) = exp(-j pi x) R(x)`` but for
the unpaired sample ``win[0]``, which is 2 of 32,767 and is left out.

Line
~~~~

At weight forming, after the rows of weights are written:

.. code-block:: text

   b      = the f in 4 .. 252, unmasked, with the largest P[f], the lower f on a tie
   line   when f = b - 3 .. b + 3 are all unmasked and
            P[b] > P[b - 1],  P[b] >= P[b + 1],  P[b] >= 64 P[b - 3],  P[b] >= 64 P[b + 3]
   sg, lo, hi = +1, P[b - 1], P[b + 1]   when P[b + 1] >= P[b - 1]
                -1, P[b + 1], P[b - 1]   otherwise
   rho    = min(65535, floor(2^16 lo / hi)),  65535 when hi = 0
   x      = sg * (number of i in 0 .. 31 with rho < THR[i])         fraction in 1/64 bin
   fq     = 64 b + x                                                 f1 in 1/64 bin
   m      = floor((2 fq + 32 L) / (64 L))                            nearest multiple of L to 2 f1
   e      = 2 fq - 64 L m                                            in 1/64 bin
   taken  when line, m is odd and |e| <= 128
   k, mi  = m, 0         when 2 m < M
            M - m, 1     otherwise
   F      = rnd(RN[|x|] RI[|e - x|], 10)                             R(x) / R(x + e') in 2^-16

The compares and the quotient are exact. ``P`` of a masked bin is not kept,
which is why the line needs the seven bins around ``b`` unmasked. The beat
context is ``(valid, b, k, mi, fq, F)``, with ``valid`` set when the line is
taken and clear otherwise, and it is in force with the new weights, for every
block captured after the forming. It is not valid after reset. Its phase
factor ``exp(j pi (2 b - m L))`` is 1, because ``m L`` is even, so the factor
``conj(D(b - f1)) / D(b - f1 + e)`` that turns ``z`` below into ``H`` is the
real ``R(x) / R(e - x)`` in units of the tables, with ``e`` and ``x`` in
bins. A band of noise up to about two bins wide can pass these tests, so the
context alone does not tell a tone from narrow noise. The beat row tells them
apart by the steadiness of ``|Y(b)|^2`` (Beat row).

Products
~~~~~~~~

When the context in force is valid, the pass of every block takes
``Y = Y(b)``, the value that the split stage defines at bin ``b``, and forms

.. code-block:: text

   pre = Yre^2 - Yim^2        pim = 2 Yre Yim        q = Yre^2 + Yim^2
   tre = (pre q) >>> 16       tim = (pim q) >>> 16       tq = (q q) >> 16

``q`` is below ``2^30``, ``pre`` and ``pim`` below ``2^30`` in magnitude,
``tre`` and ``tim`` below ``2^44`` in magnitude, and ``tq`` is below
``2^44``. They are held with the
block's other sums and its exponent ``E`` until its completion. When the
context is not valid, the block has no beat values.

Sums
~~~~

The beat keeps six 64-bit signed sums ``BPre``, ``BPim``, ``BQ``, ``BTre``,
``BTim``, ``BTq`` and a 16-bit count ``BN``, at window level and at epoch level, under
the rules of ``U``: taken only from used blocks, folded at an eligible verdict
and cleared at every verdict, cleared with the epoch sums, and cleared at a
restart. All are kept at one reference exponent ``Er``. ``Er`` is not set
after reset, at a restart and at a verdict that ends an epoch. A used block
with beat values that completes while ``Er`` is not set sets ``Er = E``.
Then, with ``dE = E - Er``, when ``|dE| <= 3``:

.. code-block:: text

   BPre_win = sat64(BPre_win + sh(pre, -2 dE))      BPim, BQ alike with pim, q
   BTre_win = sat64(BTre_win + sh(tre, -4 dE))      BTim, BTq alike with tim, tq
   BN_win   = min(65535, BN_win + 1)

and a block with ``|dE| > 3`` adds nothing. The fold into the epoch sums uses
``sat64`` and ``BN = min(65535, BN + BN_win)``. A saturation of a beat sum sets
STICKY.EST_SAT. Blocks whose exponent differs are scaled rather than left
out, because the exponent follows the tone's phase through the larger of
``|Yre|`` and ``|Yim|``, and leaving them out would select blocks by the very
phase the beat measures.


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

Beat row
~~~~~~~~

Before it normalises any mode, the run takes the beat context that was in
force for the epoch's blocks and the epoch's beat sums. The row is formed
when the context is valid, ``BN >= 2``, ``BQ > 0``, ``S0 > 0`` of mode ``k``
and the line is steady:

.. code-block:: text

   s    = max(lo(BQ) - 29, 0)
   q'   = sh(BQ, s)                          below 2^30
   u    = sh(BTq, 2 s - 16)
   eu   = max(lo(u OR 1) - 30, 0)
   um   = sh(u, eu)                          below 2^31
   steady when 8 BN um 2^eu < 9 q' q'        exact
   p'   = sh(BP, s)                          each part
   t    = sh(BT, 2 s - 16)                   each part
   et   = max(lo(|Re t| OR |Im t| OR 1) - 30, 0)
   tm   = sh(t, et)                          each part, 32 bits signed
   cov  = BN tm 2^et - p' q'                 each part, exact
   den  = q' q'
   ec   = lo(max(|covre|, |covim|, 1)) - 23
   cm   = sh(cov, ec)                        each part, 25 bits signed
   Z    = sat32(rnd(cm rec(norm(den)), lo(den) - ec))      z in 2^-24
   H    = sat32(rnd(Z F, 16))                each part, H in 2^-24
   H, nu = conj(H), fq     when mi = 1, exact, so Im H may be 2^31
           H, -fq          otherwise         nu in 1/64 bin
   w    = S0 of mode k
   ew   = max(lo(w) - 30, 0)
   wm   = sh(w, ew)                          below 2^31
   hv   = sat32(rnd(nu H, 6))                each part
   dS0  = w
   dS1  = sh(wm nu, 6 - ew)
   dS2  = sh(wm nu^2, 12 - ew)
   dU   = sh(wm H, 24 - ew)                  each part
   dV   = sh(wm hv, 24 - ew)                 each part

and each of the seven sums of mode ``k`` is taken as ``sat64(X + dX)`` by the
rest of the run, the normalisation, the hold test and the mode estimate
included. The sums of the other modes and the stored epoch sums do not
change. ``z = cov / den`` is
``(BN sum p q - sum p sum q) / (sum q)^2``, the covariance of ``Y(b)^2`` and
``|Y(b)|^2`` over the square of the mean power, which is
``H D(b - f1 + e) / conj(D(b - f1))``, so ``H = z F``. The row is the pair that
the image would make at ``nu`` with the weight ``S0`` of its mode. When the
row is not formed the run is the per-mode solve below unchanged.

The steadiness test compares ``BN sum q^2`` with ``(sum q)^2``. The ratio is
at least 1 and is 1 for a constant ``|Y(b)|^2``. The image of a steady tone
swings ``q`` by about ``2 |H|`` of its mean, which keeps the ratio within
``1 + 2 |H|^2`` of 1, far below the limit of 9/8 at any mismatch of the
requirements. Band-limited noise gives ``Y(b)`` a complex Gaussian value in
each block, whose ``q`` is exponentially distributed with a ratio near 2.
For such a ``Y(b)`` the covariance is not ``H`` times the kernel factor
above, and a row would move the mode away from its solution.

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
register after that. An epoch run that gives an update counts towards N_COLD
whether or not its result is swapped in. A run that does not end an epoch
writes the committed gain and skew, so gain and skew move only at runs that
end an epoch.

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
offset, and the gain and skew count has reached CONV_EPOCHS or neither GAIN_EN
nor SKEW_EN was set in the run's start cycle. It is cleared at
the end of a run that fails either.

Readback
~~~~~~~~

EST_EPOCH counts epoch ends, the first included, and wraps at 16 bits.
EST_USED is the folded-block count of the current epoch, and during the first
epoch the count of blocks added to ``P``. From the verdict that ends the first
epoch, EST_USED counts the blocks folded into the second, from zero. EST_DROP
counts dropped blocks and stops at ``2^32 - 1``. EST_HELD holds the held-mode mask of the last run that
ended an epoch, bit ``k - 1`` for mode ``k``.

Coupled modes
-------------

The per-mode solve above is exact only when the cross blocks of the full
normal matrix vanish. Modes ``k`` and ``k'`` meet at spur bin ``g`` through
the regressors ``Y(g - s_k)`` and ``Y(g - s_k')``. For noise the two bins are
uncorrelated and their product averages out. Two spectral lines whose signed
frequencies sum or differ by a multiple of ``fs / M`` keep their relative phase
from block to block, because every capture starts on a word boundary, so
their product never averages out and each mode claims the whole shared bin.
The joint solve of this section fits every mode at once, with the cross blocks
taken from a few spectral lines. When no relation holds, the joint matrix is
block diagonal and the joint solve gives the per-mode result exactly, so one
solver serves every input.

This section specifies the joint solve as it was modelled in double precision
(``joint_loop.cpp`` and ``joint_study.cpp`` of ``dv/study``). The RTL is not
built yet, and the integer widths, roundings and the schedule of the solve
array follow with it. The structure below is the one the RTL will follow.

Joint normal equations
~~~~~~~~~~~~~~~~~~~~~~

The complex unknowns are ``theta_k = (a_k, beta_k)`` for every mode
``k = 1 .. M-1``, and the regressor of mode ``k`` at spur bin ``g`` is
``z_k(g) = Y(g - s_k) (1, nu(g - s_k))``. The weighted fit of every spur bin
by ``sum_k theta_k . z_k(g)`` has the normal equations ``H theta = R`` with

.. code-block:: text

   H_kk' = sum_g r[g] conj(z_k(g)) z_k'(g)^T       2 x 2 block, k, k' = 1 .. M-1
   R_k   = sum_g r[g] conj(z_k(g)) Y(g)

The diagonal blocks and the right-hand side are the sums the estimator already
keeps, mode ``M - k`` being the mirror of mode ``k``:

.. code-block:: text

   H_kk     = [ S0   S1 ;  S1  S2 ]      R_k     = ( U,        V )
   H_M-k    = [ S0  -S1 ; -S1  S2 ]      R_M-k   = ( conj(U), -conj(V) )

A real input makes ``a_(M-k) = conj(a_k)`` and ``beta_(M-k) = -conj(beta_k)``,
so there are ``2 (M - 1)`` real unknowns (6, 14 and 30 at ``M`` = 4, 8 and 16),
mode 0 being excluded as before. They are ordered by mode:

.. list-table::
   :header-rows: 1

   * - Mode
     - Real unknowns
   * - ``k = 1 .. M/2 - 1``
     - ``Re a_k``, ``Im a_k``, ``Re beta_k``, ``Im beta_k``
   * - ``k = M/2``
     - ``Re a_k``, ``Im beta_k``

With ``theta = T x``, where column ``x_i`` of ``T`` has entries ``+-1`` or
``+-j`` in the rows of modes ``k`` and ``M - k``, the real system is
``N x = b`` with ``N = Re(T^H H T)`` and ``b = Re(T^H R)``. ``T`` has no
other entries, so forming ``N`` and ``b`` takes additions only. With ``H``
block diagonal, ``N`` is block diagonal by mode and its solution equals the
2 x 2 solution of every mode (``Re a`` and ``Im beta`` of mode ``M/2``, the
parts that the channel estimates use).

Relations
~~~~~~~~~

Lines ``u`` and ``v`` are bins of ``1 .. 255``, ``u = v`` included. With
``delta = u - sigma v``, ``c`` the integer nearest to ``delta / L`` and
``o = delta - c L``, the pair is related for sign ``sigma`` when
``|o| <= JOINT_D`` and ``c`` is not a multiple of ``M``.

.. list-table::
   :header-rows: 1

   * - Relation
     - Sign ``sigma``
     - Example
   * - a line and its own mirror, ``2u`` near a multiple of ``L``
     - ``-1``, ``u = v``
     - a tone at an odd multiple of ``fs / (2 M)``
   * - two lines whose sum is near a multiple of ``L``
     - ``-1``
     - tones at 0.1017 and 0.1483 fs at ``M = 8``
   * - two lines whose difference is near a multiple of ``L``
     - ``+1``
     - tones at 0.1017 and 0.2267 fs at ``M = 8``

A relation counts only when both lines are within ``2^-LINE_LEVEL`` of the
strongest line in ``P``. ``o`` is kept with the relation, because lines whose
main lobes overlap couple the modes as well.

Line finder
~~~~~~~~~~~

At weight forming the lines of the next epoch are the ``N_LINE`` largest
local maxima of ``P`` over the unmasked bins of ``1 .. 255`` (``P[f]`` above
``P[f - 1]`` and not below ``P[f + 1]``, the lower bin first on a tie). The
line set, its relations and the weights ``r`` of every spur bin that the
relations use are written together into a double-buffered context, which the
blocks of the next epoch and the run that ends that epoch read. The next
forming writes the other half, so the run never reads weights that are being
rewritten (DR-24 of the design review).

A line is a peak when ``P[f] >= 2^LINE_GATE max(P[f - 3], P[f + 3])``. At
the end of every epoch the strongest peak of the epoch's own ``P`` is
compared with the context that weighted the epoch. When it lies more than one
bin from every line of the context, the run gives no gain or skew update and
counts as a run with every mode held. A line that appears within an epoch
(noise followed by an alternating tone, for example) therefore never drives a
solve whose weights and relations were formed without it. Noise has no peak
by this test, so the gate never acts on it.

Pair sums
~~~~~~~~~

The main lobe of a line ``u`` is the bins ``u - LOBE .. u + LOBE``, with
``LOBE = 4`` for the four-term Blackman-Harris window, whose first null lies
four bins from the peak. For every relation and every bin ``f`` of the lobe of
``u`` whose partner ``f' = f - c L`` lies within ``LOBE`` of ``sigma v``, a
used block adds

.. code-block:: text

   p(f, f') += conj(Y(f)) Y(f')

Each relation has ``2 LOBE + 1 - |o|`` products, at most 9. The mirrored and
transposed pairs are the conjugates of these and are not summed. A product is
bounded like ``C`` of the per-block sums, so the block, window and epoch sums
take the widths of ``bU``. The pair sums follow the rules of ``U``, ``V`` and
``S`` exactly: they are kept per window, folded into the epoch only at an
eligible verdict, cleared at a restart and taken only from used blocks, so
the cross blocks and the diagonal blocks always count the same blocks. The
split stage copies the lobe bins of the lines into flops as it writes them,
and the cross-spectral pass forms the products from that copy.

Cross blocks
~~~~~~~~~~~~

The run that ends an epoch forms the cross blocks from the pair sums and the
frozen weights. Every stored product, its mirror
``p(-f, -f') = conj(p(f, f'))`` and the transposes of both add, for every mode
``k = 1 .. M-1`` whose partner ``k' = k + c`` (modulo ``M``) is not mode 0,

.. code-block:: text

   w  = r[f + s_k]
   H_kk'[0][0] += w p          H_kk'[0][1] += w p nu(f')
   H_kk'[1][0] += w p nu(f)    H_kk'[1][1] += w p nu(f) nu(f')

with ``H_k'k`` the conjugate transpose. A mode is coupled when any cross
block of mode ``k`` or ``M - k`` receives a product.

Factorisation, ridge and hold
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The modes that no relation touches keep the normalised-determinant hold of
their 2 x 2 block, and a held mode drops out of the system with its unknowns.
A coupled mode is never held, because a cold start on an alternating tone
would then never move (DR-26). The remaining unknowns are solved by one
``LDL^T`` factorisation with a ridge on the coupled modes only:

.. code-block:: text

   N'_ii = N_ii + 2^-RIDGE N_ii      i an unknown of a coupled mode
   N'_ij = N_ij                      otherwise
   N' = L D L^T,   x = L^-T D^-1 L^-1 b

The pivot reciprocals come from a table seed refined by two Newton steps. A
mode that is not coupled takes no ridge, which is why the result equals the
per-mode solve when no relation holds. An input with a relation is
underdetermined, not blind: a tone at an odd multiple of ``fs / (2 M)`` gives
``M - 2`` real equations for ``2 (M - 1)`` unknowns. The ridge keeps the
combinations that the input cannot see from moving, and the loop nulls the
visible spurs over a few epochs. The cross blocks hold the lobe products only,
while the diagonal blocks and the right-hand side hold every bin, among them
the products of a line with the images of the other modes. The ridge must
exceed that inconsistency, which at a cold start is about the image level
(-30 dBc), so RIDGE is small.

The unregularised matrix of the kept unknowns has only non-negative pivots in
every solve of the study (DR-24). Gain and skew leakage is skipped at a run
whose context holds a relation (DR-27). The channel estimates and the update
follow from ``a_k`` and ``beta_k`` as in the per-mode solve.

Registers
~~~~~~~~~

The settings sit in one register, EST_JOINT, beside EST_CFG. Its address and
layout are those planned for the RTL, and the reset values are those chosen
by the study.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Field
     - Reset
     - Description
   * - 0x068
     - EST_JOINT
     - [2:0] N_LINE
     - 2
     - lines per epoch, 2 to 4; other values are illegal
   * -
     -
     - [11:8] JOINT_D
     - 8
     - largest distance in bins of a relation from a multiple of ``L``
   * -
     -
     - [20:16] LINE_LEVEL
     - 10
     - a relation counts when both lines are within ``2^-LINE_LEVEL`` of the
       strongest line in ``P`` (30 dB)
   * -
     -
     - [27:24] RIDGE
     - 3
     - ridge ``2^-RIDGE`` of each diagonal entry of a coupled mode
   * -
     -
     - [31:28] LINE_GATE
     - 6
     - peak test ``2^LINE_GATE`` (18 dB) of the update gate; 0 turns the gate
       off

EST_HELD reads a run that the gate stops as every mode held.

Cost of the run
~~~~~~~~~~~~~~~

The solve has its own array of four pipelined multipliers. The count below is
for ``N_LINE`` lines with every relation present (``N_LINE^2`` relations,
each with 9 products). A cross-block entry takes 8 multiplies per product and
mode, ``LDL^T`` takes one multiply per term with the products ``L_ik d_k``
kept and 5 per reciprocal, the two triangular solves take ``n (n - 1)``
multiplies and the scaling ``n``, and the inverse mode DFT takes
``2 M^2 + M``. The cycles assume the cross blocks, the triangular solves and
the DFT run at four multiplies per cycle, and each row of ``LDL^T`` takes the
larger of its work over four and 24 cycles (multiply, adder tree and
reciprocal in series).

.. list-table::
   :header-rows: 1

   * - ``M``, unknowns
     - ``N_LINE``
     - Cross blocks
     - ``LDL^T``
     - Triangular, DFT
     - Multiplies
     - Cycles
     - Budget
   * - 4, 6
     - 2 / 3 / 4
     - 612 / 1,377 / 2,448
     - 95
     - 36, 36
     - 779 / 1,544 / 2,615
     - 327 / 519 / 786
     - 960
   * - 8, 14
     - 2 / 3 / 4
     - 1,764 / 3,969 / 7,056
     - 707
     - 196, 136
     - 2,803 / 5,008 / 8,095
     - 888 / 1,440 / 2,211
     - 1,920
   * - 16, 30
     - 2 / 3 / 4
     - 4,068 / 9,153 / 16,272
     - 5,515
     - 900, 528
     - 11,011 / 16,096 / 23,215
     - 2,857 / 4,129 / 5,908
     - 3,840

At ``N_LINE = 2`` the joint run fits the budget of a run that ends an epoch at
every ``M``. The rest of that run (verdict, update, clamps) comes on top of
these cycles and has 633, 1,032 and 983 cycles left at ``M`` = 4, 8 and 16. ``N_LINE`` 3 and 4 need more multipliers at ``M = 16``, and 4
at ``M = 8`` as well. ``make -C dv/study joint JOINT=cost`` prints the table.

Study
~~~~~

The figures come from the double-precision closed loop of
``make -C dv/study joint``, the estimator of ``make study`` on the block's own
timeline at one capture per 1,024 word slots (the short first epoch, the pause
for the weights, the swap delay, dropped blocks), EST_LOG2 4, EST_COLD_LOG2 4,
N_COLD 6, steps 0 then 1, the four-term Blackman-Harris window and weights
that are zero where ``P`` exceeds ``(2^16 - 1) F``. They are own-spur figures
in dBFS after ``2^24`` aggregate samples from a cold start, worst over the
seeds, against -72 dBFS with 6 dB of margin (-78). They are not figures of
the RTL, which is not built.

.. list-table::
   :header-rows: 1

   * - Input
     - Command (``make -C dv/study joint`` and)
     - ``M = 8`` (8, 12, 15)
     - ``M = 16`` (16, 14, 23)
     - Per-mode solve, ``M`` = 8, 16
   * - exact ``fs/16``, ``3 fs/16``, ``5 fs/16`` at ``M = 8`` and odd
       multiples of ``fs/32`` to ``11 fs/32`` at ``M = 16``, seeds 1 to 6
     - ``JOINT=shared SEEDS=6``
     - -74.1 (14 of 18 at -78 or below)
     - -74.4 (34 of 36)
     - -62.5, -47.4
   * - the same, exact joint fit over every bin
     - the same
     - -75.3 (16 of 18)
     - -76.5 (35 of 36)
     -
   * - two tones whose sum or difference is ``fs / M`` or ``2 fs / M``,
       seeds 1 to 3
     - ``JOINT=two SEEDS=3``
     - -81.5
     - -84.9
     - -71.1, -74.7 (seed 1)
   * - tones 1 to 8 bins above and below ``fs/16`` (``M = 8``) and
       ``3 fs/32`` (``M = 16``), seed 1
     - ``JOINT=near SEEDS=1``
     - -74.6 at +1 bin, -91.1 from 2 bins
     - -76.8 at +1 bin, -95.9 from 2 bins
     - -75.6, -76.7
   * - the same, 0.25 and 0.5 bins
     - the same
     - -39.8 (exact joint fit -39.8)
     - -39.4 (exact -40.8)
     - -33.9, -33.1
   * - noise over the four wide bands and ``fs/16`` wide at 0.05 to
       0.37 fs, seed 1
     - ``JOINT=noise SEEDS=1``
     - -80.7 (-76.6 after 2^23 samples)
     - -84.0 (-82.0)
     - -79.8 (-74.0), -76.8 (-79.0)
   * - alternating tones from a converged block, ``2^25`` samples with
       leakage (KL 8), largest gain and skew move in units (limits 157
       and 13), seed 1
     - ``JOINT=hold SET=lines SEEDS=1 KL=8``
     - 324, 243 (``fs/16``); 91, 16 (``3 fs/16``); 314, 39 (``5 fs/16``)
     - 22,111, 2,412 (``fs/32``); 44, 23 (``3 fs/32``); at most 70 and 10
       for ``5 fs/32`` to ``11 fs/32``
     - 3,189, 794; 24,625, 2,258
   * - the same, own spurs of the noise after it returns, and the samples
       to reach -72 dBFS
     - the same
     - -75.4, at most ``5.4 x 10^6``
     - -75.8, at most ``8.2 x 10^6``
     -

``SET=chosen`` (the default) runs the per-mode solve, the exact joint fit and
the joint solve of this section on the same converter codes, and
``SET=lines`` the joint solve alone. In the figures ``fs/16`` wide noise
stands for the use case 2 grid's narrow bands.

The outcome for each input is:

* A tone at an odd multiple of ``fs / (2 M)`` at ``M`` = 8 and 16 converges
  from a cold start on its own spurs. Every run meets -72 dBFS, and 48 of the
  54 meet -78. From a converged block the joint solve moves gain and skew by
  less than the per-mode solve but still beyond the use case 4 limits on
  ``fs/16`` and ``5 fs/16`` at ``M = 8`` and on ``fs/32`` and ``3 fs/32`` at
  ``M = 16``.
* Two tones whose sum or difference is ``fs / M`` or ``2 fs / M`` converge on
  their own spurs below -78 dBFS.
* A tone within half a bin of an odd multiple of ``fs / (2 M)`` is not
  nulled by any of the three solves, the exact joint fit included, because
  the images of the tone and of its mirror lie under one main lobe. One bin
  away the spurs meet -72 dBFS without the 6 dB of margin, and from two bins
  they are below -91 dBFS.
* Band-limited noise converges as fast as with the per-mode solve, and the
  line gate never acts on it.

Tones near an odd multiple
~~~~~~~~~~~~~~~~~~~~~~~~~~

Write ``H_k(+-) = a_k +- j w0 b_k`` (``w0 = 2 pi f0 / fs``) for the image that
mode ``k`` makes of the positive and the negative component of a tone at
``f0 = (2p + 1) fs / (2 M) + d``.
The image ``H_k(+)`` at ``f0 + k fs / M`` and the image ``H_(k+2p+1)(-)``
lie ``2d`` apart, under one main lobe while ``2d`` is below a few bins, and a
block holds their sum ``H_k(+) A + H_(k+2p+1)(-) conj(A)``, where ``A`` is the
tone's complex amplitude at the capture start. From one capture to the next,
16,384 samples later, the second term turns against the first by
``32,768 d / fs`` cycles, so the blocks see the two coherently when that
number is near an integer, while the output resolves them as two spurs. The
image ``H_(2p+1)(-)`` lies ``2d`` below the tone itself, in bins of zero
weight, and no pair observes it. The RTL misses use case 2 on such tones
(cold start in tracking mode, spur on 16,384 output samples after ``2^24``
samples), and the per-mode solve of the study with the reset values misses
them as well. The study draws other mismatches than the RTL runs, and the
unobserved image keeps about its drawn level, so the two agree in kind but
not row by row.

.. list-table::
   :header-rows: 1

   * - Build
     - ``f0`` (fs)
     - RTL without the beat (dBFS)
     - Study, seeds 1, 2, 3 (dBFS)
   * - (8, 12, 15)
     - 0.06192
     - -37.4
     - -40.4, -47.0, -52.5
   * - (8, 12, 15)
     - 0.06347
     - -45.9
     - -54.3, -52.9, -57.5
   * - (8, 12, 15)
     - 0.18854
     - -50.8
     - -49.1, -48.9, -49.0
   * - (8, 12, 15)
     - 0.31194
     - -52.0
     - -40.4, -44.6, -47.2
   * - (8, 12, 15)
     - 0.31196
     - -38.8
     - -39.9, -48.8, -48.4
   * - (16, 14, 23)
     - 0.15569
     - -50.3
     - -50.2, -57.8, -48.2
   * - (16, 14, 23)
     - 0.15571
     - -32.3
     - -45.5, -49.6, -55.0

The study models two additions that together observe every image of such a
tone, the fields ``jitter_log2`` (5), ``beat`` and ``beat_bins`` (2) of the
spectral model's configuration. The RTL builds both, with the integer
arithmetic of Capture offset and Beat.

The capture offset makes the pair turn from block to block. Each capture
starts ``8 r`` word slots after slot 512 of its period, where ``r`` is the
low five bits of a 16-bit Galois LFSR (taps ``0xB400``, seeded with 1) that
steps eight times per period whether or not a capture starts. A capture that
would cross a qualifier block (``16 M`` word slots) starts at the last
sub-block that keeps it inside. Captures therefore start in slots 512 to 760
and stay aligned to sub-blocks, and the offset turns the pair by ``256 d r / fs``
cycles, about 4 cycles over the range of ``r`` at ``d = 0.00058 fs``. The
timeline keeps its margins. The transform ends at most 755 slots after its
capture start, 21 slots before the earliest next capture, every completion
falls 576 to 824 slots after a multiple of 1,024 and so after the verdict of
any window that ended there, and a pass ends at least 273 slots before the
next one starts. An exact relation, such as a tone at an odd multiple or two
tones whose sum is a multiple of ``fs / M``, keeps its phase at every whole
word slot, so the offset cannot separate it.

The beat observes ``H_m(-)``, ``m = 2p + 1``, under the tone. At weight
forming the strongest peak of ``P`` over bins 4 to 252 that stands ``2^6``
above ``P`` three bins either side is the beat line, taken when twice its
frequency ``f1`` (in bins, from ``P[b + 1] / P[b - 1]`` through the window's
kernel ``D(x) = sum_n win[n] exp(-j 2 pi x n / 512)``) lies within
BEAT_BINS (2) of an odd multiple ``m L``, and ``e = 2 f1 - m L``. Every used
block adds ``p = Y(b)^2``, ``q = |Y(b)|^2`` and ``p q`` at the line's peak
bin ``b`` to three sums under the rules of ``U``. The tone's power then
swings with the phase of ``A`` by an amount set by the image, and the run
that ends the epoch forms

.. code-block:: text

   z = (sum p q / n - (sum p / n) (sum q / n)) / (sum q / n)^2
   H = z conj(D(b - f1)) / D(b - f1 + e)

over the epoch's ``n`` blocks. ``H`` enters the sums of mode ``m`` as one more
pair at ``nu = -f1`` with the weight ``S0`` of that mode, or the sums of mode
``M - m`` at ``nu = f1`` with ``conj(H)`` when ``m > M/2``, before the hold
test. The estimate needs the phase of ``A`` to turn, which the capture offset
provides. On noise no peak passes the test, so noise never forms a beat line.

.. list-table::
   :header-rows: 1

   * - Addition
     - Hardware
     - Cost
   * - capture offset
     - LFSR and offset register, capture-start compare against ``512 + 8 r``
     - 16 + 8 flip-flops and a 10-bit compare
   * - beat line
     - peak search in the total pass of forming, one divide and a 64-entry
       ratio table for ``f1``, a table of ``|D(x)|`` (``|x| <= 2.5`` bins at
       1/64 bin) and a quarter-wave sine table for the factor
       ``conj(D0) / D1``, a context of ``b``, ``m``, ``f1`` and the factor
     - about 260 x 16 bits of ROM and 70 flip-flops, within ``T_form``
   * - beat sums
     - ``Y(b)`` from the split stage, ``p``, ``q`` and ``p q``, five real sums
       at window and epoch level with the rules of ``U``
     - three products per block (a few cycles on a shared multiplier), about
       600 flip-flops
   * - beat row
     - ``z``, ``H`` and the five row terms at the run that ends an epoch
     - about 25 multiplies and one reciprocal, about 60 cycles on one
       pipelined multiplier against the run budget of 960, 1,920 and 3,840

The widths of the beat sums are not fixed by the study. ``p q`` grows with
``2^(4E)``, so the estimate assumes the sums are kept at the block exponent
of the first block of the epoch and a block with another exponent is left
out of them.

The figures are own spurs in dBFS after ``2^24`` samples from a cold start,
worst over the seeds, with the reset values and the per-mode solve, from
``make -C dv/study joint JOINT=odd SET=beat SEEDS=6`` and the other groups
with ``SET=beat``. Use case 4 gives the largest gain and skew move in units
(limits 157 and 13).

.. list-table::
   :header-rows: 1

   * - Input (``JOINT``, seeds)
     - ``M``
     - Per-mode
     - Offset
     - Beat
     - Offset and beat
   * - RTL tones of the table (``odd``, 1 to 6)
     - 8
     - -33.5
     - -38.1
     - -50.1
     - -89.4
   * -
     - 16
     - -45.5
     - -44.7
     - -97.0
     - -97.5
   * - one tone within 0.0045 fs of every odd multiple in 0.02 to 0.40 fs
       (``odd``, 1 to 6)
     - 8
     - -37.6
     - -39.7
     - -80.0
     - -87.2
   * -
     - 16
     - -35.4
     - -37.1
     - -72.3
     - -90.7
   * - exact odd multiples (``shared``, 1 to 3)
     - 8
     - -69.1
     - -73.8
     - -78.4
     - -79.2
   * -
     - 16
     - -53.9
     - -55.9
     - -77.5
     - -78.5
   * - 0.25 to 8 bins from ``fs/16`` and ``3 fs/32`` (``near``, 1)
     - 8
     - -33.9
     - -37.7
     - -40.3
     - -83.8
   * -
     - 16
     - -33.1
     - -37.0
     - -44.2
     - -96.2
   * - two tones in a relation (``two``, 1 to 3)
     - 8, 16
     - -71.1, -59.0
     - -71.0, -59.6
     - -71.1, -59.0
     - -71.0, -59.6
   * - noise, wide and ``fs/16`` wide (``noise``, 1)
     - 8, 16
     - -79.8, -76.8
     - -78.8, -76.9
     - -79.8, -76.8
     - -78.8, -76.9
   * - use case 4, alternating tones (``hold``, 1, ``KL=8``)
     - 8
     - 3,189, 794
     - 3,431, 533
     - 1,959, 864
     - 1,931, 627
   * -
     - 16
     - 24,625, 2,258
     - 25,393, 2,238
     - 24,122, 2,208
     - 24,556, 1,973

The use case 2 grid of ``make -C dv/study run SET=beat SEEDS=1 BUILDS=3``
(reset values R, with the offset J, with the offset and the beat JB, worst own
spur in dBFS, seed 1) shows the additions leave the other inputs where they
were. The beat takes no line on noise, so JB equals J there, and the offset
moves single noise runs by up to 5 dB either way, because it captures other
blocks.

.. list-table::
   :header-rows: 1

   * - Input
     - (8, 12, 15) R, J, JB
     - (16, 14, 23) R, J, JB
     - (4, 10, 7) R, J, JB
   * - noise over the four wide bands
     - -79.8, -78.8, -78.8
     - -77.4, -79.9, -79.9
     - -60.2, -57.3, -57.3
   * - noise fs/16 wide
     - -85.2, -83.9, -83.9
     - -87.1, -87.8, -87.8
     - -58.7, -60.3, -60.3
   * - noise fs/64 wide
     - -84.9, -83.7, -83.7
     - -91.2, -91.5, -91.5
     - -73.2, -76.6, -76.6
   * - noise fs/256 wide
     - -85.4, -86.1, -86.1
     - -92.4, -91.1, -91.1
     - -78.8, -74.2, -74.2
   * - tones drawn over the band
     - -92.3, -93.8, -93.8
     - -91.9, -91.4, -91.4
     - -85.4, -88.2, -88.2
   * - exact odd multiples
     - -64.5, -37.6, -80.9
     - -58.4, -58.3, -77.3
     -
   * - drift, tone
     - -74.0, -74.1, -74.1
     - -74.3, -74.2, -74.2
     - -73.3, -73.8, -73.8
   * - drift, noise over 0.02 to 0.40 fs
     - -63.7, -62.6, -62.6
     - -68.7, -68.2, -68.2
     - -54.6, -53.6, -53.6

In the model of ``make study``, whose weights are not zeroed near the tone,
the offset alone makes an exact odd multiple worse at ``M = 8``, and the beat
recovers it.

In double precision the capture offset with the beat meets -72 dBFS on every
tone near an odd multiple that was run: the seven tones that missed on the
RTL and one draw within 0.0045 fs of every odd multiple at ``M`` = 8 and 16,
for seeds 1 to 6 (96 runs, of which the per-mode solve misses 65), the exact
odd multiples and the tones 0.25 to 8 bins away. The worst run is -77.3 dBFS,
on an exact odd multiple at ``M = 16`` in the use case 2 grid, and every tone
off an exact odd multiple stays below -83 dBFS. Neither part suffices alone.
The offset does not help two tones in an exact relation, which keep their
figures, and use case 4 is still missed by more than a factor of ten on the
alternating tones. The joint solves were not measured with these additions.
The figures of the RTL and of the bit-exact closed loop with the capture
offset and the beat are in the README (``est_odd_multiple_tones``).

Parameters
----------

The reset values come from the double-precision closed loop of ``make study``,
which runs this estimator on the block's own timeline (one block every 1,024
word slots, the capture offset, the short first epoch, the pause for the
weights, the swap delay and the dropped blocks) with an ideal corrector, from
cold starts within 2^24 aggregate samples, seeds 1 to 3.

.. list-table::
   :header-rows: 1

   * - Value
     - Reset
   * - ``MASK``
     - 2
   * - EST_LOG2, EST_COLD_LOG2, N_COLD
     - 4, 4, 6
   * - KG_COLD, KS_COLD, then STEP's KG, KS
     - 0, 0, then 1, 1
   * - FLOOR_LOG2, HOLD_LOG2
     - 16, 6
   * - window
     - four-term Blackman-Harris

No setting meets every target of the study. Longer epochs and half steps
give use case 2 its 6 dB of margin but lag the drift of use case 3 on a tone,
and the reset values keep the tone drift inside its target. The worst own spur
in dBFS over the three seeds for the reset values (R), for EST_LOG2 5,
EST_COLD_LOG2 5, N_COLD 4 with KG and KS 2 (C), and for EST_LOG2 6 with the
rest of C (S), from ``make -C dv/study run SET=tracking SEEDS=3 BUILDS=3`` and
``SET=steps``:

.. list-table::
   :header-rows: 1

   * - Input
     - (8, 12, 15) R, C, S
     - (16, 14, 23) R, C, S
     - (4, 10, 7) R, C, S
   * - noise over the four wide bands
     - -68.0, -73.9, -79.7
     - -75.8, -83.9, -85.0
     - -59.2, -58.7, -58.8
   * - noise fs/16 wide
     - -78.2, -84.3, -85.6
     - -85.5, -91.1, -89.9
     - -59, -59, -59
   * - noise fs/64 wide
     - -83.7, -88.4, -89.2
     - -90.3, -90.9, -91.7
     - -72.5, -72.2, -72.9
   * - noise fs/256 wide
     - -84.8, -84.5, -85.3
     - -89.7, -90.8, -90.6
     - -77.0, -82.4, -83.3
   * - tones drawn over the band
     - -91.9, -92.5, -92.8
     - -91.6, -91.5, -91.4
     - -82.9, -85.9, -86.5
   * - drift, tone
     - -74.0, -65.8, -60.5
     - -73.6, -65.0, -60.0
     - -73.3, -65.4, -60.1
   * - drift, noise over 0.02 to 0.40 fs
     - -61.0, -62.4, -59.1
     - -68.7, -63.9, -59.7
     - -54.6, -56.5, -56.3

These exclude the offset lines, which belong to the offset loop. The study
takes the worst window over the whole drift, and on noise no schedule meets
-66 dBFS there. At (4, 10, 7) the 7-tap differentiator limits skew (Limits).
The bit-exact closed loop of the block's arithmetic (``make -C dv/modelrun
uc2 SEED=1``, default build) gives these worst probes for the rows of the
use case 2 grid with the reset values, the whole band in brackets:

.. list-table::
   :header-rows: 1

   * - Row
     - Probes
   * - wide bands (0.02-0.40, 0.02-0.20, 0.20-0.40, 0.10-0.30 fs)
     - -77.2, -86.5, -81.0, -87.9 (-78.3)
   * - fs/16 wide at 0.05, 0.10, 0.20, 0.30, 0.37 fs
     - -88.1, -74.9, -81.7, -89.7, -83.0 (-75.1)
   * - fs/64 wide at the same centres
     - -88.8, -90.3, -91.5, -87.1, -56.2 (-56.2)

The band at 0.37 fs holds 3 fs/8, whose offset line is its worst probe. The
band at 0.10 fs holds fs/8, and its three probes give the same figure, which
points to the offset line there as well.

Limits
------

Band-limited noise that covers a multiple of ``fs / M`` cannot be told from an
offset line at that frequency. An unbiased estimate of the complex amplitude of
a line under Gaussian noise of two-sided density ``S`` (power per unit of
normalised frequency) at its frequency has a variance of at least ``S / N``
over ``N`` samples. A real line of that variance on each of its two
components stands ``10 log10(4 S / N)`` dB below a full-scale sine. The tests
of the use case 2 grid draw noise of 0.25 of full scale rms, so a band of
width ``B`` (in ``fs``, one side) has ``S = 0.0625 / (2 B)``, and after
``N = 2^24`` samples the bound on the line at 3 fs/8 is:

.. list-table::
   :header-rows: 1

   * - Band around 0.37 fs
     - Bound on the line at 3 fs/8
   * - fs/16 wide
     - -69.2 dBFS
   * - fs/64 wide
     - -63.2 dBFS
   * - fs/256 wide
     - -57.2 dBFS

The use case 2 target of -72 dBFS lies below each bound, so no unbiased
estimate meets it on these inputs. The tone gate of the offset statistics is
not an unbiased estimate and can do better on some draws. The measured figures
are in the README beside the bound.

At ``DIFF_TAPS`` 7 the response ``H(w) / w`` of the differentiator runs from
1.13 to 0.87 over 0.02 to 0.40 fs (a ripple of 12.9%, :doc:`differentiator`).
The skew loop nulls the image where it converged, so at a frequency ``f`` the
corrected skew keeps a relative error ``e`` of up to the peak-to-peak ripple,
25.8%, between the two ends of the band, and of up to the ripple, 12.9%, from
a loop that converged near the middle. A skew pattern within the use case 2
draw of ±0.5% has mode amplitudes ``|T_k|`` of at most 0.5% of a sample
period, and the image of a -1 dBFS tone then stands at
``20 log10(0.891 * 2 pi f * |T_k| * e)``. At 0.40 fs that is -50.8 dBFS for
``e`` of 25.8% and -56.8 dBFS for ``e`` of 12.9%, so the small build cannot
meet -72 dBFS over a wide band on every skew draw.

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
     - spectrum buffers, cross-spectral pairs of one bin per cycle on ``M/2``
       lanes, block sums, ``|Y(f)|^2`` for ``P``
     - two spectrum buffers and the weights, ``L/2 + 1`` rows of
       ``M`` x 32 and ``M`` x 16 bits
   * - ``tic_est_weight``
     - ``P`` accumulation a row at a time, the total, the floor and four weight
       dividers
     - ``P``, ``L/2 + 1`` rows of ``M`` x 48 bits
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
   * - ``o_xspec_wr_buf``
     - out
     - 1
     - ``i_wr_buf`` of ``tic_est_xspec``, the parity of the capture's period,
       set with ``o_fft_start``
   * - ``o_xspec_start``, ``o_xspec_rd_buf``
     - out
     - 1 each
     - ``i_start`` and ``i_rd_buf`` of ``tic_est_xspec``, in slot 1,026 of the
       block, with the parity of the block's period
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
   * - ``i_xspec_beat``
     - in
     - 227 (``est_beat_blk_t``)
     - the block's beat values ``pre``, ``pim``, ``q``, ``tre``, ``tim``,
       ``tq``, with ``valid`` clear when the block has none, taken at
       ``i_xspec_done``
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
     - 1, ``log2(M/2)``, 4 (``est_sum_e``)
     - read of an epoch sum. SUM_URE to SUM_S2 (0 to 6, in the order of
       ``i_xspec_sum``) read that sum of mode ``i_rd_mode + 1``. SUM_BPRE
       to SUM_BTIM (7 to 11) and SUM_BTQ (13) read the beat sums and
       SUM_BN (12) the beat count, zero-extended, whatever ``i_rd_mode``
       is. Values 14 and 15 read 0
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
     - a sum saturated, for STICKY.EST_SAT. It is high for one cycle for each
       sum that saturates in a block's fold, and for one cycle when any sum
       saturates in a verdict's fold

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
     - high from the cycle after ``i_start`` until the last row is out
   * - ``o_row_valid``
     - out
     - 1
     - a spectrum row is on ``o_row*``, at most one per cycle
   * - ``o_row_idx``
     - out
     - 7
     - the row ``c``, 0 to ``256 / M``, each exactly once per block in the
       order of Spectrum rows
   * - ``o_row``
     - out
     - ``M`` x 32
     - entry ``j`` of row ``c`` in element ``j``, real part at bits 15 .. 0,
       imaginary part at 31 .. 16
   * - ``o_row_exp``
     - out
     - 5
     - the block exponent ``E``, valid with every row

``i_start`` may only be high while ``o_busy`` is low, and ``i_cap_we`` only
while ``o_busy`` is low.

``tic_est_xspec`` ports:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_row_valid``, ``i_row_idx``, ``i_row``, ``i_row_exp``
     - in
     - 1, 7, ``M`` x 32, 5
     - the rows of ``tic_est_fft``, written to spectrum buffer ``i_wr_buf``
       in the cycle they arrive
   * - ``i_wr_buf``
     - in
     - 1
     - buffer that arriving rows are written to
   * - ``i_start``, ``i_rd_buf``
     - in
     - 1 each
     - start the pass over buffer ``i_rd_buf``
   * - ``i_r_we``, ``i_r_row``, ``i_r_data``
     - in
     - 1, 7, ``M`` x 16
     - write weight row ``i_r_row``, element ``j`` at bits ``16 j`` upwards;
       only while no pass runs
   * - ``i_beat``
     - in
     - 48
     - the beat context in force (``est_beat_ctx_t``), taken at ``i_start``.
       Only ``valid`` and ``bin`` are used
   * - ``o_busy``
     - out
     - 1
     - a pass runs, or the weights are being cleared after reset
   * - ``o_q_valid``, ``o_q_row``, ``o_q_pos``, ``o_q_last``
     - out
     - 1, 7, ``log2(M)``, 1
     - ``q[f]`` of element ``o_q_pos`` of row ``o_q_row``, for every unmasked
       ``f`` of 1 to 255 once per pass, ``o_q_last`` on the last of its row
   * - ``o_q``, ``o_q_exp``
     - out
     - 30, 5
     - ``q[f]`` and ``E``
   * - ``o_done``
     - out
     - 1
     - one cycle, ``N + 8`` cycles after ``i_start``, when the pass is
       complete
   * - ``o_sum``
     - out
     - ``M/2`` x 7 sums
     - ``bU``, ``bV``, ``bS0``, ``bS1``, ``bS2`` of every mode, held from
       ``o_done`` until the next ``i_start``
   * - ``o_exp``
     - out
     - 5
     - ``E`` of the block of the pass
   * - ``o_beat``
     - out
     - 227
     - ``pre``, ``pim``, ``q``, ``tre``, ``tim`` and ``tq`` of the block at bin
       ``i_beat.bin`` (``est_beat_blk_t``), with ``valid`` as taken from
       ``i_beat``. The values are 0 when ``valid`` is clear. Held from
       ``o_done`` until the next ``i_start``

The rows of a pass do not interleave in the ``q`` stream, and the first ``q``
of a row follows the last ``q`` of the row before by at least 3 cycles, which
leaves the one-port ``P`` a cycle to write each row back. A row may be written
to the buffer that no pass reads in any cycle, so a row that arrives in the
cycle of ``i_start`` must go to the other buffer. The weights are 0 after
reset.

``tic_est_weight`` ports:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_q_valid``, ``i_q_row``, ``i_q_pos``, ``i_q_last``, ``i_q``, ``i_q_exp``
     - in
     - 1, 7, ``log2(M)``, 1, 30, 5
     - the ``q[f]`` stream of ``tic_est_xspec``
   * - ``i_p_add``
     - in
     - 1
     - the block of the current pass adds to ``P``; constant through a pass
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
     - high from the cycle after ``i_form`` until the beat line is found,
       ``T_form - 2`` cycles whatever the line
   * - ``o_r_we``, ``o_r_row``, ``o_r_data``
     - out
     - 1, 7, ``M`` x 16
     - weight row writes to ``tic_est_xspec``
   * - ``o_beat``
     - out
     - 48 (``est_beat_ctx_t``)
     - the beat context of Line, not valid after reset. It takes the context
       of a forming in the cycle in which ``o_forming`` falls and holds it
       until the next forming ends. Every field is zero when no line is taken

``i_form`` may only be high while no pass runs and ``o_forming`` is low, and no
pass starts while ``o_forming`` is high. A row of ``P`` is read at the first
``q`` of its row and written back in the cycle after the last.

``tic_ram_sp`` has the parameters ``DEPTH`` and ``WIDTH`` and the ports
``i_clk``, ``i_en``, ``i_we``, ``i_addr``, ``i_wdata`` and ``o_rdata``. A read
in cycle ``n`` (``i_en`` high, ``i_we`` low) gives the data in cycle ``n + 1``,
and ``o_rdata`` holds it until the next read. A write does not change
``o_rdata``. There is no write mask.
