Equalizer estimator and loop
============================

The equalizer's estimator measures, for every spatial mode, how far the
corrected output's image response is from zero, as a combination of the basis
filters' own responses. It is the calibration engine's spectral estimator
(:doc:`estimator`) with a higher-order fit. Blocks of the equalizer's output
are captured, windowed and transformed by the engine's modules, the products
``Y(f + s_k) Y*(f)`` are weighted by the engine's weights and summed per band
of bins, and at the end of an epoch ``tic_eq_solve`` (:doc:`eq_solve`) fits
each mode's sums by the ``P + 1`` basis responses and steps the coefficients of
:doc:`eq_datapath`. The qualifier ``tic_eq_qual`` holds the loop on inputs
that cannot identify the fit.

This page is the design that the RTL will follow. The estimator, the
qualifier and the loop are not yet built. Every figure below comes from the
double-precision model of ``make eq-study`` (``dv/eq/study``), which runs this
estimator and loop on the block's own timeline. The study does not meet the
convergence targets of the equalizer's plan, and the section on results says
by how much and why.

Notation
--------

``M`` is ``NUM_CH``, ``P = EQ_SHAPES + 1``, ``L = 512 / M`` and ``s_k = k L``
is the shift of mode ``k``. Bins are ``f = 0 .. 511``, taken modulo 512, and
``nu(f)`` is the signed bin (``f`` below 256, ``f - 512`` otherwise). A bin is
masked when its circular distance to the nearest multiple of ``L`` is at most
``MASK`` (2), as in the engine.

``B_p(f)`` is the response of basis filter ``p`` at ``f`` cycles per sample,
``B_0 = 1``, with the taps of ``tic_eq_basis_coef.h`` applied as
``sum_k h_p[k] x[n + k]``. ``phi_p`` is ``B_p`` at the bins, scaled by a power
of two ``2^e_p`` so that ``|phi_p| <= 1`` at every bin:

.. list-table::
   :header-rows: 1

   * - Order
     - Filter
     - Largest ``|B_p|`` over the bins, 7 to 23 taps
     - ``e_p``
   * - 0
     - gain, ``B_0 = 1``
     - 1
     - 0
   * - 1
     - differentiator
     - 2.42 to 2.58
     - -2
   * - 2 .. P
     - shapes at 0.8, 1.1 and 1.5 fs (0.8 and 1.5 fs at ``EQ_SHAPES`` 2)
     - 0.25 to 0.46
     - 1

``e_p`` is the same at every CI build and is computed with the basis table.

Timeline
--------

The estimator counts word slots from reset. A capture of 32 words (512
samples) starts every 1,024 word slots, and its completion is fixed at 3,072
slots after its start. The transform of a block runs in the period after its
capture and the band sums in the period after that, so one FFT instance
serves if it ends within 1,024 cycles, and two in ping-pong otherwise
(EQ-3). The equalizer has no statistics windows, so captures and completions
are not tied to any window.

