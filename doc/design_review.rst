Design review
=============

The plan was reviewed before design work began, and again by a second reading
of the plan and the requirements. Each finding below was shown with a failing
case. The table records the case, its severity, the fix or the reason for none,
and the test or run that covers it. Tests are top-level tests of ``make test``
unless they are marked perf, in which case ``make perf`` runs them.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 14 30 9 27 20

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1 clamp range
     - Gains of +3% on one channel and -3% on the rest need -5.1% relative to
       the channel mean, beyond a ±3% clamp, and leave images near -51 dBFS.
     - serious
     - Clamps of ±6% gain and ±2.5% skew, wider fields, clamp before the mean
       is removed.
     - ``converge_extreme`` (perf, NUM_CH 8 and 16), ``ch16_full_skew``
   * - DR-2 per-word swap
     - An override at a window start applied the new gain to the last word of
       the old window, which had the old offset subtracted.
     - serious
     - Each stage that applies a coefficient keeps its own copy and loads it
       when the window-start word reaches it.
     - ``swap_full_range``, ``frozen_random_sets``, the ``swap`` and
       ``swap_window`` proofs of ``make formal-full``
   * - DR-3 differentiator ripple
     - A loop converged at 0.372 fs and probed at 0.40 fs leaves the skew times
       the ripple of H(w)/w, -70.6 dBFS with a least-squares design.
     - serious
     - Minimax relative-error design, ripple 0.699% at 15 taps, a figure for
       every length, skew clamp widened.
     - ``make coef``, ``converge_noise_bands`` (perf), ``converge_tone_sweep``
       at DIFF_TAPS 7 (perf)
   * - DR-4 broadband self-noise
     - Noise over 0.02 to 0.40 fs leaves skew images of about -64 to -70 dBFS
       even after an ideal average of 2^24 samples.
     - serious, redesigned
     - Gain and skew now come from the cross-spectrum of 512-sample FFT
       blocks (spectral estimator below). The power and adjacent-correlation
       estimator and the whitened redesign are gone.
     - ``est_grid_wide``, ``est_grid_fs16`` (perf), ``make study``
   * - DR-5 near-DC offset drift
     - A tone at 10^-4 fs moved the offsets by 3.4 to 9.3 LSB because the
       near-DC test froze only skew.
     - serious
     - Every blind block is excluded from every sum.
     - ``hold_all`` (perf, 10^-4 fs and 0.4999 fs)
   * - DR-6 blind onset mid-window
     - A tone at 3 fs/8 over the last 5% of a window passed a window-level test
       and moved skew by 7.5% to 30% of its range.
     - serious
     - Blind tests on blocks of 2^8 samples per channel, and a block counts only
       when its neighbours pass too.
     - ``hold_all`` (perf, every class from 95% of one window to 5% of a later
       one), ``hold_short``
   * - DR-7 tone test blocks cold start
     - At DATA_W 10 with ±64 LSB offsets and noise at a quarter of full scale,
       a window-level tone test froze the loops that would clear the offsets.
     - serious
     - Block-level tone test with TONE_TH 0.30 against a cold-start ratio of
       0.20.
     - ``converge_noise_cold`` (perf) converges, but its spurs are limited by
       DR-4 and miss -72 dBFS (known issue)
   * - DR-8 window length and accepted count
     - WIN_LOG2 rewritten from 24 to 12 normalised a long window by the new
       length and drove the offset to its clamp.
     - serious
     - The snapshot carries its own WIN_LOG2 and accepted count, and the loop
       normalises by the count.
     - ``window_rewrite_24_12`` (perf), ``window_rewrite_12_24``,
       ``stats_long_window`` (perf), ``converge_drop`` (perf; its spur
       target is missed because no estimator capture is whole, known issue)
   * - DR-9 size against layout
     - About 110,000 to 187,000 cells cannot be routed whole within the
       machine's memory and time.
     - serious
     - Statistics on 13-bit samples, layout unit by unit.
     - ``make synth`` (default and largest build), ``make pnr`` per unit:
       six of the seven units routed, ``tic_diff`` at reduced size;
       ``tic_stats`` run through global routing only (known issue)
   * - DR-10 differentiator tree depth
     - At 23 taps, six levels of carry-propagate adders take 6.6 ns against
       5.5 ns in two stages.
     - minor
     - One carry-save tree over all shifted terms and one carry-propagate add.
     - ``make synth`` timing of ``tic_diff`` at the largest build

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 14 30 9 27 20

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1 fs/2 side of the correlation test
     - One threshold on abs(sum of X) that admits 0.02 fs also admits tones up
       to 0.48 fs, where the differentiator's gain is far below ideal, so a tone
       at 0.47 fs pulls the skew loop towards 1%.
     - serious
     - Separate thresholds, RHO_DC_TH 0.995 and RHO_NYQ_TH 0.85, so tones
       above about 0.412 fs are blind.
     - ``review_nyquist_side`` (perf), ``hold_all`` (0.47 fs)
   * - R2-2 overrange gating biases one channel
     - A channel with +60 LSB offset clips on a few peaks per window, and
       dropping those words removes exactly its largest samples and lowers its
       mean.
     - serious
     - Overrange no longer gates words. Isolated clipped words stay in the
       sums, and a block is blind only when more than 1/64 of its words carry
       an overrange. Excluding whole blocks was tried first and kept the bias,
       because the excluded block still holds the clipped peak.
     - ``review_clipping_channel`` (perf), ``stats_snapshot`` (blocks at and
       one over the limit), ``hold_all`` (overrange bursts and one sub-ADC)
   * - R2-3 pulsed traffic never calibrates
     - With 2 µs bursts every 10 µs every window holds a silent block, so a
       window-level rule judges every window ineligible.
     - serious
     - Blocks are added to the window sums only when they and their neighbours
       pass, the count covers only those blocks, and MIN_FILL sets the least
       fill of an eligible window.
     - ``review_pulsed_windows``, ``converge_pulsed`` (perf)
   * - R2-4 freeze during a loop run
     - Clearing a loop enable after the engine has written the shadow let the
       result commit at the next swap.
     - serious
     - Enables are recorded when the engine starts, and a result is discarded
       if a recorded enable is cleared or the mode leaves tracking before the
       swap.
     - ``review_enable_during_run``, ``frozen_after_tracking``
   * - R2-5 mean removal overflows the fields
     - Gains of +4% on seven channels and -4% on one, then tracking, needed
       -7% after mean removal and wrapped in a 15-bit field.
     - serious
     - Gain field 16 bits and skew field 13 bits in the loop state, banks,
       stage copies and readback.
     - ``review_override_mean_shift`` (all three CI builds)

