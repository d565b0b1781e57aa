Equalizer datapath
==================

The equalizer's correction path is a 10-stage pipeline of three units.
``tic_eq_in`` registers the input word and scales it to the 16-bit output
range. ``tic_eq_basis`` runs ``P = EQ_SHAPES + 1`` fixed FIR filters over the
interleaved stream, the differentiator ``b_1`` and the pole-offset shapes
``b_2 .. b_P``. ``tic_eq_apply`` multiplies ``x`` and the basis outputs by the
coefficients of each sample's channel, subtracts the sum from ``x``, rounds and
saturates. All 16 lanes are processed in every clock cycle, and the latency is
``EQ_LATENCY = 10`` word clocks for every mode and parameter set.

.. code-block:: text

              +------------+  x      +--------------+  x, b_1..b_P  +--------------+  y
   i_data --->| tic_eq_in  |-------->| tic_eq_basis |-------------->| tic_eq_apply |---> o_data
   i_valid    +------------+         +--------------+               +--------------+
                 stage 1                stages 2-5                   ^  stages 6-10
                                                                     i_coef, i_set

Arithmetic
----------

All arithmetic is two's complement and every intermediate value is exact.
``floor`` is the arithmetic right shift, so a rounding step adds half an LSB and
then shifts (round half up). Lane ``l`` of the word presented in cycle ``t`` is
sample ``n = 16t + l`` of the stream and belongs to channel
``m = l mod NUM_CH``.

Input
~~~~~

.. code-block:: text

   x[n] = i_data * 2^(16 - IN_W)      if i_valid and i_rst_n are high
   x[n] = 0                           otherwise

The stream ``x`` is defined for every cycle. A word with ``i_valid`` low, and a
word presented while ``i_rst_n`` is low, occupies its slot as 16 zero samples,
as in the calibration engine, so the basis filters of the valid words on either
side see zeros there.

Basis filters
~~~~~~~~~~~~~

With ``K = (BASIS_TAPS - 1) / 2`` and the neighbour terms

.. code-block:: text

   s_k[n] = x[n+k] + x[n-k]          k = 1 .. K, 17 bits
   d_k[n] = x[n+k] - x[n-k]          k = 1 .. K, 17 bits

filter ``p`` (``1 <= p <= P``) forms

.. code-block:: text

   A_p[n] = e_p,0 * x[n] + sum_{k=1..K} ( e_p,k * s_k[n] + o_p,k * d_k[n] )
   b_p[n] = floor( (A_p[n] + 2^10) / 2^11 )

``e_p,k`` (the even part) and ``o_p,k`` (the odd part) are integers in units of
``2^-14`` from ``tic_eq_basis_pkg``. Equivalently
``A_p[n] = sum_{k=-K..K} h_p[k] x[n+k]`` with ``h_p[0] = e_p,0`` and
``h_p[±k] = e_p,k ± o_p,k``. ``A_p`` has 14 fraction bits below the output LSB
and ``b_p`` has ``B_FRAC = 3``, in ``B_W = 22`` bits. Neighbours ``x[n±k]`` that
fall outside the word are taken from the previous and the next word slot, so
the basis outputs of a word depend on the word presented one cycle later (one
word of lookahead).

Because ``|x| <= 2^15``,

.. code-block:: text

   |b_p[n]| <= floor( (2^15 * sum_{k=-K..K} |h_p[k]| + 2^10) / 2^11 )

The largest bound of all filters and lengths is 1,099,008 (the differentiator
at 23 taps), below ``2^21``, so ``b_p`` never saturates. The generator stops
with an error if a table would break this.

Correction
~~~~~~~~~~

With ``c_p = c_m,p`` the 18-bit signed coefficients of order ``p`` of channel
``m`` (``COEF_FRAC = 20`` fraction bits) taken from ``i_coef`` as described
under `Coefficient set`_,

.. code-block:: text

   T[n] = x[n] * 2^23 - c_0 * x[n] * 2^3 - sum_{p=1..P} c_p * b_p[n] + 2^22
   q[n] = floor( T[n] / 2^23 )
   y[n] = min( max(q[n], -32768), 32767 )

