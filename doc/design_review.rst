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
     - serious, open
     - None in this design. The figures are measured and listed as known
       issues, and an estimator driven by image energy in the empty bands is
       the candidate redesign.
     - ``converge_noise_bands``, ``converge_noise_cold``,
       ``converge_noise_cold_sched`` (perf)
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
       ``stats_long_window`` (perf), ``converge_drop`` (perf)
   * - DR-9 size against layout
     - About 110,000 to 187,000 cells cannot be routed whole within the
       machine's memory and time.
     - serious
     - Statistics on 13-bit samples, layout unit by unit.
     - ``make synth`` (default and largest build), ``make pnr`` per unit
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
       above about 0.415 fs are blind.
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