Estimator redesign
------------------

This redesign was not adopted, and its model has left ``dv/study``; the figures
below were measured before that. It estimated gain and skew from the gradient of whitened image
power: probe samples filtered by a symmetric weighting filter fitted to the
output spectrum by Levinson-Durbin, with a step schedule. Before its RTL was
adopted it was run closed-loop in the double-precision model of
``dv/study`` (``make study``), beside the release estimator, in two forms: a
global normaliser, and a per-mode 2 x 2 Gauss-Newton step that removes the
coupling of gain and skew within each spatial mode. The table gives the worst
image of a -1 dBFS probe per group of the use case 2 grid at (8, 12, 15),
seed 1, after 2^24 aggregate samples from a cold start.

.. list-table::
   :header-rows: 1

   * - Group
     - Release
     - Global normaliser
     - Per-mode step
   * - noise over four wide bands
     - -39.8
     - -59.5
     - -56.6
   * - noise cold start, 0.02 to 0.40 fs
     - -55.2
     - -59.5
     - -58.1
   * - noise fs/16 wide, five centres
     - -38.5
     - -67.7
     - -61.0
   * - noise fs/64 wide, five centres
     - -44.0
     - -62.9
     - -55.9
   * - noise fs/256 wide, five centres
     - -85.6
     - -80.8
     - -80.1
   * - tones outside the blind bands
     - -83.7
     - -84.0
     - -84.0
   * - use case 3 drift
     - -89.4
     - -81.3
     - -81.4

Neither form meets -72 dBFS on band-limited noise. What limits both is the
scatter that the signal itself leaves in the gradient over 2^24 samples, which
a per-mode solve does not reduce. The global form lowers the worst case of most
groups but is worse than the release estimator on some cases it now meets (a
band fs/64 wide at 0.05 fs gives -62.9 against -87.3 dBFS, and drift -81.3
against -89.4), so the release estimator stays in the block. The findings of
the review of the redesign that concern only the redesign stay open with it.
DR-13 concerns the qualifier and is fixed.