.. list-table::
   :header-rows: 1

   * - Word slots from the capture start
     - Work
   * - 0 to 31
     - capture of the 13-bit sample ``s = round(y / 8)`` of the 16-bit output
   * - 32 to 2,047
     - window, FFT and split stage (the engine's ``tic_est_fft``)
   * - 2,048 to 3,071
     - band sums and ``|Y(f)|^2`` of the block (one bin per cycle, ``M/2``
       pairs per bin)
   * - 3,072
     - completion: the block's band sums are folded or the block is dropped

A block is dropped, and counted, when any of these holds:

* one of its 32 words was invalid, a bypass word, or carried an overrange
  flag in any lane;
* its energy ``sum s^2`` over the 512 samples is below ``512 POW_MIN``
  (silence);
* the coefficient set active at its completion is not the set that corrected
  its first word (swap-epoch rule);
* an epoch ended between its capture start and its completion;
* it was captured before the first weights were formed, in any epoch after the
  first.

Within one word slot a commit of a new set takes effect first, then a
completion, then a capture start. The power ``P`` takes every block whose
words pass the first two rules, whatever happens to it later, as in the
engine.

Transform and weights
---------------------

The window (four-term Blackman-Harris), the FFT, the split stage, the block
exponent ``E`` and the weights are those of :doc:`estimator`, by
instantiation. ``P[f]`` accumulates ``|Y(f)|^2`` over an epoch, and the
weights formed from it at the epoch end,

.. code-block:: text

   F    = 2^-FLOOR_LOG2 times the mean of P over the unmasked bins
   r[f] = 1 / (P[f] + F)           unmasked f,  r[f] = 0 masked f

(in the engine's 16-bit form), weight every block captured after forming.
The weights are therefore frozen within an epoch.

Band sums
---------

For every mode ``k = 1 .. M/2`` and every bin ``f`` with neither ``f`` nor
``g = f + s_k`` masked, the pass forms the engine's products

.. code-block:: text

   u  = (r[g] Y[g] conj(Y[f])) >>> 16           complex, ure and uim of the engine
   v  = nu(f) u                                 vre and vim of the engine

and adds them to the sums of the band that holds ``f``. The signed bins
``-256 .. 255`` are split into ``EQ_BANDS = 32`` bands of 16 bins,
band ``b = floor((nu(f) + 256) / 16)``, centre ``c_b = 16 b - 248``:

.. code-block:: text

   bU_kb += u          bV_kb += v                  per block, b = 0 .. 31

Bins are visited in order within a mode, so each mode needs one running sum
per part, written to the block-sum store at each band boundary. The block
sums have the widths of the engine's (40 bits for ``bU``, 48 for ``bV``, each
part). At completion a used block is folded into the epoch sums
``U_kb = sat64(U_kb + sh(bU_kb, 16 - 2E))`` and likewise ``V_kb``, with the
engine's STICKY flag on saturation. No multiplier is added to the engine's
pass. The arrays are:

.. list-table::
   :header-rows: 1

   * - Array
     - Entries
     - Bits at ``NUM_CH`` 4, 8, 16
   * - block band sums, ``bU`` and ``bV``
     - ``(M/2) x 32 x 4`` parts of 40 or 48 bits
     - 11,264, 22,528, 45,056
   * - epoch band sums, ``U`` and ``V``
     - ``(M/2) x 32 x 4`` parts of 64 bits
     - 16,384, 32,768, 65,536

Both go through ``tic_ram_sp`` above 4,096 bits. The block store is double
buffered when a completion and the next pass overlap.

Formation after the epoch
~~~~~~~~~~~~~~~~~~~~~~~~~

At the epoch end the right-hand sides are formed from the band sums, using
``phi_p`` and its slope per bin at each band centre:

.. code-block:: text

   phi_pb   = 2^e_p B_p(c_b / 512)
   dphi_pb  = 2^e_p dB_p/dnu at c_b / 512              per bin of nu
   U_p(k)   = sum_b conj(phi_pb) U_kb + conj(dphi_pb) (V_kb - c_b U_kb)

The matrix is formed from the epoch's power and the weights of that epoch,
before the weights are re-formed:

.. code-block:: text

   w_k(f)   = r[f + s_k] P[f]                    f, f + s_k unmasked
   S_pq(k)  = (N_U / N_P) sum_f w_k(f) conj(phi_p(f)) phi_q(f)      p <= q

``N_U`` is the number of blocks folded into ``U`` and ``N_P`` the number added
to ``P`` in the epoch. The ratio is applied as a product (``N_P`` on ``U``,
``N_U`` on ``S``), because the sums restart at a swap while ``P`` does not.
The sums are handed to ``tic_eq_solve`` with the scale of ``phi_p`` undone and
the sign of the fit turned into a coefficient error, so that ``S a = U`` holds
with ``a`` the mode DFT of the channels' coefficient errors:

.. code-block:: text

   S_pq to the solve = 2^(2 e_max - e_p - e_q) S_pq
   U_p  to the solve = -2^(2 e_max - e_p) U_p         e_max = max e_p

``phi_pb`` and ``dphi_pb`` are a generated table of ``32 P`` complex pairs per
build, and ``phi_p(f)`` for ``f = 0 .. 256`` a generated table of ``257 P``
complex entries (the rest follow from ``phi_p(-nu) = conj(phi_p(nu))``).
Every ``|S_pq|`` and ``|U_p|`` is bounded like the engine's ``S0`` and ``U``,
because ``|phi_p| <= 1``, ``|nu - c_b| <= 8`` within a band and
``16 |dphi_pb| <= 0.58`` at every build (EQ-4).

Forming ``U`` takes ``(M/2) 32 (P + 1)`` pairs of complex products and forming
``S`` takes about ``(M/2) 480 (P + 1)(P + 2) / 2`` real-by-complex products,
115,200 real products at ``NUM_CH`` 16. Both run after the epoch end, inside
the commit delay below, which at ``NUM_CH`` 16 takes 14 real products per
cycle for ``S`` within 8,192 cycles.

Choice of the sums
~~~~~~~~~~~~~~~~~~

The exact sums in the pass, the per-bin epoch sums and the band sums keep the
same fixed point when the band sums follow ``phi_p`` closely enough. The study
compared them from cold (Results, sums compared). Thirty-two bands with
the slope converge like the exact sums at every build, while 16 bands run away
at (4, 10, 2, 7) and (16, 16, 3, 23) and 4 or 8 bands at every build. The band
form adds no multiplier to the engine's pass and has the smallest arrays:

.. list-table::
   :header-rows: 1

   * - Form
     - Multipliers in the pass, added, ``NUM_CH`` 4, 8, 16
     - RAM bits at ``NUM_CH`` 16
     - Real products after the epoch for ``U``, ``NUM_CH`` 16
   * - exact, ``U_p`` per pair and order
     - ``(M/2)(P + 1) 4``: 32, 80, 160
     - about 8,000, in flip-flops
     - none
   * - per-bin epoch sums of ``r C``
     - none
     - about 720,000 (block and epoch)
     - 81,920
   * - 32 bands with slope (chosen)
     - none
     - 110,592
     - 10,240

Epochs and swaps
----------------

The first epoch after reset forms the weights only. It ends when ``P`` holds
``2^4`` blocks and gives no update. Every later epoch ends at the completion
after which ``N_U`` reaches ``2^EST_COLD_LOG2`` while the step schedule is
cold (the first N_COLD updates after reset, an apply or a return to
tracking), and ``2^EST_LOG2`` after that.

At an epoch end every block in flight is dropped, captures pause for
``T_PAUSE = 12,288`` word slots while ``S`` and ``U`` are formed and the
weights are re-formed, and the solve runs. Its set is committed at a word
boundary no later than ``T_COMMIT = 8,192`` slots after the epoch end, so
the first capture after the pause is corrected by the new set. The study also
ran 32,768 slots for both, which lost up to 5 dB at one pole. At every commit that changes a
coefficient, and at every apply, the band sums and ``N_U`` restart, and the
blocks in flight are dropped at completion under the swap-epoch rule. ``P``
and the weights are kept. A held epoch (qualifier) commits nothing and does
not restart the sums, but its sums are cleared at the epoch end like every
epoch's.

Loop
----

``tic_eq_solve`` solves each mode's ridged system, forms the channel errors
by the inverse mode DFT without mode 0 and updates every enabled order:

.. code-block:: text

   c_mp -= 2^-k_p e_mp,  then leakage c -= 2^-KL c, the clamp of order p,
   and the mean over channels removed

with the clamps of :doc:`eq_datapath` (``2^16``, ``2^15`` and ``2^17 - 1``
coefficient LSBs of ``2^-20`` for order 0, order 1 and the shapes). The
arithmetic is that of :doc:`eq_solve`.

Qualifier
---------

``tic_eq_qual`` drops silent and overranged blocks (rules above) and judges
every epoch before its solve. The line test looks for the ``N_LINE`` strongest
local maxima of ``P`` over the unmasked bins 1 to 255 (a bin not below its
left neighbour and above its right one), takes the power of the unmasked bins
within 3 bins of each (each bin once), and holds the epoch when that power is
more than ``LINE_TH`` of the unmasked power. A held epoch commits nothing, so
no coefficient moves, and counts a hold reason. The four-term Blackman-Harris
main lobe spans 4 bins each side, so a tone leaves almost all of its power
within 3 bins.

Settings
--------

.. list-table::
   :header-rows: 1

   * - Setting
     - Reset value
     - Meaning
   * - EST_LOG2
     - 6
     - used blocks per tracking epoch, ``2^EST_LOG2``
   * - EST_COLD_LOG2
     - 4
     - used blocks per cold epoch
   * - N_COLD
     - 4
     - updates made with the cold steps
   * - cold steps ``k_p``
     - 0 for every order
     - step ``2^-k_p`` of the estimate while cold
   * - tracking steps ``k_p``
     - 1 for every order
     - step after the cold phase
   * - RIDGE
     - 10
     - ridge ``2^-RIDGE`` of each diagonal entry
   * - FLOOR_LOG2
     - 16
     - weight floor, as in the engine
   * - KL (leakage)
     - 0 (off)
     - leakage shift per update
   * - POW_MIN
     - 64
     - silence, mean ``s^2`` per sample (an rms of 8 ``s`` units)
   * - LINE_TH
     - 0.85
     - share of the unmasked power in the lines that holds an epoch
   * - N_LINE
     - 4
     - lines of the line test
   * - ``EQ_BANDS``
     - 32, fixed
     - bands of the sums
   * - ``MASK``
     - 2, fixed
     - as in the engine

Results
-------

Every figure here is from the double-precision study of ``make eq-study``
and none from RTL. The study runs the estimator and loop above on the block's
timeline: a capture every 1,024 word clocks, the 16-bit output rounded to 13
bits, the four-term Blackman-Harris window, weights from the previous epoch's
power, the masks, the first epoch that forms the weights only, the pause, the
commit delay, the swap-epoch rule and the drops. The basis is the generated
table ``tic_eq_basis_coef.h`` at every figure unless a row says otherwise.

The converter model gives every sub-ADC a first-order front end with its own
pole ``f_p (1 + eps_m)``, applied exactly to every analytic tone, with gain
drawn from ±3%, skew from ±0.5% of a sample period and ``eps_m`` from ±2%
(zero in the rows without spread), no offset, quantisation at ``IN_W`` bits
and 0.5 LSB rms of thermal noise. The input is band-limited noise of 128
tones at an rms of 0.2 of full scale, the convention of the engine's study.
Behind the engine, the converter has the engine's width and differentiator
(12 bits and 15 taps at ``NUM_CH`` 8, 14 bits and 23 taps at 16) and the
engine applies fixed gain and skew fitted by least squares to its own output
over the band, with orders 0 and 1 of the
equalizer on. A figure is the worst image over 9 probes of -1 dBFS spread
evenly over the input's band and over every mode, computed from the exact
per-channel response of the converter, the engine and the equalizer with the
active coefficients, at ``2^25`` aggregate samples from cold (``2^24`` for
the rows without spread), worst over seeds 1 to 3. The target is -80 dBFS
(-72 dBFS without spread).

The convergence targets are missed at every build, by 2 to 18 dB at the
default build and by more at the other two:

.. list-table:: Worst image (dBFS) at the poles 0.8, 1.0 and 1.5 fs, ``make eq-study SET=final``
   :header-rows: 1

   * - Input
     - (8, 16, 3, 15)
     - (4, 10, 2, 7)
     - (16, 16, 3, 23)
   * - noise 0.02 to 0.40 fs
     - -61.9, -65.4, -66.5
     - -51.6, -49.7, -54.4
     - -55.1, -50.9, -53.5
   * - noise 0.02 to 0.20 fs
     - -67.9, -67.1, -66.9
     - -53.0, -53.0, -55.2
     - -56.5, -41.8, -51.8
   * - noise 0.20 to 0.40 fs
     - -76.4, -65.8, -74.4
     - -56.2, -58.9, -54.3
     - -69.4, -74.8, -74.8
   * - noise 0.10 to 0.30 fs
     - -75.6, -78.2, -75.4
     - -61.8, -63.2, -57.4
     - -63.9, -64.9, -65.7
   * - no spread, 0.02 to 0.40 fs, ``2^24``
     - -57.3, -60.1, -59.2
     - -51.4, -53.4, -50.6
     - -50.5, -55.8, -49.9
   * - behind the engine, 0.02 to 0.40 fs
     - -55.9, -59.1, -60.7
     - not applicable (``IN_W`` 10)
     - -65.1, -59.6, -58.6

Each run uses 1,637 blocks of the 2,047 captured, drops 59 (in flight at an
epoch end or across a commit) and makes 28 updates. The -41.8 dBFS at
(16, 16, 3, 23) is one seed whose shapes run to their clamps.

The hold runs converge for ``2^25`` samples on the wide band at a pole of
1.0 fs, then see ``2^24`` samples of the hold input, then ``2^25`` of noise
again (seeds 1 to 3, ``make eq-study SET=final GROUPS=hold-tone,hold-tones,hold-silence,hold-overrange``):

.. list-table:: Largest coefficient move during the hold input, percent of the order's clamp span
   :header-rows: 1

   * - Hold input
     - (8, 16, 3, 15)
     - (4, 10, 2, 7)
     - (16, 16, 3, 23)
   * - tone at 0.1373 fs, -1 dBFS
     - 0.00
     - 0.00
     - 0.00
   * - tones at 0.0917 and 0.3121 fs, -7 dBFS each
     - 0.00
     - 0.00
     - 0.00
   * - silence (thermal noise only)
     - 0.00
     - 0.00
     - 0.00
   * - noise with a 1.3 FS tone for 4,096 of every 65,536 samples
     - 6.41
     - 20.67
     - 17.97

The tone runs are held by the line test (every epoch of the tone input), and
silence by dropping every block. The overrange runs drop only the blocks that
clip, and the blocks between the bursts keep updating a loop that has not
settled, so the 1% limit is missed there. None of the runs returns below -80
dBFS after the noise returns, because none gets there from cold.

Qualifier figures, over every noise run of the grid and the tone runs:

.. list-table::
   :header-rows: 1

   * - Input
     - Share of the unmasked power in the 4 lines
   * - noise 0.02 to 0.40 fs
     - 0.098 to 0.207
   * - noise over the half and mid bands
     - 0.194 to 0.420
   * - one or two tones
     - 1.000

LINE_TH 0.85 leaves the noise at least 6 dB more power outside the lines than
the threshold allows (0.58 against 0.15 of the total) and the tones more than
20 dB less. POW_MIN 64 is the engine's value. The band-limited noise at 0.2 FS
rms gives a mean ``s^2`` above 10^5 at ``IN_W`` 10, so no noise block was
dropped as silent, and every block of the silence input was.

Condition and pivots
~~~~~~~~~~~~~~~~~~~~

The largest condition number of ``S`` over every mode and solve of the grid,
as formed and after scaling to a unit diagonal, and the smallest LDL^T pivot
over its diagonal entry with RIDGE 10:

.. list-table::
   :header-rows: 1

   * - Build
     - ``cond(S)``
     - unit diagonal
     - smallest pivot ratio
   * - (8, 16, 3, 15)
     - 2.5 x 10^8
     - 7.8 x 10^7
     - 1.31 x 10^-3
   * - (4, 10, 2, 7)
     - 7.9 x 10^5
     - 1.1 x 10^5
     - 1.70 x 10^-3
   * - (16, 16, 3, 23)
     - 1.1 x 10^9
     - 6.1 x 10^8
     - 1.30 x 10^-3

The shapes at 0.8, 1.1 and 1.5 fs are close to collinear over the bins that
the weights favour. Unridged, the unit-diagonal system needs 30 bits for its
smallest pivot at (16, 16, 3, 23), more than the 30 fraction bits of
``EQ_SOLVE_FRAC`` leave for precision. With RIDGE 10 every pivot is at least
``2^-10`` of its diagonal entry, so the 30-bit normalised pivots of
:doc:`eq_solve` keep at least 20 significant bits at every build.

Coefficient quantisation
~~~~~~~~~~~~~~~~~~~~~~~~

Rounding every coefficient to ``2^-20`` changes a channel's response by at
most ``2^-21 sum_p max |B_p|``, which is 4.7 at (16, 16, 3, 23), so no
quantisation spur of a -1 dBFS tone can exceed -114 dBFS at any build. The
study measures the spur of the rounding of the final loop state alone
(``q`` column of ``make eq-study SET=final``), and it is below -120 dBFS in
every case.

Sums compared
~~~~~~~~~~~~~

Images (dBFS) at ``2^25`` samples from cold, worst and mean over the four
bands and three poles, seed 1, ``make eq-study SET=sums SEEDS=1
GROUPS=wide,low,high,mid``:

.. list-table::
   :header-rows: 1

   * - Sums
     - (8, 16, 3, 15)
     - (4, 10, 2, 7)
     - (16, 16, 3, 23)
   * - exact
     - -64.0, -71.9
     - -49.1, -58.4
     - -52.6, -67.8
   * - 32 bands with slope (chosen)
     - -64.1, -72.4
     - -49.7, -58.7
     - -53.5, -69.4
   * - 16 bands with slope
     - -63.2, -72.3
     - -22.0, -56.2
     - -35.9, -64.8
   * - 8 bands with slope
     - -33.5, -57.2
     - -20.9, -53.3
     - -30.8, -58.5
   * - 4 bands with slope
     - -25.6, -50.7
     - -20.8, -28.5
     - -32.0, -61.3
   * - 32 bands, no slope
     - -64.0, -71.8
     - -50.8, -58.3
     - -57.5, -69.3
   * - 16 bands, no slope
     - -63.9, -72.3
     - -36.1, -53.3
     - -26.1, -65.0

Thirty-two bands without the slope come close too, but the slope costs only
the ``bV`` sums that the engine's pass forms anyway and keeps the band form's
error second order in the band width.

Why the targets are missed
~~~~~~~~~~~~~~~~~~~~~~~~~~

The estimator only sees a mode's image at bins whose image falls where the
spectrum is empty, which for wide-band noise is a strip of about 0.1 fs per
mode. The fit of ``P + 1`` complex unknowns on that strip is badly
conditioned, and the loop's noiseless fixed point (the coefficients at which
the expected sums are zero) does not extrapolate across the band. For seed 1
of the wide band at (8, 16, 3, 15), ``STUDY_TRACE=1 STUDY_FP_RIDGE=40 make
eq-study SET=chosen SEEDS=1 BUILDS=8-16-3-15 GROUPS=wide`` prints:

.. list-table:: Images (dBFS) at the poles 0.8, 1.0 and 1.5 fs, seed 1
   :header-rows: 1

   * - Coefficients
     - Generated 15-tap basis
     - 41-tap least-squares basis (``STUDY_IDEAL=1``)
   * - best fit over the band, zero mean per order
     - -88.7, -88.1, -86.7
     - -90.8, -92.2, -89.5
   * - noiseless fixed point of the estimator
     - -66.3, -68.9, -67.0
     - -72.1, -78.2, -69.0
   * - loop from cold at ``2^25`` samples
     - -63.2, -65.7, -66.8
     - -62.6, -63.1, -55.7

At (16, 16, 3, 23) the generated basis gives a fixed point of -70.3, -72.2 and
-70.6 dBFS against a best fit of -91.2 to -91.8 dBFS. No choice of steps,
epochs, ridge, floor or leakage can move the loop below its fixed point. The
study's sweep of those settings (``make eq-study SET=loop SEEDS=1
BUILDS=8-16-3-15 GROUPS=wide``, run with 16 bands) left every candidate
between -60.8 and -68.3 dBFS at its worst pole, except RIDGE 6, RIDGE 14 and
FLOOR_LOG2 12, which lost 10 dB or more, so the reset values are not tuned
against the target and carry no margin on it. Solving the
shapes as one combination fitted to the converter's nominal pole, with gain
and skew (the ``tie_own`` column of ``SET=final``, three unknowns per mode
from the same sums) gives -61.0 to -73.9 dBFS on the wide band at the default
build and -61.1 to -82.4 dBFS on the half and mid bands, which is still short
and needs the nominal pole as a setting. Meeting -80 dBFS needs a change of
the estimator's observation or of the basis that the equalizer's plan does
not yet have.