which is ``y = sat16(round(x - sum_{p=0..P} c_p b_p))`` with ``b_0 = x``, the
sum formed exactly in units of ``2^-23`` and rounded half up once. ``|T|`` stays
below ``2^41``. A lane saturates when ``q`` is outside the 16-bit range.

A word with the bypass flag is corrected with every coefficient zero, so
``T = x * 2^23 + 2^22`` and ``y[n] = x[n]`` exactly, with no saturation.

With fixed coefficients and no saturation, ``y`` differs from the same
expression evaluated in double precision with the same integer taps by at most
the final rounding (1/2 LSB) plus ``2^-24 * sum_{p>=1} |c_p|`` from the rounding
of ``b_p`` (``c_p`` as integers), which is below 0.04 LSB for every coefficient
within ``COEF_W``.

Coefficient set
~~~~~~~~~~~~~~~

``i_coef`` and ``i_set`` are read in one cycle only, when the word is on the
inputs of ``tic_eq_apply`` (block stage 6, five cycles after the word was on
``i_data``). The word presented on ``i_data`` in cycle ``t`` is therefore
corrected with the bank on ``i_coef`` in cycle ``t + 5``, and ``o_set`` carries
the ``i_set`` of that same cycle to the output. A bank that changes between two
cycles corrects every word with exactly one set, and the first word of the new
set is the word that was on ``i_data`` five cycles before the change. Orders
above ``P`` of ``i_coef`` are ignored.

Basis table
-----------

``scripts/gen_eq_basis.py`` is the definition of the taps. It writes the
package ``tic_eq_basis_pkg`` (``rtl/tic_eq_basis_pkg.sv``) and the C++ header
``dv/eq/model/tic_eq_basis_coef.h``, which hold the same integers for every
legal length and shape count. Both give ``tic_eq_basis_even(taps, eq_shapes, p,
k)`` and ``tic_eq_basis_odd(taps, eq_shapes, p, k)`` for ``k = 0 .. K``, which
return zero outside that range, for ``p`` outside ``1 .. eq_shapes + 1`` and for
an illegal length. The header also gives ``tic_eq_basis_tap(taps, eq_shapes, p,
k)``, the tap ``h_p[k]`` for ``k = -K .. K``. ``make coef`` runs the script and
prints the error table below, and ``--check`` compares the files in the tree
with the ones it would write and exits non-zero if either differs. The script
needs Python 3 and NumPy only, and it imports the design functions of
``scripts/gen_diff_coef.py``.

.. list-table::
   :header-rows: 1

   * - Filter
     - Target ``D(f)``
     - Basis filter ``p``, ``EQ_SHAPES`` = 3
     - Basis filter ``p``, ``EQ_SHAPES`` = 2
   * - differentiator
     - ``j 2π f``
     - 1
     - 1
   * - shape at 0.8 fs
     - ``u / (1 + u)``, ``u = j f / 0.8``
     - 2
     - 2
   * - shape at 1.1 fs
     - ``u / (1 + u)``, ``u = j f / 1.1``
     - 3
     - not used
   * - shape at 1.5 fs
     - ``u / (1 + u)``, ``u = j f / 1.5``
     - 4
     - 3

The response of a filter is ``H(f) = sum_k h[k] e^{j 2π f k}``, ``f`` in units
of fs, so the even part sets its real part and the odd part its imaginary part.

The differentiator is the quantised minimax design of the calibration engine
for the same length (:doc:`differentiator`), with ``o_1,k = h_k`` of
``tic_diff_coef_pkg`` and all ``e_1,k`` zero.

Each shape is designed for the least peak complex error ``|H(f) - D(f)|`` over
0.02 to 0.40 fs by Lawson's iteratively reweighted least squares on 1,000
equally spaced frequencies (400 iterations, the best iterate kept). The even
and odd parts are then rounded to 14 fraction bits, and single coefficients or
pairs are moved by one LSB for as long as the peak error on 4,000 frequencies
falls.

Errors
~~~~~~