.. list-table::
   :header-rows: 1
   :widths: 14 30 9 27 20

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-11 loop noise against the estimator budget
     - A fixed step that removes a -31 dBFS cold-start image in about 100
       windows carries about 11 dB more noise than a one-shot estimate.
     - serious, withdrawn with the whitened estimator
     - None. The spectral estimator has a step schedule of its own (DR-18).
     - not applicable
   * - DR-12 lag sums saturate at long windows
     - R_0 over 2^24 samples per channel at NUM_CH 16 passes 2^47.
     - serious, withdrawn with the whitened estimator
     - None in the block, which has no lag sums.
     - not applicable
   * - DR-13 pulsed tone at k fs/NUM_CH
     - A -1 dBFS tone at fs/8, on for 24 words in every 128, keeps the block
       DC ratio at 0.19, below TONE_TH, and each channel's mean carries up to
       342 LSB, which drove the offsets by 6218 units.
     - serious
     - Tone tests also on sub-blocks of 8 word slots, in front of a 21-slot
       delay of the statistics stream, and a tripped sub-block is gated out of
       every sum with both neighbours. The threshold is twice TONE_TH, and the
       alternating test runs at every NUM_CH like the block test.
     - ``hold_pulsed_tone`` (perf, fs/8 and 3 fs/8 at NUM_CH 8 and 16),
       ``hold_all`` (perf, odd multiples of fs/NUM_CH below fs/2 and
       fs/(2 NUM_CH), pulsed),
       ``qual_sub_block_gating``
   * - DR-14 alternating tones frozen at NUM_CH 8 and 16
     - A cold start on a tone at 3 fs/16 at NUM_CH 8 is frozen by the
       alternating test.
     - serious
     - The alternating tone tests (block and sub-block) run at NUM_CH 4 only.
       At NUM_CH 8 and 16 such tones reach the spectral estimator, which sees
       every mode of their images except where they share bins (DR-20).
     - ``qual_sub_block_gating``, ``stats_snapshot``, ``est_exact_tones``
       (perf, default build, seed 1: 3 fs/16 at -85.8 dBFS)
   * - DR-15 normaliser from a different w
     - An update normalised with a newer w than its sums were made with.
     - moderate, withdrawn with the whitened estimator
     - None in the block, which has no weighting filter.
     - not applicable
   * - DR-16 clipping cold start at DATA_W 10
     - A -1 dBFS tone with +64 LSB offset and +3% gain clips about 10% of one
       sub-ADC's samples.
     - moderate
     - None, because the input exceeds the converter's range. The other
       cold-start tests lower the tone where a draw would clip.
       ``converge_clipping_corner`` (perf, smallest build) runs the corner
       with the tone at -1 dBFS: one channel overranges on 9.9% of its
       samples and 39.6% of words carry a flag, every block is blind, no loop
       run starts, and the spur stays at -18.2 dBFS, the uncorrected ±64 LSB
       offsets (known issue).
     - run, outcome listed
   * - DR-17 probe counts under gating
     - Gating leaves probe counts unequal across channels.
     - minor, withdrawn with the whitened estimator
     - None in the block, which has no probe samples.
     - not applicable

Spectral estimator
------------------

Gain and skew are estimated from the cross-spectrum of 512-sample FFT blocks
of the output (:doc:`estimator`). The review of that plan found the faults
below. ``make study`` runs the estimator in double precision on the block's
timeline, and its figures are in :doc:`estimator`.

