Verification
============

Testbench
---------

The block is simulated with Verilator under a C++ harness (``dv/tb``). The
harness drives the stream and the APB port cycle by cycle, records every
output word and runs the tests registered with ``TIC_TEST``. Each test gets a
fresh model and context, and its own seed derived from the run seed and the
test name. Registers set up at reset take random initial values, so nothing
can rely on them.

The harness also checks the port rules that hold in every cycle. While
``i_rst_n`` is low, ``o_valid``, ``o_pready`` and ``o_irq`` must be low.
After the first reset, ``o_ovr`` must be zero on a word with ``o_valid`` low
and ``o_prdata`` must be zero outside the last cycle of a read. Its blocking
APB master also counts the wait cycles of every transfer (none for a write,
one for a read).

The expected values come from models written from the specification, never
from the RTL:

.. list-table::
   :header-rows: 1

   * - Model
     - Source
     - Use
   * - converter
     - ``dv/tb/adc_model.cpp``
     - sub-ADC samples with offset, gain, skew and bandwidth errors, noise,
       quantization and overrange flags
   * - transaction-level model
     - ``dv/model/tic_model_dp.cpp``
     - bit-exact datapath, window timing, swap rules and registers, compared
       word by word by the scoreboard, except the data of a read that returns
       ``o_pslverr``
   * - estimation model
     - ``dv/model/tic_model_est.cpp``
     - statistics, block and window verdicts, loop engine and convergence
   * - double-precision model
     - ``dv/model/tic_model_dp.cpp``
     - the correction in double precision, for the 1 LSB bound
   * - spur measurement
     - ``dv/scripts/spur.py``
     - NumPy FFT of the captured output, worst interleaving spur in dBFS

The model takes ID and VERSION from ``include/tic_regs.h``, so
``release_id_version`` checks both against the values of :doc:`interface`
instead, and ``release_apb_errors`` checks that an error read returns zero.

The loop engine, the differentiator, the pipeline head and the sub-block tone
test also have unit testbenches (``dv/unit/loop``, ``dv/unit/diff``,
``dv/unit/coef`` and ``dv/unit/qual_sub``) that drive the unit's ports
directly. The sub-block testbench also compares the unit's channel,
alternating and step sums with the specification's, read from its
accumulators.

The spectral path has a bit-exact model of its own
(``dv/model/tic_model_spectral.cpp``: the transform, the cross-spectral sums,
``P``, the weights, the beat line, products, sums and row, and the mode
solve), written from :doc:`estimator`, and the control of captures, drops and
epochs is modelled word slot by word slot in ``dv/model/tic_model_est.cpp``.
The control model places every block on the timeline of :doc:`estimator`: a
capture at the LFSR's capture slot of every period of 1,024 word slots, the
pass 1,024 slots after the capture, completion at 2,112, and the pass and
weight forming lengths ``T_pass`` and ``T_form`` from the formulas in NUM_CH.
The model computes the beat tables from its own window table.
``dv/model-check`` checks the model against a double-precision FFT and solve,
against the bounds of the specification and against separate bookkeeping of
the control rules, which takes ``T_pass`` and ``T_form`` from the values
tabulated in :doc:`estimator` rather than from the formulas. It compares the
beat tables with ``rtl/tic_est_tables_pkg.sv``, the beat line with a second
implementation that reads the package's tables, and the beat row with a
double-precision evaluation, and it recovers a known image from blocks of a
tone near an odd multiple of ``fs / (2 NUM_CH)`` through the transform, the
line and the row to within 1.3% (8% allowed). Its ``path_pass_at_epoch_end``
case gives verdicts late in the window, so that a pass runs at every epoch end
and forming has to wait for it, and ``path_verdict_at_pass_end`` puts every
verdict in the slot ``1,024 + T_pass`` of a block, which must count that
block in ``P``. At the top level a verdict comes ``18 NUM_CH + 19`` slots
into a window, so a pass runs at it only after a late capture slot in the
period before (above 612 at NUM_CH 4 and above 704 at NUM_CH 8, never at
NUM_CH 16), and a verdict falls in the slot ``1,024 + T_pass`` of a block
only at NUM_CH 8, after a capture at slot 704.

``dv/modelrun/closed_loop`` runs the converter model, the transaction-level
model and the estimation model together as a bit-exact closed loop without the
RTL, and measures the spurs with ``spur.py`` like the perf tests.
``make -C dv/modelrun uc2`` runs it on the noise bands of ``est_grid_wide``,
``est_grid_fs16`` and ``est_grid_fs64`` at the default build with the register
reset values (``SEED`` and extra options in ``ARGS``), two bands at a time.
``make -C dv/modelrun odd`` (``CFG=large`` for the largest build, ``SEEDS``
seeds) runs the tones of ``est_odd_multiple_tones`` on 16,384 output samples.
Its
converter draws differ from those of the perf tests, so its figures preview
theirs and do not replace them. Each estimator unit has a
testbench that compares it with that model:

.. list-table::
   :header-rows: 1

   * - Testbench
     - Checks
   * - ``dv/unit/est_fft``
     - every bin and ``E`` of 17 kinds of block (noise at four levels,
       full-scale extremes, tones, DC, impulses, silence, small signals, a
       rounding tie, back-to-back blocks), the cycle budget, and the error
       against a double FFT below 32 LSB of ``Y 2^E`` (worst seen 16.9)
   * - ``dv/unit/est_xspec``
     - block sums and the ``q`` stream of random, extreme and realistic
       spectra and weights at ``NUM_CH`` 4, 8 and 16, the beat values of
       ``Y(b)`` (``pre``, ``pim``, ``q``, ``tre``, ``tim``, ``tq``),
       back-to-back passes, the pass budget
   * - ``dv/unit/est_weight``
     - ``P`` and the weights for random, saturating, zero and one-bin power,
       forms in a row, exact quotients, the forming time
   * - ``dv/unit/est_ctrl``
     - captures, every drop reason (quiet sub-blocks included), folds and their saturation, epoch ends at
       short and long windows, the first epoch and the pauses, against a
       word-slot reference in the testbench
   * - ``dv/unit/loop_solve``
     - the mode solve and channel estimates for random 64-bit sums, every
       hold case, the group shifts, saturation, and sums from synthetic
       spectra with known gain and skew, the beat row, and its steadiness
       test at the exact bound of the compare, at every ``eu`` and range of
       ``s``
   * - ``dv/unit/loop_epoch``
     - the loop engine's shadow writes, clamps, CONVERGED and EST_HELD at runs
       that do and do not end an epoch, the cold steps, the run lengths and the
       sums each run reads

Tests
-----

Tests marked perf are run only with ``PERF=1``. A build column lists the CI
builds a test is restricted to; the other tests run in all three.

.. list-table::
   :header-rows: 1

   * - Group
     - Tests
     - Builds
   * - datapath
     - ``latency_modes``, ``bypass_exact``, ``frozen_random_sets``,
       ``double_model``, ``swap_full_range``, ``saturation_full_scale``,
       ``model_arith_selfcheck``, ``frozen_after_tracking``,
       ``osat_per_channel``, ``tracking_matches_act``
     - all
   * - datapath
     - ``ch16_full_skew``
     - largest
   * - registers and swap timing
     - ``regs_reset_values``, ``regs_rw_fields``, ``regs_illegal_writes``,
       ``regs_pstrb``, ``use_case_override``, ``window_rewrite_12_14``,
       ``window_rewrite_14_12``, ``window_24_holds_apply``,
       ``apply_at_window_start``, ``apply_twice``, ``fg_write_at_swap``,
       ``ctrl_write_at_window_start``, ``w1c_meets_event``,
       ``irq_w1c_under_events``, ``read_at_swap``,
       ``window_write_at_window_start``
     - all
   * - registers and swap timing
     - ``window_rewrite_12_24``
     - smallest
   * - registers and swap timing
     - ``window_rewrite_12_24_perf``, ``window_rewrite_24_12`` (perf)
     - all
   * - reset
     - ``reset_under_traffic``, ``reset_apply_pending``, ``reset_first_cycle``,
       ``reset_one_cycle``, ``reset_abandons_apb``, ``reset_held_write``,
       ``reset_held_setup``, ``reset_held_read``, ``irq_overrange``,
       ``reset_ovr_zero``, ``reset_drops_events``, ``reset_discards_result``
     - all
   * - statistics and qualifier
     - ``stats_snapshot``, ``qual_sub_block_gating``, ``qual_threshold_write``,
       ``qual_tone_hold``
     - all
   * - statistics and qualifier
     - ``stats_long_window``
     - smallest
   * - loop clamps
     - ``offset_clamp``, ``cold_offset_range``
     - all
   * - loop, end to end
     - ``track_exact``, ``review_pulsed_windows``,
       ``review_enable_during_run``, ``review_override_mean_shift``,
       ``review_ctrl_after_verdict``
     - all
   * - loop, end to end
     - ``track_offset_ramp``
     - default
   * - random operations
     - ``soak_random_ops``
     - all
   * - release checks
     - ``release_id_version``, ``release_apb_errors``,
       ``release_irq_converged``, ``release_freeze_events``,
       ``release_clamp_sticky``, ``release_loop_leakage``
     - all
   * - release checks
     - ``release_stats_saturation_irq``
     - smallest
   * - convergence
     - ``converge_tone``, ``adc_bandwidth_spur``, ``hold_short``
     - default
   * - convergence
     - ``hold_band_edge``
     - default, smallest, largest
   * - convergence
     - ``converge_band_edge``
     - all
   * - convergence
     - ``converge_extreme``, ``hold_pulsed_tone`` (perf)
     - default, largest
   * - convergence
     - ``review_nyquist_side``, ``review_clipping_channel`` (perf)
     - default
   * - convergence
     - ``converge_clipping_corner`` (perf)
     - smallest
   * - spectral estimator
     - ``est_regs``, ``est_counters``, ``est_drop_rules``, ``est_held_modes``,
       ``est_track_exact``
     - all
   * - spectral estimator
     - ``est_short_window_runs``
     - smallest
   * - spectral estimator
     - ``est_hold_one_mode``
     - default, largest
   * - spectral estimator
     - ``est_grid_wide``, ``est_grid_fs16``, ``est_grid_fs64``,
       ``est_grid_fs256``, ``est_grid_tones``, ``est_full_step_w20``,
       ``est_converged_w12``, ``est_converged_w20``, ``est_two_tone_on_mode``,
       ``est_near_shared_tones``, ``cold_offset_range_on_mode`` (perf)
     - all
   * - spectral estimator
     - ``est_exact_tones``, ``est_odd_multiple_noise``,
       ``est_noise_steady_narrow`` (perf)
     - default, largest
   * - spectral estimator
     - ``est_odd_multiple_tones``, ``est_noise_steady``
     - default, largest
   * - convergence
     - ``converge_tone_sweep``, ``converge_drop``, ``converge_noise_cold``,
       ``converge_noise_cold_sched``, ``converge_noise_bands``,
       ``converge_pulsed``, ``drift``, ``drift_noise_wide``,
       ``drift_noise_fs16``, ``hold_all``, ``review_conv_off_scale``,
       ``review_nyquist_edge`` (perf)
     - all

