Equalizer estimator and loop
============================

The equalizer's estimator measures, for every spatial mode, the converter's
image response as it would be without the correction, fits it by the exact
pole-offset shapes that the basis filters approximate, and projects that fit
onto the basis over the whole band. It is the calibration engine's spectral
estimator (:doc:`estimator`) with a higher-order fit. Blocks of the
equalizer's output are captured, windowed and transformed by the engine's
modules, and the products ``Y(f + s_k) Y*(f)`` are weighted by the engine's
weights and summed per band of bins. At the end of an epoch the sums, with
the known response of the active set added back, are fitted per mode by the
``P + 1`` exact targets (gain, delay and the one-pole shapes at the basis
poles), and a fixed projection turns the fit into the basis coefficients that
match it best over 0.02 to 0.40 fs. ``tic_eq_solve`` (:doc:`eq_solve`) then
steps the coefficients of :doc:`eq_datapath` towards them. The qualifier
``tic_eq_qual`` holds the loop on inputs that cannot identify the fit and on
epochs that saw an overrange burst.

This page is the design that the RTL will follow. The estimator, the
qualifier and the loop are not yet built. Every figure below comes from the
double-precision model of ``make eq-study`` (``dv/eq/study``), which runs this
estimator and loop on the block's own timeline. The study does not meet the
convergence targets of the equalizer's plan. The section on results says by
how much, compares the estimator forms that were tried, and shows that the
limit is what the estimator can observe, not the basis.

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

The fit uses ``P + 1`` targets ``t_i``, the exact responses that the basis
filters approximate, at the signed frequency ``x = nu / 512``:

.. code-block:: text

   t_0(x) = 1            t_1(x) = j 2 pi x
   t_i(x) = j x / (f_i + j x)      i = 2 .. P, f_i the shape poles of the basis

The sums measure the output's image response, which is the converter's
mismatch less the active set's correction. The active set's part is known,
so it is added back before the fit. With ``a_kp`` the mode DFT of the active
coefficients on the scale of ``phi_p``, ``a_kp = (1/M) sum_m 2^-e_p c_mp
exp(-j 2 pi k m / M)``, and ``h_k(f) = sum_p a_kp phi_p(f)`` the active
correction of mode ``k`` at bin ``f``, each mode ``k = 1 .. M/2`` forms:

.. code-block:: text

   w_k(f)    = (N_U / N_P) r[f + s_k] P[f]                f, f + s_k unmasked
   T_ij(k)   = sum_f w_k(f) conj(t_i(f)) t_j(f)                         i <= j
   R_i(k)    = sum_b conj(t_ib) U_kb + conj(dt_ib) (V_kb - c_b U_kb)
             + sum_f w_k(f) conj(t_i(f)) h_k(f)

``t_ib = t_i(c_b / 512)`` is the target at the band centre and ``dt_ib`` its
slope per bin there, so a band's sums stand for the target to second order in
the band width.

``T`` gets the ridge of ``2^-RIDGE`` on its diagonal and the solve gives
``theta(k) = T^-1 R``, the mode's open-loop mismatch in the targets. The
projection onto the basis is a constant table per build,

.. code-block:: text

   Pi = G^-1 H,   G_pq = sum_x conj(phi_p(x)) phi_q(x),   H_pi = sum_x conj(phi_p(x)) t_i(x)

over every second bin with ``0.02 <= |x| <= 0.40``, both signs. The mode's
coefficient error handed to the loop is ``Pi theta(k) - a_k``. With the
correction off this is the basis's least-squares fit to the targets' fit,
and at the loop's fixed point it is zero.