.. list-table::
   :header-rows: 1
   :widths: 14 30 9 27 20

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-18 cold start against the block rate
     - 2^24 samples hold 512 blocks at one per 2,048 clocks, so 128-block
       epochs with a weights-only first epoch give two updates. Noise fs/64
       wide at 0.37 fs tone-gates 83% of the words, and while every word
       refused by the gate dropped its capture, 495 of 508 captures were
       dropped at the default build and no epoch ended in 2^24 samples.
     - serious
     - A 16-block first epoch, then epochs of 16 blocks (EST_COLD_LOG2 and
       EST_LOG2 4) with full steps for the first six updates (N_COLD) and
       half steps after, which gives about 23 updates in 2^24 samples.
       Captures sit 512 slots into each 2,048, because at 0 every completion
       fell before the verdict of the window it followed and every block was
       dropped at the shortest windows. The study prefers one block per 1,024
       slots, which is not built (known issue). A capture is dropped for
       invalid-gated, bypass and overrange words and for a quiet sub-block,
       never for a tone-gated word. On the 0.37 fs band
       the bit-exact closed loop (``closed_loop --noise
       0.3621875,0.3778125`` of ``make -C dv/modelrun``, seed 1) then ends 17
       epochs with 16 updates at the default build, and the worst spur is
       the offset line at 3 fs/8 at -60.3 dBFS, where the images stood at
       -38.9 dBFS before. ``converge_pulsed`` left -31.2 dBFS at the large
       build, because a capture that held a burst edge passed the qualifier
       block around it and its spread read as a mismatch of up to 12% of
       gain. The quiet sub-block drop keeps such captures out of the fit and
       of ``P``, and ``converge_pulsed`` (``make -C dv run CFG=<build> PERF=1
       TEST=converge_pulsed``, seed 1) then gives -80.0 dBFS at the large
       build, -89.3 at the default and -84.5 at the small.
     - ``make study``, ``est_grid_*`` (perf, default build, seed 1),
       ``est_short_window_runs``, ``est_drop_rules``, ``converge_pulsed``
       (perf)
   * - DR-19 epoch sums across a swap
     - An epoch of one long window folded the window measured under the old
       set after its own update, and a full step oscillated.
     - serious
     - Blocks carry their capture time, a restart at every swap that takes a
       gain or skew update or an override clears the sums and drops the
       blocks in flight, and gain and skew change only at runs that end an
       epoch.
     - ``est_drop_rules``, ``est_counters``, ``make -C dv/unit/est_ctrl test``,
       ``est_full_step_w20`` (perf; the first epoch after its override
       leaves -59.3 to -64.5 dBFS at the three builds, known issue)
   * - DR-20 tones whose images share bins
     - A tone at exactly fs/16 at NUM_CH 8 puts the images of two modes on one
       bin, and separate solves with a full step flip the spur.
     - serious, mended for use case 2, open for use case 4
     - The capture offset and the beat (:doc:`estimator`, Capture offset and
       Beat) observe the image that lies under the tone, so exact odd
       multiples of fs/(2 NUM_CH) and tones within about one bin of them
       converge: ``est_exact_tones`` gives -81.2 to -90.8 dBFS at the large
       build and -82.7 to -87.2 at the default build over seeds 1 to 3, and
       ``est_odd_multiple_tones`` -83.1 to -98.6 dBFS, where the per-mode
       solve alone left -44.9 to -66.5 and -32.3 to -53.9 dBFS. A single tone
       still leaves combinations of the modes that share its bins
       unobservable, so from an exact correction the loops drift along them
       on alternating tones at NUM_CH 8 and 16 (``hold_all``, known issue).
       Neither a joint solve nor a hold is built. The weights are zero on
       every bin within 2 bins of a tone, so the tone's own product stays out
       of the sums, and half steps follow the cold epochs. A hold
       on coherent mirror bins held ordinary tones in the integer arithmetic
       and was dropped. A coherent tone within about 0.0055 fs of a multiple
       of fs / (2 NUM_CH) also biased a mode through its product with its own
       first sidelobes in the Blackman window, so the window is now the
       four-term Blackman-Harris. In the bit-exact closed loop
       (``closed_loop --tone 0.2451324462890625 --adc-seed 245132447 --phase
       0.4`` with the build's ``--num-ch``, ``--data-w`` and ``--taps``, and
       the same for 0.0571441650390625 with seed 57144164) the tones at 0.2451
       and 0.0571 fs go to -91.8 and -95.0 dBFS at (16, 14, 23) and to -93.2
       and -88.5 dBFS at (8, 12, 15), from -63.9 to -71.7 dBFS with the
       Blackman window, and ``est_grid_tones`` takes them to -94.7 and -97.4
       dBFS on the RTL of (16, 14, 23). ``tone_bias --scan`` finds 56 of 378
       coherent tones biased above -80 dBFS at NUM_CH 16 and 27 at NUM_CH 8
       (95 and 48 with the Blackman window), each with twice the tone within
       3.6 bins of a mode shift.
     - ``est_exact_tones`` (perf, default and large builds, seeds 1 to 3),
       ``est_odd_multiple_tones``, ``hold_all`` (perf), ``make -C
       dv/modelrun``, ``make -C dv/modelrun bias``, ``est_hold_one_mode``,
       ``est_grid_tones`` (perf, large build)
   * - DR-21 CONVERGED before gain and skew move
     - The offset loop settled in a few windows while gain and skew had not
       been updated once, so CONVERGED rose with images near -40 dBc.
     - moderate
     - A count of quiet gain and skew updates over CONV_EPOCHS epochs, and
       CONVERGED only when both counts are met.
     - ``release_irq_converged``, ``make -C dv/unit/loop_epoch test``,
       ``est_converged_w12`` and ``est_converged_w20`` (perf, small build)
   * - DR-22 estimator drain against the loop run
     - At NUM_CH 4 and WIN_LOG2 12 the last block of an epoch completed about
       3,260 clocks after the window end, against 1,024 for the loop run.
     - serious
     - An epoch closes on the blocks complete at its verdict, a block in
       flight is dropped, every completion is at a fixed time, and the loop
       reads the epoch sums through a port that never waits.
     - ``est_short_window_runs`` (NUM_CH 4, WIN_LOG2 12), assertion in
       ``tic_est_ctrl``
   * - DR-23 cross-spectral pass against the 1,024-clock block
     - With MASK 2 a block has 984, 1,888 and 3,456 unmasked pairs at NUM_CH
       4, 8 and 16. At 1, 2 and 4 pairs per clock and the fixed cycles of the
       earlier pass, a pass took about 1,142, 1,058 and 986 cycles, so every
       other block would be lost at one block per 1,024 clocks.
     - serious
     - The spectrum and the weights are kept in rows of one class of bins,
       each row is read once, and the pass takes one bin per cycle with its
       ``M/2`` pairs, skipping the masked classes. The pass takes
       ``512 - 5 M + 8`` cycles (500, 480 and 440), against a budget of 900.
       The buffers, the weights and ``P`` are in RAM macros. The line-pair
       products of the joint solve are not built yet, and the pass leaves
       about 400 cycles for them.
     - ``make -C dv/unit/est_xspec test`` (cycle count of every pass against
       900 and back-to-back passes every 1,024 cycles), assertions in
       ``tic_est_ctrl`` that no capture or pass meets a busy engine