``make -C dv list`` prints every registered test and marks the perf tests. It
does not apply the build restrictions of the table.

Gain and skew move only at runs that end an estimator epoch, so the tests
that once relied on a gain or skew step every window (``release_irq_converged``,
``release_clamp_sticky``, ``release_loop_leakage``,
``review_override_mean_shift``) set short epochs of two blocks through EST_CFG
and wait for runs that give a gain or skew update. Below ``DATA_W`` 12 the gain
estimate of two blocks scatters beyond the largest CONV_GAIN, so
``release_irq_converged`` takes epochs of ``2^(1 + 2 (12 - DATA_W))`` blocks
there. Reads that follow a loop
run wait for the longer run that ends an epoch (:doc:`loop`). ``hold_short``
warms up over the whole 2^24-sample budget. ``converge_noise_cold_sched``
leaves KO to its ramp and, once the cold phase is over, writes KG and KS of
STEP to 2 at EST_EPOCH 12 and to 3 at EST_EPOCH 18. Its probes must meet the
spur target like those of ``converge_noise_cold``.

``drift`` runs use case 3 on a tone and measures the spurs on every
consecutive FFT block of the captured output. ``drift_noise_wide`` and
``drift_noise_fs16`` run it on band-limited noise (0.02 to 0.40 fs, and fs/16
wide centred at 0.20 fs, 200 sinusoids at 0.25 of full scale rms). The spurs
of a noise input cannot be read off the output, so these tests measure them
from the coefficients. After the 2^24-sample cold start the skew ramp and
gain drift start, and at the start of the ramp and every 2^21 samples after
it (17 points) the test reads the active bank over APB and checks it against
the model. It then corrects -1 dBFS probe tones at the band's centre and both
edges in double precision with that bank. Each probe is sampled by a copy of
the converter model whose channels hold the mismatches of that instant. The
worst spur of the three probes, offset lines included, must be below
-66 dBFS at every point.

``hold_all`` takes its blind inputs from NUM_CH: every multiple of
``fs / NUM_CH`` up to fs/2, every odd multiple of ``fs / (2 NUM_CH)``, tones
at 10^-4 fs, 0.47 fs and 0.4999 fs, silence, overrange bursts closer together
than three blocks, overrange on one sub-ADC, and pulsed tones at the odd
multiples of ``fs / NUM_CH`` below fs/2 and at ``fs / (2 NUM_CH)``. Every
window under a blind input must be ineligible, except under a pulsed tone and,
at NUM_CH 8 and 16, under an alternating tone, which the qualifier passes. The
coefficient limits apply to every case. Moves are taken up to the swap that
follows the first estimator epoch end after the blind input, because the sums
of eligible blind windows reach gain and skew only there. The last spur
measurement of a case ends no later than 2^24 samples after normal input
returns.

``qual_tone_hold`` fades a tone on its own images against a steady tone at
0.2013 fs in ramps of 512 sub-blocks, so that its sub-block ratio falls
through the condition of the tone test and then through the held threshold.
The tone's phase turns by ``pi / NUM_CH`` at every sub-block start, in a
direction drawn for each ramp. A whole block then sums the tone to zero and
passes the block tests, so every held sub-block changes the window sums. The
step tests read about ``1 - cos(pi / NUM_CH)`` (0.29 at NUM_CH 4) of the plain
test's ratio to its threshold, and that ratio stays below about 1.3, so they
never trip. Every other ramp has quiet gaps. The windows are checked against
the model, and the model must count at least one held trip, one release by the
limit of 32 sub-blocks and one hold ended by a quiet sub-block for the
DC-class test, and at NUM_CH 4 for the alternating test.

