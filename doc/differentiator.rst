Differentiator
==============

The skew correction subtracts ``Δt`` times the derivative of the interleaved
stream, and ``tic_diff`` estimates that derivative with an antisymmetric FIR
filter of odd length ``DIFF_TAPS``. With ``K = (DIFF_TAPS - 1) / 2`` and the
integer coefficients ``h_k`` (14 fraction bits), the estimate for sample ``n``
is ``d = sum_{k=1..K} h_k (z[n+k] - z[n-k])``, so the centre tap is zero and the
frequency response is purely imaginary with magnitude

.. code-block:: text

   H(w) = 2 sum_{k=1..K} h_k sin(k w)

where ``w`` is in radians per sample. An ideal differentiator in per-sample
units has ``H(w) = w``. Every odd-length antisymmetric filter has zero gain at
fs/2, so the response can only follow ``w`` over a band that stops short of
Nyquist. The band of the design is 0.02 fs to 0.40 fs, the same band that the
qualifier lets through to the skew loop.

Coefficient design
------------------

Three designs were compared for every legal length, following the comparison of
interpolation methods for values between sample instants in "Research on the
fine-synchronization decision algorithm of a digital correlator and its FPGA
implementation":

.. list-table::
   :header-rows: 1

   * - Design
     - Criterion
   * - maximally flat
     - Lagrange central difference of order ``2K``, exact at ``w = 0``
   * - least squares
     - least mean square of the relative error ``H(w)/w - 1`` over the band
   * - minimax
     - least peak of ``|H(w)/w - 1|`` over the band, by Remez exchange

The errors are evaluated on 4000 equally spaced frequencies across the band.
The minimax design is used. Its coefficients are rounded to 14 fraction bits,
and single coefficients or pairs are then moved by one LSB for as long as the
peak relative error falls.

Ripple is half the peak-to-peak spread of ``H(w)/w`` over the band. A constant
gain error is left out of it because the skew loop absorbs it into ``Δt``. The
ripple of the default length after quantisation must stay below 0.7%, and
``scripts/gen_diff_coef.py`` stops with an error if it does not.

Results
-------

The table below is printed by ``make coef``. Errors are in percent and all
columns after the first four refer to the quantised minimax design. The bound
of ``|d|`` follows from ``|z[n+k] - z[n-k]| <= 2^18 - 1`` and the rounding of
``d``.

.. list-table::
   :header-rows: 1

   * - Taps
     - Maximally flat peak
     - Least squares peak
     - Minimax peak
     - Quantised peak
     - Ripple
     - Error at 0.40 fs
     - sum ``|h_k|``
     - ``|d|`` bound
   * - 7
     - 52.305
     - 23.450
     - 12.902
     - 12.906
     - 12.903
     - -12.90
     - 24752
     - 396030
   * - 9
     - 44.394
     - 12.772
     - 6.060
     - 6.065
     - 6.063
     - -6.06
     - 26740
     - 427838
   * - 11
     - 38.033
     - 6.861
     - 2.906
     - 2.910
     - 2.909
     - -2.91
     - 28338
     - 453406
   * - 13
     - 32.802
     - 3.660
     - 1.415
     - 1.418
     - 1.417
     - -1.42
     - 29684
     - 474942
   * - 15
     - 28.435
     - 1.945
     - 0.696
     - 0.701
     - 0.699
     - -0.70
     - 30846
     - 493534
   * - 17
     - 24.748
     - 1.031
     - 0.346
     - 0.350
     - 0.350
     - -0.34
     - 31868
     - 509886
   * - 19
     - 21.610
     - 0.545
     - 0.173
     - 0.181
     - 0.181
     - -0.17
     - 32783
     - 524526
   * - 21
     - 18.920
     - 0.288
     - 0.087
     - 0.098
     - 0.095
     - -0.08
     - 33603
     - 537646
   * - 23
     - 16.603
     - 0.152
     - 0.044
     - 0.053
     - 0.052
     - -0.05
     - 34344
     - 549502

The maximally flat design has its whole error at the top of the band. At the
default length it is 28% low at 0.40 fs, so it is unsuitable. The least-squares
design has about three times the peak error of the minimax design at every
length.

The default length meets the ripple limit with little margin. Its peak relative
error after quantisation is 0.701%, just above the ripple because the
quantised response is not exactly centred on 1.

At 7 taps even the minimax design is 12.9% low at 0.40 fs, and 9 taps are still
6% low. The skew loop converges on the ``Δt`` that cancels the image at the
frequencies present while it tracked, so it takes up the differentiator's gain
at those frequencies. When the signal later moves to a frequency where the gain
differs, the residual skew is that gain difference times the skew. Short builds
therefore meet the spur target only at the frequency they converged on.

Generated files
---------------

``scripts/gen_diff_coef.py`` writes the package ``tic_diff_coef_pkg``
(``rtl/tic_diff_coef_pkg.sv``) and the C++ header ``dv/model/tic_diff_coef.h``.
Both hold the same table of ``h_k`` for all nine lengths, and both give
``tic_diff_coef(taps, k)``, which returns zero outside ``k = 1..K`` and for an
illegal length. The SystemVerilog function is a constant function, so it can be
used in parameter expressions and generate loops. With ``--check`` the script
writes nothing, compares the files it would write with those in the tree and
exits non-zero if either differs. The script needs Python 3 and NumPy only.

Implementation
--------------