Joint solve
-----------

These findings concern the joint minimum-norm solve of coupled modes
(:doc:`estimator`, Coupled modes). Its double-precision model is built and run
by ``make -C dv/study joint``, and its RTL and bit-exact model are not built
yet, so every row below is covered by the model only.

.. list-table::
   :header-rows: 1
   :widths: 14 30 9 27 20

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-24 cross blocks weighted and counted unlike the diagonal
     - fs/32 at NUM_CH 16: weight forming rewrites ``r`` around spur bin 48
       while the run still weights the pair sums, so a cross entry is about 90
       times its consistent value, and pair sums kept per epoch count blocks
       of ineligible windows that U, V and S leave out.
     - serious
     - The line set and the ``r`` of its spur bins are frozen together in a
       double-buffered context, and the pair sums follow the window fold,
       eligibility and restart rules of U, V and S.
     - ``make -C dv/study joint JOINT=shared SEEDS=6`` (no negative pivot of
       the unregularised matrix in any solve). The cold start with a silence
       burst on the RTL is not run.
   * - DR-25 joint run against the epoch-end budget at NUM_CH 16
     - LDL^T of 30 unknowns, two triangular solves, cross blocks and the rest
       of the run take 8,000 to 12,000 cycles on one multiplier against 3,840.
     - serious
     - A pipelined array of four multipliers with table-seeded reciprocals.
       With ``N_LINE`` 2 and every relation present the run takes 327, 888
       and 2,857 cycles at NUM_CH 4, 8 and 16. ``N_LINE`` 3 misses at
       NUM_CH 16 and ``N_LINE`` 4 at 8 and 16.
     - ``make -C dv/study joint JOINT=cost`` (operation count)
   * - DR-26 ridge against the pivot hold
     - A pivot hold above the ridge's floor holds every mode at exact fs/16
       at NUM_CH 8, so gain and skew never move on a use case 2 input.
     - serious
     - The normalised-determinant hold applies only to modes that no relation
       touches, and the ridge gives the minimum-norm step of a coupled mode.
     - ``make -C dv/study joint JOINT=shared SEEDS=6``
   * - DR-27 leakage moves unobservable combinations
     - A converged block on a persisting exact fs/16 tone at NUM_CH 8 lets
       leakage decay the 8 unobservable combinations past the use case 4
       limit in about 13 epochs at KL 8.
     - serious
     - Gain and skew leakage is skipped at a run whose line set holds a
       relation.
     - ``make -C dv/study joint JOINT=hold SET=lines KL=8``, which still
       misses the limit on fs/16, 3 fs/16, 5 fs/16, fs/32 and 3 fs/32