The blind bands of :doc:`microarchitecture` (Qualifier) give two distances
from a multiple of ``fs / NUM_CH``, or at NUM_CH 4 from a multiple of fs/8. A
steady tone within 0.00465 fs is a use case 4 input at every NUM_CH, and one
0.00475 fs or more away is a use case 2 input.

``hold_band_edge`` runs steady tones at 0.89 of full scale within 0.00465 fs
of a multiple, each from its own reset: fs/4 - 0.003574 and fs/4 - 0.00455 at
NUM_CH 8, fs/8 - 0.00387, fs/8 - 0.00372, fs/8 + 0.00354 and fs/8 - 0.00455 at
NUM_CH 4, and fs/16 + 0.00383 and fs/16 + 0.00455 at NUM_CH 16. The last tone
of each build lies 0.0001 fs inside 0.00465 fs. The converter has offsets
within ±40 LSB, gains within ±2% and skews within ±0.4% of a sample period,
gain and skew of zero mean, and 0.5 LSB rms noise. The test writes the exact
correction of these mismatches at the tone's frequency to the foreground bank,
applies it and then writes CTRL with 0x72. The exact correction is solved from
the converter model and the differentiator coefficients with gain and skew of
zero mean, and each channel's derivative is taken from its gain-corrected
neighbours. The active bank is read in every window for 2^24 aggregate
samples, and no coefficient may move from the exact correction by more than
the hold limits. The test fails when a tone lies more than 0.00465 fs from its
multiple. ``converge_band_edge`` runs use case 2 cold starts on tones 0.00485
fs from the same multiples, on the side of each edge tone. Each tone is moved
to the nearest odd bin, and outward by two bins while it lies nearer than
0.00475 fs, and each must meet -72 dBFS after 2^24 samples.

A test that draws a use case 2 tone takes it from 0.02 to 0.40 fs, on an odd
bin of the 65,536-point spur FFT, and draws again when it lies nearer than
0.00475 fs to a multiple. ``est_near_shared_tones`` runs cold starts on tones
within 0.0045 fs of an odd multiple of ``fs / (2 NUM_CH)``, where the images
of the tone and of its mirror lie under one main lobe of the estimator's
block. At NUM_CH 8 it runs 0.06192, 0.06347, 0.18854, 0.31194 and 0.31196 fs,
at NUM_CH 16 0.15569 and 0.15571 fs, each moved to an odd bin, and at every
build six tones drawn from the seed. A tone outside the blind bands must meet
-72 dBFS after 2^24 samples, as in ``est_grid_tones``. At NUM_CH 4 a drawn
tone inside the blind band of an odd multiple of fs/8 is a blind input. It
runs after the warm-up of ``hold_all`` and under the same coefficient limits
and recovery rule, and the test fails when no draw falls inside one.

``est_odd_multiple_tones`` runs the failing use case 2 inputs near an odd
multiple of ``fs / (2 NUM_CH)`` as they are given, without moving them to an
odd bin: 0.06192, 0.06347, 0.18854, 0.31194, 0.31196 and 0.188309 fs at
NUM_CH 8, and 0.03067, 0.03222, 0.09479, 0.15569 and 0.15571 fs at NUM_CH 16.
Each is a cold start with CTRL written to 0x72 and the other registers at
their reset values, and the spurs of the last 16,384 of the 2^24 samples must
be below -72 dBFS. It takes about 100 s at the default build and 135 s at the
largest.

``est_odd_multiple_noise`` runs use case 2 on narrow band-limited noise near an
odd multiple of ``fs / (2 NUM_CH)``. The noise is flat over its band (200
sinusoids, 0.25 of full scale rms in all), the converter has the random
mismatches of the requirements and 0.5 LSB rms thermal noise, and each band is
a cold start with CTRL written to 0x72 and the other registers at their reset
values. After 2^24 aggregate samples CTRL is written to 0x71 and the noise is
replaced by a -1 dBFS probe at the band's centre and at each of its edges, each
moved to an odd bin of a 16,384-point FFT. The worst spur of the three probes,
each measured on 16,384 output samples, must be below -72 dBFS. The bands are:

.. list-table::
   :header-rows: 1

   * - Test
     - NUM_CH 8
     - NUM_CH 16
   * - ``est_odd_multiple_noise``
     - fs/256 at 0.31218 and 0.31342, fs/512 at 0.18750 and 0.18875, fs/1024
       at 0.06107, fs/64 at 0.31218 and 0.18667, fs/128 at 0.18757
     - fs/256 at 0.15593, fs/512 at 0.28125, fs/1024 at 0.21732, fs/64 at
       0.28042
   * - ``est_noise_steady``
     - fs/256 at 0.31218, fs/512 at 0.18750
     - fs/256 at 0.15593, fs/512 at 0.28125
   * - ``est_noise_steady_narrow``
     - fs/1024 at 0.06107
     - fs/1024 at 0.21732