The table gives the largest error of the quantised taps over 0.02 to 0.40 fs on
4,000 frequencies, as printed by the generator. The differentiator's error is
given both relative (``|H / D - 1|``, as in :doc:`differentiator`) and
absolute. The shapes' errors are absolute, ``|H - D|``. A shape's relative
error is largest at the bottom of the band, where ``|D|`` is small (5.5% for the
0.8 fs shape at 15 taps). The last column is the largest ``|b_p|`` bound of the
length, in units of ``2^-3``.

.. list-table::
   :header-rows: 1

   * - Taps
     - Differentiator relative
     - Differentiator absolute
     - Shape 0.8 fs
     - Shape 1.1 fs
     - Shape 1.5 fs
     - ``|b|`` bound
   * - 7
     - 12.906%
     - 3.24e-1
     - 3.15e-2
     - 2.64e-2
     - 2.09e-2
     - 792,064
   * - 9
     - 6.065%
     - 1.52e-1
     - 1.49e-2
     - 1.25e-2
     - 9.92e-3
     - 855,680
   * - 11
     - 2.910%
     - 7.30e-2
     - 7.24e-3
     - 6.07e-3
     - 4.82e-3
     - 906,816
   * - 13
     - 1.418%
     - 3.56e-2
     - 3.56e-3
     - 2.99e-3
     - 2.39e-3
     - 949,888
   * - 15
     - 0.701%
     - 1.75e-2
     - 1.81e-3
     - 1.51e-3
     - 1.23e-3
     - 987,072
   * - 17
     - 0.350%
     - 8.61e-3
     - 9.31e-4
     - 7.99e-4
     - 6.21e-4
     - 1,019,776
   * - 19
     - 0.181%
     - 4.29e-3
     - 5.17e-4
     - 4.66e-4
     - 3.72e-4
     - 1,049,056
   * - 21
     - 0.098%
     - 2.13e-3
     - 3.10e-4
     - 2.59e-4
     - 2.52e-4
     - 1,075,296
   * - 23
     - 0.053%
     - 1.25e-3
     - 2.13e-4
     - 1.92e-4
     - 1.85e-4
     - 1,099,008

Up to 15 taps the rounding of the shapes to 14 fraction bits adds less than 7%
to the error of the real-valued design. From 19 taps on it adds 20% or more,
and at 23 taps the quantised error is about twice the design error (1.10e-4 for
the 0.8 fs shape). The estimator is expected to work with the responses of the
quantised taps, which the header gives exactly, so this error limits only how
closely a shape follows the ideal pole offset.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Unit
     - Register
     - Work
   * - 1
     - ``tic_eq_in``
     - ``x_r``, flags
     - shift left by ``16 - IN_W``, zero for an invalid word, overrange masked by
       valid, overrange per channel
   * - 2
     - ``tic_eq_basis``
     - ``word_r``, ``tail_r``
     - word ``w`` is held while word ``w + 1`` is on ``i_x``, and the last ``K``
       samples of word ``w - 1`` are kept
   * - 3
     - ``tic_eq_basis``
     - ``centre_r``, ``sum_r``, ``diff_r``
     - ``K`` sums ``s_k`` and ``K`` differences ``d_k`` per lane, shared by all
       filters
   * - 4
     - ``tic_eq_basis``
     - ``row_r``
     - per lane and filter, every canonical-signed-digit term reduced to two
       rows by 3:2 compressors
   * - 5
     - ``tic_eq_basis``
     - ``b_r``
     - one carry-propagate add per filter, ``b_p`` taken from the upper bits
   * - 6
     - ``tic_eq_apply``
     - ``part_lo_r``, ``part_hi_r``, ``set_r``
     - coefficients and set read (zero coefficients for a bypass word), each
       coefficient times the low and the high 11 bits of its operand
   * - 7
     - ``tic_eq_apply``
     - ``prod_r``
     - partial products combined into 40-bit products
   * - 8
     - ``tic_eq_apply``
     - ``q_r``
     - ``T`` from the centre term and ``P + 1`` products, shifted right by 23
   * - 9
     - ``tic_eq_apply``
     - ``y_r``, ``sat_r``
     - clamp to 16 bits, lane saturation flag
   * - 10
     - ``tic_eq_apply``
     - ``out_r``, ``sat_ch_r``
     - output register, per-channel saturation flag