Qualifier and loop corrections
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 14 30 9 27 20

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-1 threshold written mid-block
     - A qualifier threshold written while a block is judged mixes old and
       new values in that block's tests.
     - moderate
     - Every threshold is sampled once per block, when the block's first word
       leaves on ``o_data``.
     - ``qual_threshold_write``
   * - R3-2 loop engine start
     - The model started the engine in its verdict cycle and the RTL 24 to 36
       cycles later, and the tests kept CTRL writes out of that interval.
     - moderate
     - The verdict and the engine start are stated in cycles from the window
       start, and the effect of a CTRL write in every cycle up to the swap.
     - ``review_ctrl_after_verdict``, ``review_enable_during_run``,
       ``track_exact``
   * - R3-3 CONV_OFF at DATA_W 10
     - A reset value set for DATA_W 12 leaves about 12 dB less spur margin at
       DATA_W 10 when CONVERGED rises.
     - minor
     - The reset value is 16384 x 2^(DATA_W - 12), saturated to the field.
     - ``review_conv_off_scale`` (perf, DATA_W 10, 12 and 14),
       ``regs_reset_values``
   * - R3-4 tones from 0.40 to 0.415 fs
     - Such tones were neither judged blind nor inside the band the loops are
       specified for.
     - minor
     - Stated: tones up to about 0.412 fs pass and are tracked, and tones
       above it are judged near fs/2 at the default RHO_NYQ_TH.
     - ``review_nyquist_edge`` (perf), ``review_nyquist_side`` (perf)
   * - R3-5 narrow noise taken for a steady line
     - Band-limited noise fs/512 wide at 3 fs/16 at (8, 12, 15) passes the
       line tests of weight forming, and the beat row took the covariance of
       its ``Y(b)^2`` and ``|Y(b)|^2`` for the image of a steady tone. From
       the exact correction the loops left -27.3 dBFS.
     - serious
     - The beat also sums ``(q q) >> 16``, and the row is formed only when
       ``BN sum q^2`` is below 9/8 of ``(sum q)^2`` (:doc:`estimator`, Beat
       row). Noise gives a ratio near 2 and a steady tone one near 1.
     - ``est_noise_steady``, ``make -C dv/unit/loop_solve test`` and ``make
       -C dv/model-check test`` (``beat_steady``), ``est_odd_multiple_noise``
       (perf, known issue)
   * - R3-6 blind-band edge of a converged and a cold loop
     - fs/8 - 0.00387 at (4, 10, 7) is accepted whole once the loops have
       converged and moves skew by 16 units from the exact correction, while a
       cold start with ±64 LSB offsets gates tones out to about 0.0041 fs, so
       no one edge held every tone inside it and converged every tone outside.
     - serious
     - Step tests on the change of the sub-block sums from the sub-block
       before, at half the threshold and held at 0.76 of it, which a channel
       offset does not reach. The band edges are stated per multiple
       (:doc:`microarchitecture`, Qualifier).
     - ``hold_band_edge``, ``converge_band_edge``, ``make -C
       dv/unit/qual_sub test``, ``qual_tone_hold``

Equalizer
---------

The equalizer's plan was reviewed with double-precision checks of the basis
before its design began. Its datapath, coefficient bank, register file and
solve are built. The estimator, the qualifier and the loop's wiring at the top
are not, and their rows say what covers them so far.

