# Anahuac-TIADC

Anahuac-TIADC is the background calibration engine of an eight-way
time-interleaved 12-bit, 5.333 GS/s RF-sampling ADC. It corrects each
sub-ADC's offset, gain and sampling-time skew on the live stream, 16 samples
per 333.33 MHz word clock, with a latency of exactly 12 clocks in every mode,
and it estimates those mismatches from the same stream: offsets on fixed
windows, gain and skew from the cross-spectrum of short FFT blocks. Its
first companion block, the bandwidth-mismatch equalizer `tic_eq_top`, is in the
same repository and is described in its own section below.

```
            +-----------+  z, ovr, tag    +----------+  y, ovr, tag      o_data
 i_data --->| tic_ingest|---------------->| tic_diff |-----------------> o_ovr
 i_ovr      +-----------+                 +----------+        |          o_valid
 i_valid        ^ tag, offset, gain           ^ skew          | y, tag
            +-----------+  shadow writes  +-----------+ snapshot +-----------+
            | tic_coef  |<----------------| tic_loop  |<---------| tic_stats |
            |           |                 |  + solve  |  epoch   |  + FFT    |
            +-----------+                 +-----------+          +-----------+
                ^ fg, apply, mode             ^ verdict    accept ^  | blocks
            +-----------+                 +-----------+-----------+  |
 APB4 <---->| tic_regs  |<--------------->| tic_qual  |<--------------+
 o_irq <----+-----------+                 +-----------+
```

## Features

- Offset, gain and skew correction per channel, with skew corrected as
  `x - Δt·x'` from a minimax polyphase differentiator (7 to 23 taps) that runs
  across word boundaries with one word of lookahead.
- Constant latency of 12 clocks for every parameter set and in bypass, frozen
  and tracking mode.
- Coefficient sets change for all channels at one window boundary, and every
  word is corrected by exactly one set.
- Windowed statistics in blocks of 2^8 samples per channel. Blind blocks
  (silence, tones on their own images, energy near DC or fs/2, overrange
  bursts) and their neighbours are left out, so pulsed traffic still
  calibrates. Tones on their own images are also caught in sub-blocks of
  8 word slots ahead of the statistics, so a pulsed tone at k fs/NUM_CH is
  masked too, and the qualifier takes its thresholds once per block. A step
  test on the change of the sub-block sums, which channel offsets do not
  reach, carries the gating out to the band's edge, and a tripped test is
  held through the swing of a steady tone's alias, so a steady tone is
  gated whole within 0.00465 fs of its multiple, whether the loops have
  converged or not, and nowhere from 0.00475 fs.
- Offset loop on every eligible window, whose step ramps from 1 down to
  2^-KO (KO 8 at reset) after a cold start, so that it ends on the mean of
  every window since. Gain and skew from a spectral
  estimator: one block of 512 output samples every 1,024 word clocks,
  captured at a pseudo-random sub-block offset within its period, is
  windowed (four-term Blackman-Harris) and transformed (256-point complex FFT
  with two butterflies per clock, block scaling and a split stage that writes
  the spectrum in rows), the
  cross-spectrum of every spatial mode is summed with weights that favour bins
  whose image falls where the spectrum is empty, and at the end of each
  estimator epoch a 2 x 2 solve per mode and an inverse mode DFT give the
  channel steps. For a tone near an odd multiple of fs/(2 NUM_CH), whose
  mirror image lies under the tone itself, a beat estimate from the
  covariance of the tone's bin over the epoch's blocks adds that image to
  its mode before the solve, when the bin's power is steady from block to
  block as a tone's is and narrow noise's is not. A block is dropped when it was measured under another
  coefficient set, is in flight at an epoch end, lies in a blind qualifier
  block, or holds an invalid, bypassed or overrange word or a quiet
  sub-block. Cold and tracking steps, leakage, clamps, gain
  referenced to the channel mean and mean skew held at zero. The estimator's
  arrays (capture and FFT working memory, the two spectrum buffers, the
  weights and `P`) are RAM macros behind `rtl/tic_ram_sp.sv`.
- APB4 register file with foreground override, readback, statistics snapshot,
  sticky status and a level interrupt. The C header is `include/tic_regs.h`.
  An access held through a reset of the block ends in the first cycle after
  the reset with PSLVERR and no effect.
- Parameters `NUM_CH` (4, 8, 16), `DATA_W` (10 to 14) and `DIFF_TAPS` (odd,
  7 to 23).

The specification is in `doc/` (reStructuredText): `interface.rst` for the
ports and registers, `microarchitecture.rst`, `differentiator.rst`,
`loop.rst`, `estimator.rst`, `verification.rst` and `design_review.rst`.
The equalizer's pages begin with `eq_`.

## Build and test

```
make test       # unit and top-level tests of the three CI builds
make lint       # Verilator -Wall, slang and Verible on the CI builds
make elab       # Yosys elaboration with latch, loop and driver checks; illegal parameters must stop it
make formal     # SymbiYosys proofs of latency, swap and register rules
make formal-full  # the same and the swap proof on the uncut window counter
make coverage   # line and branch coverage of rtl/ and the cover points
make mutants    # the planted-fault table against its catching tests
make perf       # use-case and convergence runs
make sweep      # every parameter set of the full list
make coef       # regenerates the differentiator table and prints its errors
make synth      # ASAP7 synthesis and timing at 3.0 ns, default and largest build
make pnr        # ASAP7 layout unit by unit
make gates      # the synthesized default build in Icarus from unknown state, after its vectors through the RTL
make study      # double-precision closed loop of the spectral gain and skew estimator
make -C dv/study joint  # double-precision study of the joint solve of coupled modes
make eq-study   # double-precision closed loop of the equalizer's estimator
make synth-eq   # ASAP7 synthesis and timing of tic_eq_top and tic_eq_solve, default build
```