Stage 3 takes its right neighbours of the last lanes directly from ``i_x``,
which is the next word. In stage 6 the operand of order 0 is ``x * 2^3``, so
every order is an 18 by 22 bit product split into an 18 by 11 unsigned and an
18 by 11 signed part. Stage 8 adds at most six operands of 43 bits.

The trees are built at elaboration from the table. Each ``e_p,k`` and ``o_p,k``
is written in non-adjacent form, and every nonzero digit becomes one row, the
17-bit operand (``x`` sign-extended, ``s_k`` or ``d_k``) shifted by the digit's
position and inverted for a negative digit, with its sign bit inverted so that
the row is unsigned. The biases, the ones that complete the negations and the
rounding half ``2^10`` are one constant row. The sum is exact modulo
``2^SUM_W``, and ``SUM_W`` holds every reachable value of ``A_p``.

.. list-table::
   :header-rows: 1

   * - Build (``EQ_SHAPES``, ``BASIS_TAPS``)
     - Rows per lane for ``b_1 .. b_P`` (terms and constant)
     - 3:2 levels
   * - (3, 15)
     - 30, 53, 46, 41
     - 8, 9, 9, 8
   * - (2, 7)
     - 18, 28, 27
     - 6, 7, 7
   * - (3, 23)
     - 46, 62, 62, 59
     - 9, 9, 9, 9

``SUM_W`` is 30 to 33 bits, so stage 4 has at most nine full-adder delays after
the row inverters and stage 5 one add of at most 33 bits.

Ports
-----

``tic_eq_in`` (``NUM_CH``, ``IN_W``):

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``i_valid``
     - in
     - 1
     - word valid
   * - ``i_data``
     - in
     - 16 x ``IN_W``
     - samples, two's complement, lane 0 earliest
   * - ``i_ovr``
     - in
     - 16
     - overrange flag per lane
   * - ``i_bypass``
     - in
     - 1
     - the word is passed unchanged, sampled with the word
   * - ``o_valid``, ``o_ovr``, ``o_bypass``
     - out
     - 1, 16, 1
     - inputs delayed by one cycle, ``o_ovr`` zero for an invalid word
   * - ``o_x``
     - out
     - 16 x 16
     - ``x``, zero for an invalid word
   * - ``o_ovr_ch``
     - out
     - ``NUM_CH``
     - channels with an overrange lane in this valid word

``tic_eq_basis`` (``EQ_SHAPES``, ``BASIS_TAPS``):

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``i_valid``, ``i_x``, ``i_ovr``, ``i_bypass``
     - in
     - 1, 16 x 16, 16, 1
     - from ``tic_eq_in``
   * - ``o_valid``, ``o_x``, ``o_ovr``, ``o_bypass``
     - out
     - 1, 16 x 16, 16, 1
     - inputs delayed by four cycles
   * - ``o_b``
     - out
     - 16 x 4 x 22
     - ``b_p`` in element ``p - 1`` of each lane, zero above ``P``

``tic_eq_apply`` (``NUM_CH``, ``EQ_SHAPES``):

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``i_valid``, ``i_x``, ``i_b``, ``i_ovr``, ``i_bypass``
     - in
     - as above
     - from ``tic_eq_basis``
   * - ``i_coef``
     - in
     - ``NUM_CH`` x 5 x 18
     - active bank, order ``p`` in element ``p``
   * - ``i_set``
     - in
     - 16
     - counter of the active set
   * - ``o_valid``, ``o_ovr``, ``o_bypass``
     - out
     - 1, 16, 1
     - inputs delayed by five cycles
   * - ``o_data``
     - out
     - 16 x 16
     - ``y``
   * - ``o_set``
     - out
     - 16
     - ``i_set`` read with the word's coefficients
   * - ``o_sat_ch``
     - out
     - ``NUM_CH``
     - channels with a saturated lane in this valid word

Flags and reset
---------------