``est_noise_steady`` and ``est_noise_steady_narrow`` start from a loop that
has converged. After reset they write the exact correction of the drawn
mismatches at the band's centre to the foreground bank and apply it, as
``hold_band_edge`` does, and then write CTRL with 0x72. The run, the probes
and the target are those of ``est_odd_multiple_noise``, and no observer check
may fail. The narrow noise must not pass for a steady line in the beat row
(:doc:`estimator`, Beat row). Several bands of ``est_odd_multiple_noise`` and
both of ``est_noise_steady_narrow`` miss the target in the bit-exact closed
loop, so these two are perf tests.

Features and tests
------------------

The table names the top-level tests that check each feature of the
requirements.

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests
   * - latency of 12 cycles in every mode, ``o_valid`` and ``o_ovr``
     - ``latency_modes`` (against the input alone), the scoreboard of every
       datapath test
   * - bypass output
     - ``bypass_exact``, ``reset_first_cycle``
   * - modes and mode changes, frozen bank
     - ``latency_modes``, ``ctrl_write_at_window_start``,
       ``frozen_after_tracking``
   * - correction bit for bit against the model
     - ``frozen_random_sets``, ``swap_full_range``, ``soak_random_ops``,
       ``tracking_matches_act``
   * - 1 LSB against the double-precision correction
     - ``double_model``, ``ch16_full_skew``, ``soak_random_ops``
   * - output saturation and STICKY_OSAT
     - ``saturation_full_scale``, ``osat_per_channel``
   * - swap at a window start, one set per word
     - ``swap_full_range``, ``window_rewrite_12_14``, ``apply_at_window_start``,
       ``read_at_swap``
   * - events that meet in one cycle
     - ``apply_at_window_start``, ``apply_twice``, ``fg_write_at_swap``,
       ``ctrl_write_at_window_start``, ``window_write_at_window_start``,
       ``w1c_meets_event``, ``review_ctrl_after_verdict``,
       ``review_enable_during_run``
   * - statistics, snapshot and WIN_COUNT
     - ``stats_snapshot``, ``stats_long_window``
   * - block and window verdicts, sub-block gating, thresholds, STATUS
     - ``stats_snapshot``, ``qual_sub_block_gating``, ``qual_threshold_write``,
       ``qual_tone_hold``, ``review_pulsed_windows``
   * - loop engine, steps, enables and result swaps
     - ``track_exact``, ``release_loop_leakage``, ``review_enable_during_run``
   * - offset step ramp after reset and after an override, and the skipped run
     - ``track_offset_ramp``, ``cold_offset_range`` (default, smallest),
       ``cold_offset_range_large`` (perf, largest)
   * - leakage, and gain and skew held at a zero mean
     - ``release_loop_leakage``, ``release_clamp_sticky``,
       ``review_override_mean_shift``
   * - clamps and their STICKY_MISC bits
     - ``offset_clamp``, ``release_clamp_sticky``, ``cold_offset_range``
   * - CONVERGED and its interrupt
     - ``stats_snapshot``, ``converge_tone``, ``release_irq_converged``
   * - freeze events, STICKY_MISC FREEZE and its interrupt
     - ``release_freeze_events``, ``release_stats_saturation_irq``
   * - SATURATION interrupt from each of its three sources
     - ``irq_overrange``, ``saturation_full_scale``,
       ``release_stats_saturation_irq``
   * - ID, VERSION, CONFIG, reset values, fields, illegal writes, strobes
     - ``release_id_version``, ``regs_reset_values``, ``regs_rw_fields``,
       ``regs_illegal_writes``, ``regs_pstrb``
   * - APB responses and error data
     - ``regs_illegal_writes``, ``release_apb_errors``, the harness checks
   * - reset, and access in the first cycle after it
     - the reset group, ``release_apb_errors``
   * - foreground override and readback
     - ``use_case_override``, ``frozen_random_sets``
   * - tone exactly at 3 fs/8
     - ``hold_short`` (default build), ``hold_all`` (perf)
   * - overrange on one sub-ADC only
     - ``release_freeze_events``, ``irq_overrange``, ``hold_all`` and
       ``review_clipping_channel`` (perf)
   * - window length rewritten mid-window
     - ``window_rewrite_12_14``, ``window_rewrite_14_12``,
       ``window_rewrite_12_24``
   * - NUM_CH 16 at full skew range
     - ``ch16_full_skew``
   * - reset while a swap is pending
     - ``reset_apply_pending``, ``reset_discards_result``
   * - use case 2, convergence from cold
     - ``converge_tone`` (default build), ``est_odd_multiple_tones`` (default
       and largest builds), ``converge_band_edge``, the convergence group,
       ``est_near_shared_tones`` and ``est_odd_multiple_noise`` (perf)
   * - use case 2, a converged loop on narrow noise
     - ``est_noise_steady`` (default and largest builds),
       ``est_noise_steady_narrow`` (perf)
   * - use case 3, drift
     - ``drift``, ``drift_noise_wide``, ``drift_noise_fs16`` (perf)
   * - use case 4, blind inputs
     - ``hold_short`` (default build), ``hold_band_edge``, ``hold_all``,
       ``hold_pulsed_tone``, ``est_near_shared_tones`` at the smallest build
       (perf)
   * - the converter model's own bandwidth spur
     - ``adc_bandwidth_spur``