The CI builds are the default (8, 12, 15), the smallest (4, 10, 7) and the
largest (16, 14, 23), and for the equalizer (NUM_CH, IN_W, EQ_SHAPES,
BASIS_TAPS) the default (8, 16, 3, 15), the smallest (4, 10, 2, 7) and the
largest (16, 16, 3, 23). `make lint`, `elab`, `test`, `formal`, `coverage`,
`mutants` and `coef` cover both blocks, and the other targets are the
engine's unless their comment names the equalizer. `.ci/run` installs what is missing and runs lint, elab,
formal, coverage, mutants and test. The tools are Verilator 5.052, Yosys with
read_slang, slang, Verible, SymbiYosys, g++ and python3 with NumPy.

The design is too large to route whole, so `make pnr` runs the stock
OpenROAD flow on one unit at a time from `syn/config.mk` and
`syn/constraint.sdc`, with `tic_diff` at reduced size (4, 12, 7). Synthesis
runs without Yosys resource sharing, which once built a `tic_loop` that
disagreed with its RTL.

## Measured results

Spurs are the largest interleaving spur in dBFS of a -1 dBFS tone, measured
by NumPy's FFT on the captured output. For a noise input the loops converge on
the noise from a cold start within 2^24 aggregate samples, then freeze, and
-1 dBFS probes at the band's centre and both edges measure the spurs.