Unlike a fit of the basis itself, the targets carry the tie between the real
and imaginary parts of a front end exactly, so a fit on the bins where a mode
is visible does not see the basis's own approximation error there. The
second-order term (the active correction acting on the other modes' images)
is left out. Adding it, from the active set or from the first pass of the
fit, made the fixed point worse at a 1.5 fs pole (Results).

``t_i`` at the bins is a generated table of ``257 (P + 1)`` complex entries
per build, beside that of ``phi_p`` (the rest follow from ``t_i(-x) =
conj(t_i(x))``), and the band values ``t_ib`` and ``dt_ib`` one of
``32 (P + 1)`` pairs. ``Pi`` is ``(P + 1)^2`` complex constants. ``|t_1|``
reaches pi at fs/2 and every shape target stays below 0.53, so ``t_1`` is
scaled by ``2^-2`` and the others by 1 in the tables, and every ``T_ij`` and
``R_i`` is bounded like the engine's ``S0`` and ``U``.

Choice of the sums
~~~~~~~~~~~~~~~~~~

The exact sums in the pass, the per-bin epoch sums and the band sums keep the
same fixed point when the band sums follow the fitted functions closely
enough. The study compared them from cold with the first form of the fit
(Results, sums compared). Thirty-two bands with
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
``T_PAUSE = 12,288`` word slots while ``T`` and ``R`` are formed and the
weights are re-formed, and the solve runs. Its set is committed at a word
boundary no later than ``T_COMMIT = 8,192`` slots after the epoch end, so
the first capture after the pause is corrected by the new set. With the first
form of the fit the study also ran 32,768 slots for both, which lost up to
5 dB at one pole. At every commit that changes a coefficient, and at every
apply, the band sums and ``N_U`` restart, and the
blocks in flight are dropped at completion under the swap-epoch rule. ``P``
and the weights are kept. A held epoch (qualifier) commits nothing and does
not restart the sums, but its sums are cleared at the epoch end like every
epoch's.

Loop
----

``tic_eq_solve`` solves each mode's ridged system ``T theta = R``, forms the
mode's coefficient error ``Pi theta - a_k``, takes the channel errors by the
inverse mode DFT without mode 0 and updates every enabled order:

.. code-block:: text

   c_mp += 2^-k_p e_mp,  then leakage c -= 2^-KL c, the clamp of order p,
   and the mean over channels removed

with the clamps of :doc:`eq_datapath` (``2^16``, ``2^15`` and ``2^17 - 1``
coefficient LSBs of ``2^-20`` for order 0, order 1 and the shapes). The
factorisation, the inverse DFT and the update are those of :doc:`eq_solve`,
with ``T`` and ``R`` in place of ``S`` and ``U``. The forward mode DFT of the
active set and the product by ``Pi`` are added to its run.

Qualifier
---------

``tic_eq_qual`` drops silent and overranged blocks (rules above) and judges
every epoch before its solve. An epoch in which a block was dropped for an
overrange flag is held. Between bursts the blocks are clean, but a loop that
keeps stepping on them drifts along the directions that the sums observe
poorly, which moved coefficients by 4 to 26% of their range during a burst
input (Results). The line test looks for the ``N_LINE`` strongest local
maxima of ``P`` over the unmasked bins 1 to 255 (a bin not below its left
neighbour and above its right one), takes the power of the unmasked bins
within 3 bins of each (each bin once), and holds the epoch when that power is
more than ``LINE_TH`` of the unmasked power. The four-term Blackman-Harris
main lobe spans 4 bins each side, so a tone leaves almost all of its power
within 3 bins. A held epoch commits nothing, so no coefficient moves, and
counts a hold reason. It does not restart the sums, but they are cleared at
its end like those of every epoch.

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

Cost
----

The pass of every block is the engine's, with the band sums above and no
multiplier added, so a block every 1,024 word clocks needs no more than in
the first form of the estimator. The fit after the epoch replaces ``S`` by
``T`` of the same size and adds the active set's part of ``R``, which takes
``P + 1`` complex products per bin for ``h_k(f)``, one real scaling and
``P + 1`` complex products by the targets. The real products after an epoch
end, with the unmasked bins per mode (492, 472 and 432 at ``NUM_CH`` 4, 8 and
16):

.. list-table::
   :header-rows: 1

   * - Work after the epoch
     - (4, 10, 2, 7)
     - (8, 16, 3, 15)
     - (16, 16, 3, 23)
   * - ``T`` (as ``S`` of the basis fit), ``(P + 1)(P + 2)`` per bin
     - 19,680
     - 56,640
     - 103,680
   * - active set in ``R``, ``8 (P + 1) + 2`` per bin
     - 33,456
     - 79,296
     - 145,152
   * - band part of ``R`` (as ``U``), forward DFT of the set, ``Pi``
     - 2,240
     - 5,840
     - 12,320
   * - total, basis fit of the first form in brackets
     - 55,376 (21,728)
     - 141,776 (61,760)
     - 261,152 (113,920)
   * - real products per cycle within ``T_COMMIT``
     - 6.8
     - 17.3
     - 31.9

The arrays are unchanged (the band sums, 110,592 bits at ``NUM_CH`` 16).
The added constants are the target table (``257 (P + 1)`` complex entries),
its band values (``32 (P + 1)`` pairs) and ``Pi`` (``(P + 1)^2`` complex
entries). The overrange hold is one flag per epoch.

Results
-------

Every figure here is from the double-precision study of ``make eq-study``
and none from RTL. The study runs the estimator and loop above on the block's
timeline: a capture every 1,024 word clocks, the 16-bit output rounded to 13
bits, the four-term Blackman-Harris window, weights from the previous epoch's
power, the masks, the first epoch that forms the weights only, the pause, the
commit delay, the swap-epoch rule, the drops and the holds. The basis is the
generated table ``tic_eq_basis_coef.h``.

The converter model gives every sub-ADC a first-order front end with its own
pole ``f_p (1 + eps_m)``, applied exactly to every analytic tone, with gain
drawn from ±3%, skew from ±0.5% of a sample period and ``eps_m`` from ±2%
(zero in the rows without spread), no offset, quantisation at ``IN_W`` bits
and 0.5 LSB rms of thermal noise. The input is band-limited noise of 128
tones at an rms of 0.2 of full scale, the level of the engine's study and of
its noise-band test (``converge_noise_bands``). In the engine's tests and in
this study -1 dBFS is the amplitude of the probe tones, not of the noise.
Behind the engine, the converter has the engine's width and differentiator
(12 bits and 15 taps at ``NUM_CH`` 8, 14 bits and 23 taps at 16) and the
engine applies fixed gain and skew fitted by least squares to its own output
over the band, with orders 0 and 1 of the equalizer on. A figure is the worst
image over 9 probes of -1 dBFS spread evenly over the input's band and over
every mode, computed from the exact per-channel response of the converter,
the engine and the equalizer with the active coefficients, at ``2^25``
aggregate samples from cold (``2^24`` for the rows without spread), worst
over seeds 1 to 3. The fixed point is the set at which the expected sums give
no update, found from the final set by iterating the solve on the exact
expected sums of the last epoch's power and weights (``STUDY_FP=1``).

The convergence targets are missed at every build:

.. list-table:: Worst image (dBFS) at the poles 0.8, 1.0 and 1.5 fs, ``STUDY_FP=1 make eq-study SET=final``, column ``second``
   :header-rows: 1

   * - Input
     - (8, 16, 3, 15)
     - (4, 10, 2, 7)
     - (16, 16, 3, 23)
     - Target
   * - noise 0.02 to 0.40 fs
     - -59.4, -62.9, -65.3
     - -54.2, -56.7, -54.3
     - -57.3, -67.0, -65.5
     - -80
   * - noise 0.02 to 0.20 fs
     - -77.1, -72.3, -71.3
     - -61.7, -62.6, -62.0
     - -70.1, -73.6, -78.5
     - -80
   * - noise 0.20 to 0.40 fs
     - -71.1, -70.9, -72.7
     - -57.4, -63.3, -59.5
     - -72.5, -70.9, -71.2
     - -80
   * - noise 0.10 to 0.30 fs
     - -74.1, -75.7, -72.5
     - -66.2, -64.5, -67.2
     - -69.3, -70.3, -69.8
     - -80
   * - no spread, 0.02 to 0.40 fs, ``2^24``
     - -60.8, -65.9, -62.3
     - -52.3, -52.7, -52.9
     - -58.3, -62.4, -60.8
     - -72
   * - behind the engine, 0.02 to 0.40 fs
     - -59.3, -60.6, -62.5
     - not applicable (``IN_W`` 10)
     - -63.7, -64.5, -60.3
     - -80

Each wide-band run uses 1,637 blocks of the 2,047 captured and makes 27 or 28
updates. Alone on the converter at (8, 16, 3, 15) and (16, 16, 3, 23) the
loop ends within 3.0 dB of its fixed point, so more samples, smaller steps
or longer epochs cannot help there. At (4, 10, 2, 7) it ends up to 9.6 dB
above its fixed point, most likely from the 10-bit quantisation noise in the
sums.
Behind the engine the fixed point lies up to 13.1 dB below the loop (-61.6 to
-75.6 dBFS), so there the loop is also short of samples.

The first form of this estimator fitted the basis responses themselves to
the sums (``S a = U``, column ``chosen`` of the same run). Against it, the
second form gains up to 31.8 dB on the low band at (16, 16, 3, 23) and 2.2 to
16.1 dB on its wide band, and 3.1 to 5.8 dB without spread at the default
build. It loses 1.2 to 2.5 dB on the wide band and up to 5.3 dB on the high
and mid bands at the default build, and up to 3.9 dB on the high band at
(16, 16, 3, 23).

Hold
~~~~

The hold runs converge for ``2^25`` samples on the wide band at a pole of
1.0 fs, then see ``2^24`` samples of the hold input, then ``2^25`` of noise
again (seeds 1 to 3, ``make eq-study SET=final
GROUPS=hold-tone,hold-tones,hold-silence,hold-overrange``):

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
     - 0.00 (4.02)
     - 0.00 (26.34)
     - 0.00 (7.38)

The figures in brackets are those without the overrange hold (column
``chosen``). Every burst lies over a capture, so one capture in four is
overranged. Dropping the captures next to an overranged one as well
(``SET=hold``, column ``guard1``) still left moves of 9.56 to 16.83%, because
the moves come from the clean blocks between the bursts. The tone runs are
held by the line test and silence by dropping every block. After the noise
returns the images are -62.9 to -63.3 dBFS at the default build, -49.4 to
-54.2 at (4, 10, 2, 7) and -62.3 to -65.7 at (16, 16, 3, 23), so the target
is not met again, because it is not met from cold. One block in each
wide-band run clips on a noise peak, so the hold also holds one epoch of a
normal run.

Qualifier figures, over every noise run of the grid and the tone runs:

.. list-table::
   :header-rows: 1

   * - Input
     - Share of the unmasked power in the 4 lines
   * - noise 0.02 to 0.40 fs
     - 0.098 to 0.202
   * - noise over the half and mid bands
     - 0.194 to 0.421
   * - one or two tones
     - 1.000

LINE_TH 0.85 leaves the noise at least 6 dB more power outside the lines than
the threshold allows (0.58 against 0.15 of the total) and the tones more than
20 dB less. POW_MIN 64 is the engine's value. The band-limited noise at 0.2 FS
rms gives a mean ``s^2`` above 10^5 at ``IN_W`` 10, so no noise block was
dropped as silent, and every block of the silence input was.

Estimator forms compared
~~~~~~~~~~~~~~~~~~~~~~~~

Six forms were run from cold on the same cases (``STUDY_FP=1 make eq-study
SET=fit GROUPS=wide,nospread``, seeds 1 to 3, with the first form as
``chosen``):

.. list-table::
   :header-rows: 1

   * - Form
     - Study name
     - What is fitted
   * - basis fit (first form)
     - ``chosen``
     - the ``P + 1`` basis responses, on the band sums
   * - both-line least squares
     - ``wls``
     - the basis, with the model ``A(f) P(f) + A(-g) P(g)`` of both lines of
       a pair and the weight ``r(f) r(g)``, on per-bin epoch sums
   * - band fit
     - ``bandls``
     - the open-loop response per band of 16 bins, then the basis by least
       squares over the bands with at least ``2^-6`` of the largest band weight
   * - exact shapes (second form)
     - ``shapes``
     - the exact targets, projected onto the basis over the band
   * - one pole at the nominal pole
     - ``pole_own``
     - gain, delay and ``j x / (f_p + j x)`` at the case's own pole, projected
   * - one pole, tracked
     - ``pole_trk``
     - as ``pole_own`` with a fourth target, the derivative in the pole, that
       moves a pole register by a quarter of its estimate per update from
       1.1 fs

.. list-table:: Worst image (dBFS) from cold at ``2^25`` samples, poles 0.8, 1.0 and 1.5 fs, wide band
   :header-rows: 1

   * - Form
     - (8, 16, 3, 15)
     - (4, 10, 2, 7)
     - (16, 16, 3, 23)
   * - ``chosen``
     - -61.9, -65.4, -66.5
     - -51.6, -49.7, -54.4
     - -55.1, -50.9, -53.5
   * - ``wls``
     - -62.3, -65.2, -66.7
     - -52.1, -49.7, -54.9
     - -54.9, -57.6, -50.9
   * - ``bandls``
     - -60.2, -64.4, -54.1
     - -48.5, -47.9, -56.1
     - -57.3, -67.4, -61.4
   * - ``shapes``
     - -59.4, -63.0, -65.3
     - -54.2, -56.7, -54.3
     - -57.5, -67.0, -65.5
   * - ``pole_own``
     - -59.6, -63.2, -66.5
     - -54.4, -57.7, -58.4
     - -58.6, -67.5, -68.4
   * - ``pole_trk``
     - -36.9, -60.4, -66.3
     - -55.8, -56.9, -56.6
     - -58.2, -65.2, -66.4

.. list-table:: Noiseless fixed point (dBFS) of the same runs
   :header-rows: 1

   * - Form
     - (8, 16, 3, 15)
     - (4, 10, 2, 7)
     - (16, 16, 3, 23)
   * - ``chosen``
     - -65.5, -69.4, -69.1
     - -53.9, -56.3, -56.2
     - -56.6, -56.0, -56.5
   * - ``wls``
     - -63.7, -69.1, -73.7
     - -53.9, -56.2, -56.2
     - -56.8, -57.8, -53.2
   * - ``bandls``
     - -60.5, -63.4, -64.9
     - -55.8, -57.8, -57.5
     - -56.8, -65.6, -63.7
   * - ``shapes``
     - -59.3, -63.7, -65.2
     - -59.2, -59.5, -61.0
     - -57.2, -65.5, -63.3
   * - ``pole_own``
     - -59.4, -63.2, -65.7
     - -58.8, -60.4, -60.9
     - -58.3, -66.5, -67.5
   * - ``pole_trk``
     - -34.6, -60.3, -65.9
     - -58.8, -59.9, -60.9
     - -58.5, -66.5, -65.7

.. list-table:: Worst image (dBFS) from cold at ``2^24`` samples without pole spread
   :header-rows: 1

   * - Form
     - (8, 16, 3, 15)
     - (4, 10, 2, 7)
     - (16, 16, 3, 23)
   * - ``chosen``
     - -57.3, -60.1, -59.2
     - -51.4, -53.4, -50.6
     - -50.5, -55.8, -49.9
   * - ``wls``
     - -57.6, -60.0, -59.9
     - -54.0, -54.6, -51.2
     - -52.1, -56.2, -49.1
   * - ``bandls``
     - -62.0, -65.8, -53.4
     - -55.6, -54.9, -46.2
     - -58.2, -64.7, -60.9
   * - ``shapes``
     - -60.8, -65.9, -62.3
     - -52.3, -52.7, -52.9
     - -58.4, -62.4, -60.8
   * - ``pole_own``
     - -62.2, -66.2, -67.0
     - -52.0, -53.9, -58.6
     - -59.6, -64.1, -62.3
   * - ``pole_trk``
     - -62.3, -65.8, -67.0
     - -56.7, -54.9, -55.7
     - -61.0, -66.6, -61.7

The weights of the both-line fit give a bin whose image lies under signal
about ``2^-16`` of the information of a bin whose image lies in empty
spectrum, so it lands within 1 dB of the first form except at one pole. A
one-pole model needs the nominal pole as a setting and gains at most 4 dB on
the exact shapes. Tracking the pole ran away to 0.55 fs from a 0.8 fs pole at
the default build. The exact shapes were kept because they need no setting
and give the best worst case over the builds without one. Solving in an
orthonormalised basis changes the pivots and not the fixed point, because the
fixed point is where ``U`` vanishes, which does not depend on the matrix
solved. A heavier ridge, which keeps each step near the smallest change,
helps only the smallest build (``STUDY_FP=1 make eq-study SET=ridge
GROUPS=wide``, second form, worst over poles and seeds 1 to 3):

.. list-table:: Worst image (dBFS) on the wide band against RIDGE
   :header-rows: 1

   * - RIDGE
     - (8, 16, 3, 15)
     - (4, 10, 2, 7)
     - (16, 16, 3, 23)
   * - 10 (reset value)
     - -59.4
     - -54.2
     - -57.3
   * - 8
     - -54.5
     - -56.5
     - -55.8
   * - 6
     - -54.3
     - -57.2
     - -55.8
   * - 4
     - -39.4
     - -45.2
     - -41.6

 The second-order term of the formation (the active set acting on the
other modes' images), tested with ``STUDY_FP=1 make eq-study SET=cross
SEEDS=1 BUILDS=8-16-3-15 GROUPS=wide`` on the one-pole form, left the fixed
point at 0.8 and 1.0 fs within 1 dB and worsened it at 1.5 fs from -75.4 to
-63.6 dBFS.

Why the targets are missed
~~~~~~~~~~~~~~~~~~~~~~~~~~

The estimator sees a mode's image only at bins whose image falls where the
spectrum is empty. For the wide band that is, per mode, at most 124 of the
512 bins (both signs of frequency), and for mode ``M/2`` only 0.02 to 0.10 fs
each side. Elsewhere the image lies
under the signal and its information is about ``2^-16`` of that, so the
response over the rest of the band is an extrapolation of a fit on the
strip. Any part of the measured response that the fitted functions cannot
follow on the strip is magnified by it.

Two runs separate this from the basis. Fitting over the whole band instead,
with flat weights and the direct term alone (``STUDY_FP=1 STUDY_FP_ORACLE=1
make eq-study SET=fit SEEDS=1 GROUPS=wide``), gives fixed points of -86.2 to
-88.4 dBFS for the first form and -83.0 to -89.7 for the exact shapes at the
default build, and -85.6 to -92.8 for the two at (16, 16, 3, 23). The best fit of the
basis over the band, by Gauss-Newton on the exact responses with zero mean per
order (``STUDY_TRACE=1 make eq-study SET=gen GROUPS=wide,nospread``), is at
worst -84.8 dBFS at (8, 16, 3, 15) and -90.4 at (16, 16, 3, 23). At those two
builds the basis can meet -80 dBFS, while the second form misses it on the
wide band by 20.6 dB at the default build and 22.7 dB at (16, 16, 3, 23). No
form tried recovers more than 8 dB of that on the wide band at any build.

At (4, 10, 2, 7) the basis itself cannot. Its best fit is -59.5 to -76.4 dBFS
on the wide band and -60.5 at worst without spread, because 7 taps cannot
follow the shapes and the delay up to 0.40 fs. The best fit at ``NUM_CH`` 4,
worst over seeds 1 to 3, poles and both inputs, against the filter length
(``BUILDS=4-10-2-7,4-10-2-11,4-10-2-15,4-10-3-7,4-10-3-15``):

.. list-table::
   :header-rows: 1

   * - ``EQ_SHAPES``, ``BASIS_TAPS``
     - Best fit (dBFS)
   * - 2, 7
     - -59.5
   * - 2, 11
     - -73.0
   * - 2, 15
     - -82.3
   * - 3, 7
     - -58.7
   * - 3, 15
     - -82.1

So a build with fewer than 15 taps cannot meet -80 dBFS with any estimator,
which is a change of the smallest CI build and of the range of
``BASIS_TAPS``. At 15 taps and more, meeting the targets needs an
observation of the images under the signal that this estimator does not
have, and the equalizer's plan has no such observation.

Condition and pivots
~~~~~~~~~~~~~~~~~~~~

The largest condition number of the solved system over every mode and solve
of the grid, as formed and after scaling to a unit diagonal, and the
smallest LDL^T pivot over its diagonal entry with RIDGE 10 (``make eq-study
SET=final GROUPS=wide,low,high,mid,nospread,engine``):

.. list-table::
   :header-rows: 1

   * - Build
     - ``cond(T)``
     - unit diagonal
     - smallest pivot ratio
     - ``cond(S)`` of the first form
   * - (8, 16, 3, 15)
     - 2.9 x 10^12
     - 8.9 x 10^10
     - 1.30 x 10^-3
     - 2.5 x 10^8
   * - (4, 10, 2, 7)
     - 2.0 x 10^8
     - 4.2 x 10^6
     - 1.47 x 10^-3
     - 7.9 x 10^5
   * - (16, 16, 3, 23)
     - 2.9 x 10^12
     - 1.1 x 10^11
     - 1.30 x 10^-3
     - 1.1 x 10^9

The exact shapes are closer to collinear over the visible bins than the
basis filters. Unridged, the unit-diagonal system would need 37 bits for its
smallest pivot. With RIDGE 10 every pivot is at least ``2^-10`` of its
diagonal entry, so the 30-bit normalised pivots of :doc:`eq_solve` keep at
least 20 significant bits at every build.

Coefficient quantisation
~~~~~~~~~~~~~~~~~~~~~~~~

Rounding every coefficient to ``2^-20`` changes a channel's response by at
most ``2^-21 sum_p max |B_p|``, which is 4.7 at (16, 16, 3, 23), so no
quantisation spur of a -1 dBFS tone can exceed -114 dBFS at any build. The
study measures the spur of the rounding of the final loop state alone (the
``quant`` column of the case rows of ``make eq-study SET=final``), and it is
below -120 dBFS in every case.

Sums compared
~~~~~~~~~~~~~

Images (dBFS) of the first form of the fit at ``2^25`` samples from cold,
worst and mean over the four bands and three poles, seed 1, ``make eq-study
SET=sums SEEDS=1 GROUPS=wide,low,high,mid``:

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