Parameter sets other than the three CI builds are run by ``make sweep``,
which CI does not run. ``make elab`` (in CI) elaborates ``tic_top`` with
NUM_CH 6 and 32, DATA_W 9 and 15 and DIFF_TAPS 5, 8 and 25, and fails unless
each stops elaboration with the message of its parameter.

Formal proofs
-------------

The proofs in ``formal/`` run under SymbiYosys in prove mode with the abc pdr
engine, so every result is unbounded. They are built at ``NUM_CH`` 4,
``DATA_W`` 10 and ``DIFF_TAPS`` 7. For every proof except ``regs``, the wrapper
``tic_fv_top`` black-boxes ``tic_loop``, ``tic_stats``, ``tic_qual`` and
``tic_regs``, so their outputs are free inputs.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
   * - ``latency``
     - ``o_valid`` follows ``i_valid`` by exactly 12 cycles and is low in reset
   * - ``spacing``
     - window starts are at least 12 cycles apart
   * - ``swap``
     - the epoch and the active bank change only together, and every word is
       corrected by the bank that was active when it entered the ingest
       pipeline, in ``tic_ingest`` and ``tic_diff``
   * - ``swap_window``
     - the ``swap`` properties with the window counter cut, so window starts
       are free apart from their spacing
   * - ``regs``
     - ``tic_regs`` alone: APB response rules, an access cycle without its
       own setup cycle ending at once with PSLVERR and no effect, no register
       change without a legal write, legal held fields, the interrupt line

``swap_window`` assumes only that window starts are at least 12 cycles apart,
and ``spacing`` proves that of the real counter, so the two together cover
``swap``. The uncut ``swap`` proof is kept as a cross-check outside CI.

Cover points
------------

The cover points are concurrent ``cover property`` statements in
``dv/cover/tic_cover.sv``. Each unit gets its own cover module, bound into it
with ``bind`` so that it sees the unit's internal signals and no RTL file
changes. They are compiled only into the coverage builds.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Unit
     - Event
   * - ``cp_swap_override``
     - ``tic_coef``
     - a pending apply swaps the foreground bank in at a window start
   * - ``cp_swap_loop``
     - ``tic_coef``
     - a loop result is swapped in at a window start
   * - ``cp_swap_drop_mode``
     - ``tic_coef``
     - a pending loop result is discarded only because the mode left tracking
       after the engine started
   * - ``cp_swap_drop_enable``
     - ``tic_coef``
     - a pending loop result is discarded only because a loop enable that was
       set at the engine's start was cleared
   * - ``cp_apply_at_wstart``
     - ``tic_coef``
     - APPLY is written in a window-start cycle
   * - ``cp_window_length_change``
     - ``tic_coef``
     - a new window length takes effect at a window start
   * - ``cp_reset_apply_pending``
     - ``tic_coef``
     - reset is asserted while an apply is pending
   * - ``cp_reset_loop_running``
     - ``tic_coef``
     - reset is asserted while the loop engine runs
   * - ``cp_blk_empty``, ``cp_blk_overrange``, ``cp_blk_silence``,
       ``cp_blk_tone_dc``, ``cp_blk_tone_alt``, ``cp_blk_near_dc``,
       ``cp_blk_near_nyquist``
     - ``tic_qual``
     - a block is judged with that fail reason
   * - ``cp_sub_tone_dc``, ``cp_sub_tone_alt``
     - ``tic_qual_sub``
     - a sub-block trips the DC-class or the alternating tone test
   * - ``cp_sub_below_floor``
     - ``tic_qual_sub``
     - a sub-block is too quiet to be tone-tested
   * - ``cp_sub_gate``
     - ``tic_qual_sub``
     - the sub-block gate is high
   * - ``cp_win_fill``, ``cp_win_gate``, ``cp_win_saturation``,
       ``cp_win_bypass``, ``cp_win_not_tracking``, ``cp_win_apply``
     - ``tic_qual``
     - a window verdict carries that reason
   * - ``cp_blk_neighbour_only``
     - ``tic_stats``
     - a block that passed is left out of the window sums because a neighbour
       failed (from the third verdict after reset)
   * - ``cp_stats_saturation``
     - ``tic_stats``
     - a window power or correlation sum saturates
   * - ``cp_ovr_accepted``
     - ``tic_stats``
     - a word with an overrange flag is accepted into its block
   * - ``cp_bypass_to_corrected``, ``cp_corrected_to_bypass``
     - ``tic_stats``
     - a valid bypass word is followed by a valid corrected word, and the
       reverse
   * - ``cp_est_restart_swap``
     - ``tic_stats``
     - a restart reaches the estimator at the swap of a loop result with a gain
       or skew update
   * - ``cp_est_restart_override``
     - ``tic_stats``
     - a restart reaches the estimator at an override
   * - ``cp_est_drop_gated``
     - ``tic_est_ctrl``
     - a block completes and is dropped only because one of its words was
       invalid-gated, a bypass word, overrange or in a quiet sub-block
   * - ``cp_est_capture_quiet``
     - ``tic_est_ctrl``
     - a capture word is refused only because its sub-block is quiet
   * - ``cp_est_drop_blind``
     - ``tic_est_ctrl``
     - a block completes and is dropped only because its qualifier block
       failed
   * - ``cp_est_drop_epoch_end``
     - ``tic_est_ctrl``
     - a block completes and is dropped only because an epoch ended while it
       was in flight
   * - ``cp_est_drop_restart``
     - ``tic_est_ctrl``
     - a block completes and is dropped only because a restart took effect
       while it was in flight
   * - ``cp_est_capture_paused``
     - ``tic_est_ctrl``
     - a capture slot passes without a capture because weights are being
       formed
   * - ``cp_est_first_epoch_end``
     - ``tic_est_ctrl``
     - the first epoch ends at a verdict
   * - ``cp_clamp_offset``, ``cp_clamp_gain``, ``cp_clamp_skew``
     - ``tic_loop``
     - a loop run ends with that parameter at its clamp
   * - ``cp_converged_rise``
     - ``tic_loop``
     - CONVERGED rises
   * - ``cp_epoch_update_cold``, ``cp_epoch_update_tracking``
     - ``tic_loop``
     - a run that ends an epoch moves gain or skew with the cold steps, and
       with the tracking steps
   * - ``cp_solve_some_held``
     - ``tic_loop_solve``
     - a solve holds at least one mode and solves another
   * - ``cp_solve_all_held``
     - ``tic_loop_solve``
     - a solve holds every mode
   * - ``cp_pslverr_unmapped``
     - ``tic_regs``
     - PSLVERR for an aligned address that maps no register
   * - ``cp_pslverr_misaligned``
     - ``tic_regs``
     - PSLVERR for an address that is not word aligned
   * - ``cp_pslverr_read_only``
     - ``tic_regs``
     - PSLVERR for a write to a read-only register
   * - ``cp_pslverr_illegal_value``
     - ``tic_regs``
     - PSLVERR for a write of an illegal value to a writable register
   * - ``cp_read_after_reset``, ``cp_write_after_reset``
     - ``tic_regs``
     - the setup phase of a read or a write falls in the first cycle after
       reset
   * - ``cp_access_through_reset``
     - ``tic_regs``
     - an access phase held through reset ends with PSLVERR in the first
       cycle after it
   * - ``cp_w1c_meets_event``
     - ``tic_regs``
     - a W1C write clears a bit of STICKY_OVR, STICKY_OSAT, STICKY_MISC or
       IRQ_STATUS in the cycle a new event sets it
   * - ``cp_irq_converged``, ``cp_irq_saturation``, ``cp_irq_freeze``
     - ``tic_regs``
     - the IRQ_STATUS bit is set from clear
   * - ``cp_output_saturation``
     - ``tic_regs``
     - an output sample saturates