.. list-table::
   :header-rows: 1
   :widths: 14 30 9 27 20

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - EQ-1 monomial basis cannot reach the target
     - Pole 0.8 fs, ±2% spread, 0.02 to 0.40 fs. Even monomials fit only the
       real part of the mismatch and odd ones only the imaginary part, and a
       fit on the bins the estimator weights leaves -59.5 to -66.9 dBFS.
     - serious
     - Gain, skew and pole-offset shapes ``u / (1 + u)`` at 0.8, 1.1 and
       1.5 fs (0.8 and 1.5 fs at ``EQ_SHAPES`` 2), fitted from the filters'
       own response table.
     - ``make coef`` (shape errors per length, :doc:`eq_datapath`),
       ``make eq-study`` (best fit of the basis over the band, -86.7 to
       -88.7 dBFS at the default build)
   * - EQ-2 equalizer behind the engine with gain and skew off
     - The engine leaves the band-mean part of the bandwidth mismatch in its
       gain and skew, and shapes alone then leave -57.3 to -73.5 dBFS.
     - serious
     - Orders 0 and 1 stay on behind the engine.
     - ``make eq-study`` (behind an ideal engine, double precision). No RTL
       run, because the estimator is not built.
   * - EQ-3 reused transform against one block per 1,024 clocks
     - The earlier transform took about 1,400 cycles per block and its pass up
       to 2,040, so every other block would be lost.
     - serious
     - The engine's transform (720 to 722 cycles) and pass (440 to 500
       cycles) now take one block per 1,024 clocks.
     - ``make -C dv/unit/est_fft test``, ``make -C dv/unit/est_xspec test``.
       The equalizer's estimator bench is not built.
   * - EQ-4 moment sums overflow
     - Monomial moments reach 2^62 to 2^69 per block on -1 dBFS wide noise,
       and the monomial system's condition number costs 14 to 21 of 30
       normalised bits.
     - serious
     - ``phi_p`` scaled to ``|phi_p| <= 1``, ``S`` formed after the epoch
       from the epoch's power, pivots normalised per order with 30 fraction
       bits.
     - ``make eq-study`` (condition numbers 2.5e8, 7.9e5 and 1.1e9 at the
       three builds, :doc:`eq_estimator`), ``make -C dv/eq/unit/solve test``
   * - EQ-5 solve commit over an apply or a freeze
     - An epoch ends, an apply restarts the sums, then the solve commits the
       old set less its step over the applied values, and a freeze is
       overwritten the same way.
     - serious
     - Each result carries the swap and tracking counters of its epoch end,
       and ``tic_eq_coef`` refuses a commit whose tags differ, that meets an
       apply, or that arrives outside tracking.
     - ``make -C dv/eq/unit/coef test``, the ``eq_swap_coef`` proof of
       ``make formal``

Release checks
--------------

The gate-level run and the synthesis of the whole design found the faults
below.

.. list-table::
   :header-rows: 1
   :widths: 14 30 9 27 20

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R4-1 resource sharing in synthesis
     - The netlist's ``tic_loop`` fed the reciprocal's denominator from the
       shifter of the power phase, so every loop result after the first swap
       had the wrong skew. The RTL gave the expected values for the same
       vectors.
     - serious
     - Synthesis runs with ``-noshare``, flat with the units kept by name,
       because the flow's hierarchical mode runs a first pass without it.
     - ``make gates``, ``make gates-rtl``
   * - R4-2 unknown sums in the gate-level run
     - Started from unknown state, ``o_irq`` became unknown at cycle 449. The
       synthesized clear of the block and sub-block accumulators feeds each bit
       back as ``a`` and ``not a``, which the cell models keep unknown.
     - minor
     - The block, window and sub-block accumulators are reset.
     - ``make gates`` (reset check)
   * - R4-3 size
     - The default build synthesized to about 320,000 cells, with one adder per
       channel and sum for the window folds and one squarer per channel and
       sum for the sub-block test.
     - moderate
     - One saturating adder per sum folds the channels in turn after each
       block verdict (the verdict comes ``NUM_CH`` cycles later), and the
       sub-block squares are made in two passes of half the channels.
     - ``make synth``, ``stats_snapshot``, ``review_ctrl_after_verdict``,
       ``make -C dv/unit/qual_sub test``