``tic_diff`` holds stages 5 to 12 of the datapath, eight register stages from
``i_z`` to ``o_data`` for every parameter set. All 16 lanes are processed every
clock, one polyphase branch per lane.

.. list-table::
   :header-rows: 1

   * - Stage
     - Register
     - Work
   * - 5
     - ``z_r``, ``tail_r``
     - word ``w`` is held while word ``w + 1`` is on ``i_z``, and the last
       ``K`` samples of word ``w - 1`` are kept
   * - 6
     - ``diff_r``
     - ``K`` pre-subtractions ``z[n+k] - z[n-k]`` per lane, 19 bits
   * - 7
     - ``row_r``
     - all canonical-signed-digit terms of a lane reduced to two rows by 3:2
       compressors
   * - 8
     - ``d_r``
     - one carry-propagate add, ``d`` taken from the upper bits
   * - 9
     - ``prod_r``
     - ``Δt * d``, 13-bit signed skew
   * - 10
     - ``q_r``
     - ``z * 2^16 - Δt * d + 2^17``, shifted right by 18
   * - 11
     - ``y_r``, ``sat_r``
     - clamp to 16 bits, lane saturation flag
   * - 12
     - ``out_r``, ``sat_ch_r``
     - output register, per-channel saturation flag

The tree is built at elaboration from the coefficient table. Each ``h_k`` is
written in non-adjacent form, and every nonzero digit becomes one row, the
pre-subtracted difference shifted by the digit's position and inverted for a
negative digit. Each row has its sign bit inverted, which turns it into an
unsigned number of 19 bits so that no sign extension is needed. The biases of
all rows, the ones that complete the negations and the rounding half
``2^13`` are summed at elaboration into one constant row. The rows are reduced
level by level, three rows to two, until two remain, and the sum is exact
modulo ``2^SUM_W``, which holds every reachable value of the sum. ``d`` is bits
``SUM_W - 1`` down to 14 of the final add.

.. list-table::
   :header-rows: 1

   * - Taps
     - Rows (terms and constant)
     - 3:2 levels
     - ``SUM_W``
     - ``d`` width
   * - 7
     - 18
     - 6
     - 34
     - 20
   * - 15
     - 30
     - 8
     - 34
     - 20
   * - 23
     - 46
     - 9
     - 35
     - 21

Stage 7 has at most nine full-adder delays after the inverters of the row
inputs, and stage 8 has one add of at most 35 bits. The skew multiply in stage 9
is 13 by 21 bits, with a two-way select of the skew in front of it.

Skew copy
---------

``skew_r`` holds one skew per channel. When the word in stage 9 has the
window-start flag, each channel's copy is loaded from ``i_act_skew`` at the end
of that cycle, and the word itself already uses the new value through the
select. Words ahead of it in the stream keep the previous copy. A word with the
bypass flag uses zero. The copy is reset to zero, which is the identity set,
and it loads on a window-start word whether or not the word is valid.

Neighbouring samples are used as they arrive. The last word of a window is
corrected with the old skew, but its derivative includes the first samples of
the next window, which ``tic_ingest`` has already corrected with the new offset
and gain.

Flags and reset
---------------

The tag and the overrange flags are delayed by eight cycles. The whole tag, the
overrange flags, the skew copy and ``o_sat_ch`` are reset. The overrange flags
of an invalid word are cleared on entry, so ``o_ovr`` is zero whenever
``o_tag.valid`` is low. ``o_sat_ch[c]`` is high in the cycle a valid word is on
``o_data`` if any lane of channel ``c`` of that word was clamped by ``satZ``
(``i_zsat``, carried along) or by the 16-bit saturation. The data registers are
not reset, so ``o_data`` of an invalid word has no meaning.

Assertions at the end of the module check the tag depth against a separate
delay line, the clearing of the tag and of ``o_sat_ch`` by reset, that the skew
copy changes only at a window-start word and then takes ``i_act_skew``, and that
``o_sat_ch`` and ``o_ovr`` are zero for an invalid word.

Verification
------------

The unit testbench in ``dv/unit/diff`` builds ``tic_diff`` with Verilator
(``--assert``) for ``(NUM_CH, DIFF_TAPS)`` of (8, 15), (4, 7) and (16, 23) and
runs it with ``make test``. Its reference is a separate C++ evaluation of the
formulas of :doc:`microarchitecture` with the coefficients of
``tic_diff_coef.h``, and it compares ``o_data``, ``o_ovr``, ``o_tag`` and
``o_sat_ch`` in every cycle.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
   * - random_traffic
     - random samples, flags and skews over the whole 13-bit field, windows of
       1 to 24 words, skews that change in any cycle
   * - full_scale
     - full-scale alternating samples with phase reversals, which bring ``|d|``
       within 10% of its bound, and extreme skews
   * - latency
     - isolated valid words, each of which must leave exactly eight cycles later
   * - window_switch
     - the active skew changes as the window-start word enters the block, and
       the last word of each window must keep the old skew
   * - bypass
     - bypass words with random skews, compared also with ``round(z / 4)``
       clamped to 16 bits
   * - sat_flags
     - ``satZ`` flags and final clamps on chosen lanes of every channel
   * - reset_mid_traffic
     - reset pulses of one to five cycles during traffic

Each case also checks coverage goals of its own, such as the number of
clamped lanes, so that it cannot pass without exercising its feature. The
simulation starts from random register contents (``+verilator+rand+reset+2``)
with a fixed seed (``SEED``, default 1).