Coverage target
---------------

``make coverage`` builds the three CI builds with ``COVERAGE=1``, which adds
line and user coverage and the cover modules, and runs their CI tests (no perf
tests). The data of the three builds is merged with ``verilator_coverage``.
``scripts/coverage.py`` then requires at least 90% of the RTL lines and of the
RTL branches, and at least one hit of every cover point named in
``dv/cover/tic_cover.sv``. It prints the hit count of each cover point and
fails, naming them, when any is not hit. Cover points cannot be excluded.

The saturation points are reached by ``stats_long_window`` on the smallest
build, and the offset clamp by ``offset_clamp``. A window start while the loop
engine runs has no cover point, because it cannot happen at the top level with
legal settings. The verdict arrives ``V`` cycles into a window (at most 340),
one block and ``2 NUM_CH + 52`` cycles after its start, and the engine needs at
most 261 cycles more. It is therefore done within 602 cycles, and the shortest
window lasts 1,024 cycles. The rule that cancels such a result is exercised by the
``tic_coef`` unit testbench (``window_at_start`` and ``window_inside_run``).

``cp_solve_some_held`` is reached by ``est_hold_one_mode``, whose noise band,
8 bins wide around ``3 fs / (2 NUM_CH)``, holds the mode-3 images of its own
negative frequencies, so that mode is held and the others are solved. A tone
there no longer holds the mode, because the beat row observes that image. A block that completes between a window end and the
verdict of that window has no cover point, because it cannot happen. The
capture offset puts every completion 576 to 824 word slots after a multiple
of 1,024, after the verdict of a window that ended there (:doc:`estimator`,
Timeline).

Only RTL files count towards the line and branch figures. The regions left out
are listed with their reasons in ``scripts/coverage_exclude.txt``:

.. list-table::
   :header-rows: 1

   * - Region
     - Reason
   * - ``rtl/tic_diff.sv`` lines 51 to 146
     - constant functions of the adder tree, evaluated at elaboration and never
       run in simulation