| What | Measured | Target | Make target (test) |
|---|---|---|---|
| latency, every mode, CI builds | 12 cycles | 12, same in every mode | `make test` (latency_modes) |
| output against the C++ model | bit-exact, CI builds | bit-exact | `make test` (frozen_random_sets, swap_full_range, est_track_exact) |
| output against the double model, fixed coefficients | within 1 LSB | 1 LSB | `make test` (double_model) |
| differentiator ripple at 15 taps, 0.02 to 0.40 fs | 0.699% | below 0.7% | `make coef` |
| spectral path units against the bit-exact model | every bin, sum, weight, estimate and shadow write equal | bit-exact | `make test` (unit-est-fft, unit-est-xspec, unit-est-weight, unit-est-ctrl, unit-loop-solve, unit-loop-epoch) |
| FFT against a double FFT, seeds 1 to 25, NUM_CH 4, 8, 16 | at most 17.6 LSB of Y 2^E | below 32 LSB | `make -C dv/unit/est_fft test SEED=<n>` |
| cycles: transform (start to last row), NUM_CH 4, 8, 16 | 720, 720, 722 | 992, so one block every 1,024 word clocks | `make -C dv/unit/est_fft test` |
| cycles: cross-spectral pass, NUM_CH 4, 8, 16 | 500, 480, 440 | 900 | `make -C dv/unit/est_xspec test` |
| cycles: weight forming, NUM_CH 4, 8, 16 | 1,416, 1,340, 1,236 | `T_form` of the specification, exactly | `make -C dv/unit/est_weight test` |
| cycles: loop run that ends an epoch, NUM_CH 4, 8, 16 | 265, 517, 1,213 | shortest window less its first block: 960, 1,920, 3,840 | `make -C dv/unit/loop_epoch test` |
| proofs of latency, spacing, swap (window starts cut) and register rules | 4 unbounded; swap_window 3 min 32 s beside the CI tests and coverage, the others at most 52 s | all pass | `make formal` |
| the same and the swap proof on the uncut window counter | 5 unbounded; uncut swap 5 min 50 s | all pass | `make formal-full` |
| the tests not limited to a CI build, at the nine sets of the sweep, release 1.1 (not run on this release) | 56 of 56 at each set | all pass | `make sweep` |
| RTL line and branch coverage, three CI builds | 98.3% and 97.6% (with the equalizer's, 98.5% and 97.7% of rtl/) | 90% | `make coverage` |
| cover points of the test plan | 59 of 59 hit | all | `make coverage` |
| synthesized default build in Icarus from unknown state | every control output known after the reset edge; 6,147 words and 511 APB transfers equal to the model over 6,450 cycles on this RTL, in about 2.5 hours with the synthesis beside three layout runs | both checks pass | `make gates` |
| planted faults (deliberate test bugs on copies) | 59 killed, 1 proven equivalent, **3 waived** of 63 (four rows on the steadiness test, the tq product and the step tests, all killed; M085, the count of the alternating test's hold, waived as equivalent by reasoning) | all killed or proven equivalent, at most 2 waived | `make mutants` |

### Use case 2 on the RTL

Cold starts with random mismatches over the full offset and gain range and
±0.5% skew, seed 1, within 2^24 aggregate samples, target -72 dBFS. A noise
entry gives the worst probe at its band's centre and edges, and the figure in
brackets is the worst probe of the row over the whole band from 0.02 to
0.40 fs. A tone entry gives its own spurs. Each row is one test, run as
`make -C dv run CFG=<build> PERF=1 TEST=<test>`, with the RTL equal to the
model in every case. Bold entries miss the target. Tones are drawn over the
whole band less every tone within 0.00475 fs of a multiple of fs/NUM_CH, or
at NUM_CH 4 of an odd multiple of fs/8, where the blind bands of use case 4
lie (`doc/microarchitecture.rst`, Qualifier).

This RTL, with the steadiness test of the beat row and the qualifier's step
tests, ran `est_odd_multiple_tones` and `est_noise_steady` (CI tests),
`est_odd_multiple_noise` and `est_noise_steady_narrow` at the default and
large builds. `est_grid_wide`, `est_grid_tones`, `est_exact_tones` and
`est_near_shared_tones` give the previous release, which had the capture
offset and the beat but neither of those tests, `drift` the release before
it, whose estimator also took one block every 1,024 word clocks but at a
fixed capture slot, and the rest release 1.1, whose estimator took one block
every 2,048 word clocks.

| Test | default (8, 12, 15) | small (4, 10, 7) | large (16, 14, 23) |
|---|---|---|---|
| `est_grid_wide`: 0.02-0.40, 0.02-0.20, 0.20-0.40, 0.10-0.30 fs | -79.5, -82.1, -86.5, -86.5 (-78.6) | **-63.9**, -72.1, **-69.9**, **-65.7** (-64.1) | -79.5, -80.1, -93.3, -82.7 (-76.5) |
| `est_grid_fs16`: fs/16 wide at 0.05, 0.10, 0.20, 0.30, 0.37 fs | -90.8, -80.4, -91.0, -88.7, **-67.2** (-67.2) | -80.6, -73.9, -77.0, -78.2, **-65.6** (-65.0) | -77.5, -82.3, -91.2, -84.9, -79.4 (-77.6) |
| `est_grid_fs64`: the same centres | -88.1, -90.2, -89.0, -91.0, **-53.2** (-53.2) | -82.0, -80.2, -83.6, -82.2, -73.2 (-60.2) | -96.2, -94.9, -93.3, -95.4, **-60.8** (-60.8) |
| `est_grid_fs256`: the same centres | -89.0, -90.0, -92.6, -90.8, -78.8 (-75.3) | -79.9, -81.4, -82.6, -80.2, -79.2 (-64.4) | -94.9, -94.8, -91.7, -94.1, -73.5 (-73.5) |
| `est_grid_tones`: four tones drawn over the band | -92.1 to -95.7 | -86.8 to -90.3 | -79.9 to -98.1 |
| `est_near_shared_tones`: fs/16 - 0.00057, fs/16 + 0.00099, 3 fs/16 + 0.00105, 5 fs/16 - 0.00057, 5 fs/16 - 0.00053 (default), 5 fs/32 - 0.00057, 5 fs/32 - 0.00053 (large), then six tones drawn within 0.0045 fs of odd multiples of fs/(2 NUM_CH) | -91.4, -86.4, -93.8, -95.3, -95.7; drawn -80.0 to -95.4 | use case 4 hold on the six draws, every one inside a blind band on this RTL: at most 1 offset, 18 gain and 5 skew units, then -82.7 to -87.8 dBFS within 2^24 samples of normal input | -99.1, -94.8; drawn -79.9 to -94.8 |
| `est_exact_tones`: fs/16, 3 fs/16, 5 fs/16 (default); 1 to 11 fs/32 (large) | -87.2, -84.1, -83.7 | not applicable | -87.5, -86.4, -84.6, -84.0, -82.7, -90.3 |
| `est_odd_multiple_tones` (CI): the tones of the failing case near odd multiples of fs/(2 NUM_CH), 0.06192, 0.06347, 0.18854, 0.31194, 0.31196 and 0.188309 fs (default), 0.03067, 0.03222, 0.09479, 0.15569 and 0.15571 fs (large) | -92.7, -93.7, -83.1, -95.2, -91.0, -86.5 | not applicable | -97.3, -98.6, -88.9, -92.3, -93.5 |
| `est_noise_steady` (CI): from the exact correction, noise fs/256 wide at 0.31218 fs and fs/512 wide at 0.18750 fs (default), fs/256 at 0.15593 fs and fs/512 at 0.28125 fs (large) | -90.9, -90.9 | not applicable | -97.1, -91.9 |
| `est_noise_steady_narrow`: the same for fs/1024 wide at 0.06107 fs (default) and 0.21732 fs (large) | **-69.9** | not applicable | **-64.7** |
| `est_odd_multiple_noise`: cold starts on noise fs/256 at 0.31218, fs/512 at 0.18750 and 0.18875, fs/1024 at 0.06107, fs/256 at 0.31342, fs/64 at 0.31218 and 0.18667, fs/128 at 0.18757 fs (default); fs/256 at 0.15593, fs/512 at 0.28125, fs/1024 at 0.21732, fs/64 at 0.28042 fs (large) | **-34.8, -26.5, -47.1, -54.7, -44.7, -43.9, -48.5, -57.3** | not applicable | **-57.8, -47.9, -61.3, -47.6** |
| `converge_noise_cold`, worst probe over the band | -77.0 | **-67.1** | -77.0 |
| `converge_noise_cold_sched`: KG and KS 2 from EST_EPOCH 12, 3 from 18 | -82.2 | **-64.8** | -89.6 |
| `converge_pulsed` | -89.3 | -86.7 | -86.7 |
| `drift` (use case 3, target -66), worst over the ramp | -75.3 | -74.4 | -73.5 |

Seeds 2 and 3 draw other mismatches, tones and noise (`SEED=2` and `SEED=3`
on the same command). The rows of `est_grid_tones`, `est_near_shared_tones`
and `est_exact_tones` at the default and large builds were run on this RTL,
and the rest give the releases of the matching rows above:

| Test | Seed | default (8, 12, 15) | small (4, 10, 7) | large (16, 14, 23) |
|---|---|---|---|---|
| `est_grid_wide` | 2 | -76.8, -83.9, -80.0, -85.6 (-76.1) | **-62.8**, **-71.5**, **-67.1**, **-63.5** (-59.6) | -81.6, -80.2, -86.5, -89.2 (-77.4) |
| `est_grid_wide` | 3 | -82.9, -80.2, -86.4, -85.5 (-74.9) | **-66.1**, -80.2, **-64.7**, **-66.8** (-62.2) | -76.8, -89.6, -85.5, -88.9 (-77.1) |
| `est_grid_fs16` | 2 | -89.2, -75.5, -85.5, -84.6, -79.1 (-75.3) | -82.6, -74.0, -78.5, -77.0, **-63.4** (-64.0) | -72.3, -80.6, -78.9, -77.5, -72.9 (-72.3) |
| `est_grid_fs16` | 3 | -88.9, -76.4, -92.2, -85.3, -85.8 (-73.8) | -79.6, -81.1, -75.1, -76.5, **-67.4** (-58.7) | -74.8, -79.7, -75.8, -75.9, -72.5 (-72.5) |
| `est_grid_fs64` | 2 | -93.4, -89.1, -90.2, -91.3, **-54.4** (-54.4) | -81.6, -78.6, -79.0, -82.0, **-71.0** (-57.0) | -95.2, -94.6, -95.7, -95.0, **-52.5** (-52.5) |
| `est_grid_fs64` | 3 | -91.0, -90.6, -86.0, -90.7, **-47.0** (-47.0) | -81.9, -78.1, -82.9, -78.9, -73.9 (-64.0) | -95.8, -91.8, -97.9, -98.6, **-51.5** (-51.5) |
| `est_grid_fs256` | 2 | -92.7, -90.3, -87.4, -86.8, -72.8 (-72.6) | -76.0, -78.5, -82.8, -83.2, -79.5 (-58.3) | -95.8, -94.7, -93.0, -95.7, -74.8 (-74.7) |
| `est_grid_fs256` | 3 | -91.2, -91.8, -88.0, -89.3, -88.6 (-78.8) | -78.8, -78.4, -76.8, -80.0, -77.8 (-61.2) | -92.8, -91.7, -93.3, -94.1, -76.7 (-76.7) |
| `est_grid_tones` | 2 | -90.5 (0.188309 fs), -93.4 to -97.1 | -82.3 to -88.7 | -95.1 to -98.0 |
| `est_grid_tones` | 3 | -87.6 to -96.2 | -84.8 to -91.9 | -94.8 to -98.5 |
| `est_near_shared_tones` | 2 | -97.1, -96.7, -84.7, -90.6, -88.3; drawn -86.1 to -96.4 | held within the limits; -87.8, -88.0 outside the bands | -97.7, -95.0; drawn -84.7 to -98.9 |
| `est_near_shared_tones` | 3 | -97.2, -84.1, -85.4, -93.5, -93.5; drawn -80.4 to -94.1 | held within the limits; -87.1, -88.2 outside the bands | -87.7, -95.6; drawn -87.4 to -98.3 |
| `est_exact_tones` | 2 | -84.2, -83.5, -82.7 | not applicable | -83.7, -81.2, -84.0, -82.8, -82.4, -88.4 |
| `est_exact_tones` | 3 | -84.9, -86.3, -86.5 | not applicable | -90.8, -83.1, -84.8, -87.9, -82.8, -90.5 |
| `converge_noise_cold` | 2 | -78.4 | **-54.8** | -84.6 |
| `converge_noise_cold` | 3 | -78.4 | **-56.0** | -78.5 |
| `converge_noise_cold_sched` | 2 | -80.0 | -72.3 | -86.2 |
| `converge_noise_cold_sched` | 3 | -84.3 | **-68.8** | -88.7 |
| `converge_pulsed` | 2 | -92.2 | -86.1 | -84.3 |
| `converge_pulsed` | 3 | -91.3 | -83.8 | -86.7 |

`make study` runs the estimator in double precision on the block's timeline
over the use case 2 grid at the three CI builds and three seeds;
doc/estimator.rst gives its figures and the values it chose.

## Synthesis

`make synth` runs the flow's Yosys synthesis of the whole block at the default
build (8, 12, 15) and the largest (16, 14, 23), and `syn/report.sh` prints
the cells of each module and the worst setup slack that OpenSTA finds at the
WC corner, with an ideal clock at 3.0 ns. The units and the four estimator
modules inside `tic_stats` are kept by name, so each cell count is the
module's own, without the modules below it. A RAM macro counts as one cell.
The slack of a unit is the worst over the register and macro inputs inside
it, so the `tic_stats` figure includes its estimator modules. The reset
`i_rst_n` is timed like every other input, with the input delays of
`syn/constraint.sdc` and no timing exception. In the synthesized netlist its
paths run through the fanout buffers that ABC places in each unit, without
wires, so the two `i_rst_n` rows are estimates, and `make pnr` gives the
reset's figures of a laid-out unit. The table gives the default build of
this RTL (`make synth-set-8-12-15`, run by `make gates`), and the last
column the release before the previous one, before the capture offset, the
beat, the qualifier's hold and this release's steadiness and step tests.
The largest build was not synthesized again; at release 1.1 it had 739,577
cells with every slack positive.

| Module | Cells | Setup slack | Cells two releases before |
|---|---|---|---|
| `tic_ingest` | 36,689 | +1,410.3 ps | 36,689 |
| `tic_diff` | 82,357 | +1,492.3 ps | 82,357 |
| `tic_stats` | 76,654 | +819.4 ps | 76,131 |
| `tic_est_ctrl` (in `tic_stats`) | 86,257 | +819.4 ps | 67,121 |
| `tic_est_fft` (in `tic_stats`) | 45,817 | +1,310.7 ps | 45,866 |
| `tic_est_xspec` (in `tic_stats`) | 139,340 | +1,323.0 ps | 118,347 |
| `tic_est_weight` (in `tic_stats`) | 20,081 | +1,575.3 ps | 15,037 |
| `tic_qual` | 18,086 | +1,039.1 ps | 18,086 |
| `tic_qual_sub` (in `tic_qual`) | 26,967 | | 14,193 |
| `tic_loop` | 77,016 | +986.9 ps | 49,291 |
| `tic_coef` | 8,469 | +1,703.3 ps | 8,469 |
| `tic_regs` | 8,124 | +1,094.1 ps | 8,124 |
| `tic_top` | 21 | | 21 |
| whole block | 625,878 | | 539,732 |
| inputs to outputs | | +259.8 ps | |
| `i_rst_n` to registers and macros | | +1,039.1 ps | |
| `i_rst_n` to outputs | | +870.4 ps | |

The default build has six `fakeram7_64x256`: one in `tic_est_fft` (capture
and FFT working memory), three in `tic_est_xspec` (the two spectrum buffers
and the weights) and two for `P` in `tic_est_weight`. Every slack is
positive, the worst register path at +819.4 ps in `tic_est_ctrl`. The growth
over the two releases lies in the units that took the capture offset, the
beat, the qualifier's hold, the steadiness test and the step tests:
`tic_loop` (+27,725 cells), `tic_est_xspec` (+20,993), `tic_est_ctrl`
(+19,136), `tic_qual_sub` (+12,774) and `tic_est_weight` (+5,044). The worst
path of `tic_coef` starts at `i_rst_n` and that of `tic_regs` at the APB
inputs, and their register-to-register slack is +2,480.6 and +2,043.8 ps.
Yosys took 30 minutes on the default build beside three layout runs.

## Known issues

- Use case 2 is missed on the inputs in bold in the two tables above. The
  perf tests that check them fail.
  - Noise bands at 0.37 fs contain 3 fs/8, and signal there cannot be told
    from an offset. The worst probe is the offset line at 3 fs/8 (-47.0 to
    -54.4 dBFS for fs/64 wide at the default build and -51.5 to -60.8 at the
    large build over the three seeds, -67.2 for fs/16 wide at the default
    build at seed 1). An image at the upper edge of the fs/16 band leaves
    -63.4 to -67.4 dBFS at the small build. Gain and skew now update
    on these bands because a tone-gated word no longer drops an estimator
    capture (DR-18). Before that change no epoch ended and the images stayed
    at -38 to -42 dBFS.
  - At (4, 10, 7) the 7-tap differentiator's ripple limits skew to the
    frequencies where the loop converged, on wide bands and in
    `converge_noise_cold` and `converge_noise_cold_sched`, as the study also
    found.
  - Exact odd multiples of fs/(2 NUM_CH), whose images share bins, now
    meet the target at seeds 1 to 3 (`est_exact_tones`, -81.2 to -90.8 dBFS
    at the large build), because the beat observes the image under the tone.
    The joint solve of the modes that share bins is not built (DR-20).
- Use case 2 is missed on band-limited noise centred within about a bin of
  an odd multiple of fs/(2 NUM_CH). The image that mode 2p + 1 makes of the
  band's mirror then lies under the band, so only the direct image across
  the band's width observes the mode's second combination of gain and skew.
  The per-mode solve holds the mode when its normalised determinant falls
  below 2^-HOLD_LOG2, and the mode keeps the mismatch it started with, or it
  follows a noisy estimate when it is not held. `est_odd_multiple_noise`
  (perf, seed 1, worst of the centre and edge probes) gives -34.8, -26.5,
  -47.1, -54.7, -44.7, -43.9, -48.5 and -57.3 dBFS at (8, 12, 15) and
  -57.8, -47.9, -61.3 and -47.6 dBFS at (16, 14, 23) on its bands, against
  -23.2, -26.1, -27.3, -26.6, -44.7, -43.9, -48.5, -57.3 and -26.4, -24.0,
  -25.3, -47.6 dBFS on the previous release, where the beat row took narrow
  noise for a steady line. A loop that has converged now stays converged on
  the bands fs/256 and fs/512 wide (`est_noise_steady`, -90.9 to -97.1
  dBFS), but drifts to -69.9 and -64.7 dBFS on the bands fs/1024 wide
  (`est_noise_steady_narrow`, perf). Two changes were tried in the bit-exact
  closed loop at seed 1: the steadiness test of the beat row (built), which
  gave -31.8 to -55.4 dBFS on the eight bands at (8, 12, 15), and no hold as
  well (HOLD_LOG2 16), which gave -24.5 to -43.8 dBFS on five of them and
  -49.8 to -86.7 on the other three, because an unheld mode follows its
  noisy estimate. Neither meets -72 dBFS on every band.
- A coherent tone within about 0.0035 fs of a multiple of fs / (2 NUM_CH)
  can still bias a mode, because the edge of its main lobe falls on pairs
  with a weight. `tone_bias --scan` (`make -C dv/modelrun bias`, one epoch on
  an ideal converter) finds a bias above -80 dBFS for 56 of 378 tones at
  NUM_CH 16 and 27 at NUM_CH 8, against 95 and 48 with the Blackman window.
  The tests' tone draw leaves out only the blind bands of use case 4, so
  it reaches these tones.
- `converge_pulsed` was run on the RTL at one phase of its bursts. With the
  Blackman window the bit-exact closed loop over 4 to 12 phases gave -37.0
  to -87.5 dBFS without the quiet sub-block drop (DR-18) and -74.2 to -91.4
  dBFS with it. The phase sweep was not repeated with the four-term
  Blackman-Harris window.
- Use case 4 is missed on alternating tones at NUM_CH 8 and 16. The
  qualifier passes an odd multiple of fs/(2 NUM_CH) there, and a single tone
  leaves combinations of the modes that share its bins unobservable, so the
  loops drift along them. The beat observes the image under the tone but
  does not remove that freedom. `hold_all` (perf, seed 1) moves gain by up to
  20,166 and skew by up to 1,935 units at the default build (fs/16, 3 fs/16
  and 5 fs/16, not 7 fs/16) and by up to 22,875 and 1,969 at the large build
  (every odd multiple of fs/32), against limits of 157 and 13. Every other
  blind input stays within the limits, the spur target returned within 2^24
  samples after every case (worst -76.0 dBFS), and the small build passes
  the whole test.
- Apart from the rows that Use case 2 on the RTL names, the use case 2
  tables above and the perf figures below were not run again on this RTL.
  On the previous release `drift_noise_wide` (0.02 to 0.40 fs) and
  `drift_noise_fs16` (fs/16 wide at 0.20 fs) stayed at -68.6 and -80.0 dBFS
  at worst over their 2^25 samples at the default build, against -66 (perf). The study at 1,024
  slots (`make study`, `doc/estimator.rst`) finds no reset values that meet
  every target: longer epochs with half steps give use case 2 its 6 dB of
  margin but leave the tone drift at -65.0 to -65.8 dBFS, and on noise no
  schedule keeps the worst window of the drift below -66 dBFS in the study.
  The reset values stay those of release 1.1.
- A capture is dropped when one of its 32 words is invalid, so a stream
  with `i_valid` low on one word in ten never holds a whole capture, and gain
  and skew are never updated. `converge_drop` (perf, seed 1) leaves the
  mode-3 image of its cold start at -41.7 dBFS at the default build.
- `est_full_step_w20` (perf, DR-19) fails at the three builds. With full
  steps and one window per epoch at WIN_LOG2 20, a random override half way
  into an epoch leaves -59.3 dBFS (mode-3 image) at the default build,
  -64.5 (mode-7 image) at the large and -63.1 (offset line at fs/4) at the
  small build after the first epoch, and -72.3, -86.4 and -69.3 dBFS after
  the second, against -72 after each. A full gain and skew step is not a
  whole Gauss-Newton step on this tone (0.0547 fs): the bit-exact closed
  loop of the same start (`closed_loop --win-log2 20
  --tone 0.054703 --kg-cold 0 --ks-cold 0 --kg 0 --ks 0 --trace --samples
  67108864`) cuts the largest gain residual from 3% to 1,898, 429 and 134
  ppm over its first three updates, and the largest skew residual from a
  drawn 0.5% to 0.52%, 0.12% and 0.066% of a sample period. The same start
  in double precision (`make -C dv/study joint JOINT=step`) moves skew from
  0.461% to 0.542% at the first update as well, so the arithmetic of the
  block is not the cause. With no skew in the converter the first update
  still estimates skews up to 0.54%, and a third of the gains shrinks that
  8.2 times, so the first skew estimate carries an error quadratic in the
  gain residual. The second update is accurate. A single full step from a
  3% start therefore cannot meet -72 dBFS on this low tone.
- Two tones whose difference or sum is fs/NUM_CH bias gain and skew, and no
  blind test catches them. `est_two_tone_on_mode` (perf, seed 1) leaves
  -47.7 (difference) and -34.8 dBFS (sum) at the default build, -50.8 and
  -25.8 at the small and -51.7 and -44.7 at the large build.
- The offset ramp's first update takes the mean of one window. At DATA_W 14
  with noise at a quarter of full scale that mean scatters by about 1.5 LSB,
  so a start offset within 1.5 LSB of the range edge can touch the clamp and
  set STICKY_MISC.CLAMP_OFF (`cold_offset_range_large`, perf). With signal
  at a multiple of fs/NUM_CH the first update can be far off
  (`cold_offset_range_on_mode`, perf).
- The tests of `make perf` (seed 1, every CI and perf test of a build) fail
  6 of 89 at the default build, 8 of 84 at the large and 7 of 84 at the
  small build. Each failure is one of the items above: the bold entries of
  the use case 2 tables, `hold_all`, `converge_drop`, `est_full_step_w20`,
  `est_two_tone_on_mode`, and at the large build `cold_offset_range_large`
  and `cold_offset_range_on_mode`. `est_full_step_w20` was run again after
  its cycle limit was raised, alone at each build. Every other perf test
  passed. That was on release 1.1, and `make perf` was not run whole on this
  RTL. Of the perf tests run on it, `est_near_shared_tones` passes at the
  small build, and `est_odd_multiple_noise` and `est_noise_steady_narrow`
  at the default and large builds fail as listed. The previous release
  passed `est_near_shared_tones` at the default and large builds and failed
  `est_grid_wide` at the small build and `hold_all` at the default and large
  builds as listed.
- Layout (`make pnr UNIT=<unit>`, default build, WC and BC). The reset is
  timed in every step with the SDC's input delays, and `make pnr` also
  reports the worst slack of the paths from `i_rst_n` on the routed
  database with its extracted parasitics. The units below route with 0 DRC
  errors and no negative slack. `tic_qual`, whose sub-block test changed in
  this release, was laid out again on its RTL. `tic_est_weight` is of the
  previous release and the other rows of earlier ones, and the RTL of those
  units is unchanged but for the new types and tables of the packages,
  which they do not use.

  | Unit | Nets | Setup / hold | From `i_rst_n`, WC setup / hold | BC setup / hold |
  |---|---|---|---|---|
  | `tic_coef` | 9,535 | +837.9 / +32.0 ps | +1,404.0 / +58.5 ps | +1,767.5 / +74.7 ps |
  | `tic_regs` | 12,423 | +25.4 / +45.1 ps | +741.5 / +111.5 ps | +983.7 / +110.3 ps |
  | `tic_qual` | 47,835 | +470.5 / +19.1 ps | +1,013.1 / +107.9 ps | +1,604.5 / +81.4 ps |
  | `tic_ingest` | 38,707 | +847.2 / +34.5 ps | +1,734.4 / +92.4 ps | +1,946.8 / +74.6 ps |
  | `tic_diff` at (4, 12, 7) | 65,463 | +593.9 / +18.7 ps | +1,664.4 / +129.1 ps | +1,921.1 / +87.1 ps |
  | `tic_est_fft` | 46,167 | +969.0 / +23.9 ps | +1,949.6 / +114.8 ps | +2,068.1 / +83.9 ps |
  | `tic_est_weight` | 20,017 | +1,004.6 / +29.3 ps | +1,772.3 / +109.6 ps | +1,984.1 / +75.6 ps |

  The worst setup path of `tic_regs` runs from `i_paddr` to `o_pslverr`
  within the 1,200 ps that the SDC leaves inside the block. `tic_diff` is laid
  out only at (4, 12, 7) (`make pnr UNIT=tic_diff UNIT_PARAMS=4-12-7`).
  `tic_est_weight` is laid out at 30% core utilization (`syn/unit.mk`),
  because at 45% the detailed placement of global-route repair found no site
  for four of its buffers (DPL-0036). `tic_est_ctrl`, `tic_est_xspec`,
  `tic_loop` and the rest of `tic_stats` have no layout. Every input that
  `tic_est_ctrl` registers with no logic in between needs hold buffers
  against the SDC's minimum input delay of 120 ps, and the repair runs after
  the clock tree with a limit of 60% of the instances (`syn/cts_repair.tcl`).
  At 45% utilization detailed placement found no site for its 21,172 hold
  buffers (DPL-0036). At 25%, on this RTL, it inserted 30,007 hold buffers
  for 2,769 endpoints, and global routing ended with congestion after 30
  extra iterations (GRT-0116, overflow 158,343 at 23% total usage), as the
  run of the previous release had been heading. `tic_est_xspec` now skips
  the incremental repair of global routing (`syn/unit.mk`), which had not
  finished after three hours, and global routing completes, but its
  detailed router grew past the memory of this machine in its first pass
  twice, and the kernel stopped it at 21.3 GB beside another layout and at
  24.3 GB alone. `tic_loop`, whose solve changed, was stopped in global
  routing on this RTL to leave memory for those; at 45% utilization its
  detailed routing had 6,036 violations at 60% of its second pass after
  about two and a half hours, and at 30% (`syn/unit.mk`) it reached 16.6 GB
  and 3,266 violations at 30% of its first pass. `tic_stats` whole reached
  19.7 GB in the detailed router at release 1.0. Synthesized alone at
  3.0 ns (the synthesis step of `make pnr UNIT=tic_est_fft`) `tic_est_fft`
  has 45,575 cells and +1,091.4 ps of setup slack at NUM_CH 8 and 46,360
  cells and +1,209.7 ps at NUM_CH 16, with one `fakeram7_64x256`.
- Noise that covers a multiple of fs/NUM_CH bounds any unbiased estimate of
  the offset line there at -69.2, -63.2 and -57.2 dBFS for bands fs/16,
  fs/64 and fs/256 wide after 2^24 samples, and the 7-tap differentiator
  bounds the skew correction of the small build over a wide band at -50.8
  to -56.8 dBFS at 0.40 fs (`doc/estimator.rst`, Limits). The figures of the
  0.37 fs bands and of the small build's wide bands above stand beside
  these bounds.
- The joint minimum-norm solve of coupled modes (`doc/estimator.rst`,
  Coupled modes) is modelled in double precision only (`make -C dv/study
  joint`); its RTL and bit-exact model are not built. In the model,
  with two lines, a 30 dB relation level and RIDGE 3, the shared-bin tones
  of DR-20 reach -74.1 dBFS at NUM_CH 8 and -74.4 at 16 over six seeds, two
  tones on a mode -81.5 and -84.9, and noise converges as fast as with the
  per-mode solve. It misses tones within half a bin of a shared bin (-39.4
  to -39.8 dBFS, the exact joint fit too) and the use case 4 limit on
  fs/16, 3 fs/16, 5 fs/16, fs/32 and 3 fs/32 (fs/32 moves gain 22,111
  units against 157), and only two lines fit the run's budget at NUM_CH 16.
- Under synthesis `tic_ram_sp` keeps a copy of the last word read (336
  flip-flops in `tic_est_fft`), because the macro drives unknown data in
  cycles without a read. The flow's behavioural model of the macros writes
  `wd_in | mem` instead of `wd_in`, so `make gates` uses its own models
  (`dv/gate/fakeram7_models.v`).
- The differentiator ripple is 0.699% as half the peak-to-peak spread of
  H(w)/w. The peak relative error, which includes a constant gain error that
  the skew loop absorbs, is 0.701%.
- `.ci/run` took 23 minutes on a clean clone with an empty HOME, with no
  layout beside it, against an aim of about half an hour. Mutant M085 (the count of the
  alternating test's hold) is waived, not proven: counting up from 32 in
  six bits reaches 0 after the same 32 steps as counting down, but
  `mutants.py equiv` did not finish in 20 minutes, and the unit bench of
  `tic_est_ctrl` now takes about 8 minutes, most of it one case that fills
  the 16-bit beat count, which each of its mutant rows pays again. The planted faults take about 30 minutes of it, because every
  equalizer row builds the whole equalizer, and the equalizer's basis bench
  about 14 minutes, most of it in compiling the largest build.
- The uncut swap proof has finished in 2 to 6 minutes in six runs (5 min
  50 s in the last `make formal-full`) and had not finished after 12
  minutes in another, so CI relies on `swap_window` with `spacing`.
- The formal wrappers bind to internal signal names of `tic_coef`,
  `tic_ingest` and `tic_diff`, so a rename breaks the proofs.

## Bandwidth-mismatch equalizer

`tic_eq_top` is the first companion block. It corrects the frequency-dependent
gain and phase mismatch between the sub-ADCs of a time-interleaved converter,
mostly that of their front-end bandwidths, on the same 16-sample word stream
as the engine, either alone on the converter's output or behind `tic_top`.
Each output sample is its input less a weighted sum of fixed basis filters,
with one coefficient per channel and order. In this release the coefficients
are written by firmware. The estimator, the qualifier and the tracking loop
are not yet part of the block (known issues below).

```
            +-------------+  x, ovr, valid  +-------------+  x, b_1..b_P  +-------------+  y     o_data
 i_data --->| tic_eq_in   |---------------->| tic_eq_basis|-------------->| tic_eq_apply|-----> o_ovr
 i_ovr      +-------------+                 +-------------+               +-------------+        o_valid
 i_valid                                                                     ^ c_m,p, set
            +-------------+                                                  |
            | tic_eq_coef |--------------------------------------------------+
            +-------------+
                ^  fg values, apply, mode
            +-------------+
 APB4 <---->| tic_eq_regs |
 o_irq <----+-------------+
```

### Features

- Correction `y = x - sum_p c_{m,p} b_p` per sample of channel `m`, with
  orders 0 (gain, `b_0 = x`), 1 (skew, the engine's minimax differentiator)
  and 2 to `EQ_SHAPES + 1`, real FIRs whose response approximates
  `u / (1 + u)`, `u = j f / f_s`, at shape poles of 0.8, 1.1 and 1.5 fs
  (0.8 and 1.5 fs at `EQ_SHAPES` 2). The filters run over the interleaved
  stream across word boundaries with one word of lookahead and share one set
  of neighbour sums per lane. They are constant carry-save trees from one
  generated table (`scripts/gen_eq_basis.py`, `make coef`).
- Latency of exactly 10 word clocks in bypass, frozen and tracking mode at
  every build. Bypass is an exact left shift by `16 - IN_W`.
- Coefficients of 18 bits with 2^-20 resolution and a clamp per order. An
  APB apply of the foreground values changes every coefficient of every
  channel at one word boundary, and a swap counter travels with the words.
  The bank keeps a loop state and takes loop commits only when their swap and
  tracking tags still match, which its unit bench and a proof check.
- APB4 register file with identity, mode, apply, foreground and active
  coefficients, swap counter, status, sticky overrange and saturation per
  channel and a level interrupt. The C header is `include/tic_eq_regs.h`.
  An access held through a reset ends as on the engine.
- `tic_eq_solve`, the per-mode LDL^T with a ridge, inverse mode DFT without
  mode 0, steps with a cold schedule, leakage, clamps, mean removal and
  CONVERGED, is built and tested by its own bench. It is instantiated at the
  top together with the estimator.
- Parameters `NUM_CH` (4, 8, 16), `IN_W` (10 to 16), `EQ_SHAPES` (2, 3) and
  `BASIS_TAPS` (odd, 7 to 23).

The specification is `doc/eq_interface.rst` (ports and registers),
`doc/eq_datapath.rst`, `doc/eq_solve.rst`, `doc/eq_estimator.rst` (the
estimator's design and its study) and `doc/eq_verification.rst`.

### Measured results

| What | Measured | Target | Make target (test) |
|---|---|---|---|
| latency, every mode, CI builds | 10 cycles | 10, same in every mode | `make test` (eq-*: latency_modes, latency_single_words) |
| output against the bit-exact model, random foreground sets and applies | bit-exact, CI builds | bit-exact | `make test` (eq-*: exact_random_sets, exact_tones_noise, exact_extremes) |
| output against the double-precision correction, fixed coefficients | within 0.506 LSB | 1 LSB | `make test` (eq-*: double_model) |
| firmware: registers, strobes, errors, freeze, override, readback, reset under traffic, first cycle after reset, APB wait states, transfers held through reset | 33 of 33 tests at each CI build | all pass | `make test` (eq-default, eq-small, eq-large) |
| datapath units against an integer and a double reference | 27 of 27 | all pass | `make -C dv/eq/unit/basis test` |
| solve against its reference, the independent model and a double LDL^T | 42 of 42 at each of seeds 1 to 40 | all pass | `make -C dv/eq/unit/solve test` |
| solve run, (NUM_CH, EQ_SHAPES) (4, 2), (8, 3), (16, 3) | 950, 2,780, 6,184 cycles | one shortest epoch, 16,384 | `make -C dv/eq/unit/solve test` |
| coefficient bank: swaps, commits, tags | 33 of 33 | all pass | `make -C dv/eq/unit/coef test` |
| proofs of latency, the atomic swap, the commit rules and the register file | eq_latency, eq_swap, eq_swap_coef and eq_regs pass, unbounded, 51 s, 6 min 43 s, 8 min 20 s and 1 min 49 s beside the CI tests | all pass | `make formal` |
| RTL line and branch coverage, three CI builds and the coefficient bank and solve benches | 99.2% and 97.9% | 90% | `make coverage` |
| cover points of the test plan | 53 of 53 hit | all | `make coverage` |
| planted faults (deliberate test bugs on copies) | 14 killed, 1 proven equivalent of 15 | all killed or proven equivalent | `make mutants` |
| shape error over 0.02 to 0.40 fs, 15 taps, poles 0.8, 1.1, 1.5 fs | 1.81e-3, 1.51e-3, 1.23e-3 | reported | `make coef` |
| estimator and loop in double precision, wide band from cold, default build, worst of poles 0.8, 1.0, 1.5 fs | -59.4 dBFS within 2^25 samples | -80 dBFS | `make eq-study SET=final` (with `STUDY_FP=1`) |

### Known issues

- The estimator (`tic_eq_est`), the qualifier (`tic_eq_qual`) and the loop's
  wiring at the top are not built, so tracking mode behaves as frozen mode
  and no loop commit is ever presented. The transform and pass that the
  estimator reuses now take one block every 1,024 word clocks.
- Two designs of the estimator were tried in the double-precision study
  (`make eq-study`, `doc/eq_estimator.rst`), and neither meets the
  equalizer's targets. A mode's image is visible only where it lands on empty
  spectrum, at most 124 of 512 bins, and the fit is extrapolated from that
  strip across the band. The best design found (the exact one-pole
  shapes fitted per mode and projected onto the basis) leaves -59.4,
  -54.2 and -57.3 dBFS on the wide band at the default, small and large
  builds against -80, at worst -71.3, -57.4 and -69.3 dBFS on the partial
  bands, -60.8, -52.3 and -58.3 dBFS with no pole spread against -72, and
  -59.3 and -60.3 behind the engine against -80. Even noiseless the fixed point of
  either design sits within 3 dB of these figures at the default and large
  builds, so no step or epoch setting can meet the targets. A fit over the
  whole band would reach -83 to -93 dBFS, but the estimator has no view of
  the images under the signal. The hold rules meet their 1% limit on a
  tone, two tones, silence and overrange bursts in the study.
- At `BASIS_TAPS` 7 the best fit of the basis itself is -59.5 dBFS at worst
  on the wide band, -73.0 at 11 taps and -82.3 at 15, so the smallest CI build
  cannot reach -80 dBFS whatever the estimator.
- `make synth-eq` was run on `tic_eq_solve` alone (NUM_CH 8, EQ_SHAPES 3):
  86,995 cells, +439.5 ps of setup slack from its sum input (timed with the
  SDC's 900 ps input delay) and +980.9 ps from register to register. The
  synthesis of `tic_eq_top` was stopped unfinished after about two hours in
  ABC, so the datapath's cells and slack are not known. Stage 8 of
  `tic_eq_apply` subtracts five 43-bit products in one carry-save tree and
  one add, the first place to look when it is timed.
- APPLY and STATUS.APPLY_PENDING are set for one cycle only, because an apply
  takes effect at the next word boundary, so no APB read returns them high.