``valid``, ``ovr``, ``bypass``, ``ovr_ch``, the set and ``sat_ch`` are reset to
zero in every stage, so a word that is in the pipeline while ``i_rst_n`` is low
leaves with ``o_valid`` low. The set enters the pipeline in stage 6, so
``o_set`` in cycle ``t + 10`` is the ``i_set`` of cycle ``t + 5`` if ``i_rst_n``
was high at the clock edges ending cycles ``t + 5`` to ``t + 9``, and zero
otherwise, whatever happened to the word itself. The data registers are not reset. The input
register loads zero while ``i_rst_n`` or ``i_valid`` is low, so every basis
output is defined from the second cycle of a reset on. ``o_data`` of an invalid
word is the correction of its zero samples and their neighbours and carries no
meaning. ``o_ovr`` and ``o_sat_ch`` are zero for an invalid word. ``o_bypass`` is
the bypass flag of the word, valid or not.

Assertions
~~~~~~~~~~

Each unit checks at its end, outside synthesis, that ``o_valid``, ``o_ovr``
and ``o_bypass`` equal its inputs delayed by its stage count (a separate delay
line), that the flags are cleared by reset and zero for an invalid word, and:

.. list-table::
   :header-rows: 1

   * - Unit
     - Check
   * - ``tic_eq_in``
     - ``o_x`` is the shifted input of a valid word and zero otherwise
   * - ``tic_eq_basis``
     - every ``|b_p|`` is within its bound from the table, the elements above
       ``P`` are zero, ``o_x`` is the input delayed by four cycles
   * - ``tic_eq_apply``
     - ``o_data`` of a bypass word equals its ``i_x``, and ``o_sat_ch`` is zero
       for it, ``o_set`` is the ``i_set`` of five cycles earlier

Verification
------------

The unit testbench in ``dv/eq/unit/basis`` chains ``tic_eq_in``,
``tic_eq_basis`` and ``tic_eq_apply`` as the top level does, builds them with
Verilator (``--assert``) for (``NUM_CH``, ``IN_W``, ``EQ_SHAPES``,
``BASIS_TAPS``) of (8, 16, 3, 15), (4, 10, 2, 7) and (16, 16, 3, 23) and runs
with ``make -C dv/eq/unit/basis test``. Its reference evaluates the formulas of
this page in C++ with the taps ``h_p[k]`` of ``tic_eq_basis_coef.h``, rather
than the even and odd parts that the RTL uses. In every cycle it compares every
``b_p`` five cycles after its word entered, and ``o_valid``, ``o_data``,
``o_ovr``, ``o_set``, ``o_bypass``, ``o_sat_ch`` and ``o_ovr_ch`` at their own
delays. Every valid lane that does not saturate is also compared with the
double-precision correction with unrounded ``b_p``, and must be within
``1/2 + 2^-24 * sum_{p>=1} |c_p|`` LSB of it.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
   * - random_traffic
     - random samples, overrange flags, bypass runs and banks over the whole
       coefficient range, banks that change in any cycle
   * - accuracy
     - two tones and noise at -1 dBFS with coefficients of the size the loop
       uses (gain and shapes within ±0.03, skew within ±0.01), no saturation
   * - full_scale
     - full-scale samples whose signs follow the taps of one lane and filter,
       which bring every ``|b_p|`` above 95% of its bound
   * - latency
     - isolated valid words, each of which must leave exactly ten cycles later
   * - word_edges
     - impulses on the first and last ``K`` lanes of a word with invalid words
       around them, so each filter reaches into both neighbouring words
   * - bank_switch
     - a new bank and set number in 30% of the cycles
   * - bypass
     - bypass words with a random bank in every cycle, compared also with ``x``
   * - reset_mid_traffic
     - reset pulses of one to five cycles during traffic
   * - table_response
     - the response of the header's taps on 4,000 frequencies against the
       errors of the table above

Each case also has coverage goals of its own, such as the number of set changes
or of saturated lanes, so that it cannot pass without exercising its feature.
The simulation starts from random register contents
(``+verilator+rand+reset+2``) with a fixed seed (``SEED``, default 1).