Mutants
-------

``dv/mutants/mutants.tsv`` lists deliberate faults in the RTL, each with the
unit, file, line, the original and the faulty text, and the test that is
expected to catch it. ``scripts/mutants.py`` applies each fault to a copy of
``rtl/`` under ``build/mutants/``, never to ``rtl/`` itself, runs the named
test in the copy and records the status: killed, survived, build error,
timeout, equivalent with the reason the fault cannot be seen, or waived with
the reason it is left uncaught. A failing test counts as a kill only if the
same test passes on the unchanged copy, and a build error or a time-out is
never a kill. Equivalent rows are proved again with Yosys ``equiv_induct`` at
every run. Waived rows are not run, and at most two rows may be waived.
``make mutants`` runs the rows of the units named on the table's ``# ready:``
line and fails unless every one is killed or proved equivalent.

Rows M039 to M057 were drawn from the lines added or changed for the spectral
estimator, and each names the unit testbench of its module. Three of them
survived their first run: M043 and M052 changed values that never reach the
unit's outputs (a held bit rewritten with the same value, and a split product
whose error cancels over a full pass), and M057 changed a reset value that is
never seen. Each is now caught by an assertion of an invariant of its module
(``a_held_at_det``, ``a_split_products``, ``a_qual_ended_waits``). A fourth,
M058, removed the reset of the capture data register; that reset is never
seen, the register lost it, as data registers in the block have none, and the
row left the table with its line. Rows M003, M007, M011, M014 and M020 left
with the lines of the former gain and skew arithmetic. M017 (the sum for the gain mean)
now names ``dv/unit/loop_epoch``, because gain moves only at runs that end an
epoch and the ``dv/unit/loop`` testbench no longer reaches it.

Gate level
----------

``make gates`` synthesizes the default build with the flow and runs the
netlist in Icarus with the ASAP7 cell models, every flip-flop starting
unknown. ``dv/gate/gen_vectors.cpp`` writes one line per cycle from the C++
models: the inputs, then the expected outputs. The datapath model is fed the
coefficient banks that the statistics, qualifier and loop models swap in, so
the run covers a reset, a foreground set applied at the first window start,
tracking mode with APB reads and writes, and the first loop result, which
swaps in at cycle 6,150 with every coefficient changed. The run lasts 6,450
cycles. The generator fails when no result swaps in.

The testbench ``dv/gate/tb_gate.v`` gives two verdicts. The reset check fails
if any of ``o_valid``, ``o_ovr``, ``o_pready``, ``o_pslverr``, ``o_irq`` and
``o_prdata`` is unknown in any cycle after the first reset edge. The traffic
check compares ``o_valid``, ``o_ovr``, ``o_data``, ``o_pready``,
``o_pslverr`` and the known bits of ``o_prdata`` with the model in every
cycle, and fails when fewer than 4,000 words, 200 words after the loop result
or 300 APB transfers were compared. ``make gates`` first plays the same
vectors through the RTL in Verilator (``make gates-rtl``, under a minute), so
that a fault in the vectors is not mistaken for one in the netlist.
``make gates-sim`` runs the Icarus simulation alone on a netlist already made.

The first netlist run failed on every word after the loop result. The same
vectors passed through the RTL, and the netlist's ``tic_loop`` alone in the
RTL reproduced the failure. Yosys resource sharing had merged two shifters
that ``tic_loop`` uses in different phases and fed the reciprocal's
denominator from the wrong one. Synthesis now runs with ``-noshare``, flat
with the units kept by name, because the flow's hierarchical mode runs its
first pass without the extra arguments. On the netlist of that synthesis
``make gates-sim`` passes both checks: every control output known from the
reset edge on, and 6,147 words (274 after the loop result) and 511 APB
transfers matching the model, in 63 minutes of Icarus.
That netlist had no spectral path. The netlist of this release, 540,347
cells at the default build with the spectral path, passes both checks with
the same counts in 72 minutes of Icarus.

The block, window and sub-block accumulators are reset although the first
word of a block clears them. Without the reset, the synthesized clear feeds
each bit back as ``a`` and ``not a``, which the cell models keep unknown for
ever, and the unknown reached ``o_irq`` through the statistics-saturation
flag.

Make targets
------------

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
   * - ``make test``
     - the CI tests of the three builds, the four unit testbenches and the
       coefficient check
   * - ``make perf``
     - the CI and perf tests of the three builds
   * - ``make sweep``
     - the tests not limited to a CI build, at the parameter sets of the
       sweep, after lint and elaboration of each
   * - ``make formal``
     - the proofs ``latency``, ``spacing``, ``swap_window`` and ``regs``
   * - ``make formal-full``
     - the same and ``swap``, whose run time varies from 2 to more than
       12 minutes
   * - ``make coverage``
     - the coverage builds, line and branch figures and cover points
   * - ``make gates``
     - synthesis of the default build and its gate-level run, reset and
       traffic checks
   * - ``make mutants``
     - the mutants of the ready units against their tests
