# Anahuac-TIADC

Anahuac-TIADC is the background calibration engine of an eight-way
time-interleaved 12-bit, 5.333 GS/s RF-sampling ADC. It corrects each
sub-ADC's offset, gain and sampling-time skew on the live stream, 16 samples
per 333.33 MHz word clock, with a latency of exactly 12 clocks in every mode,
and it estimates those mismatches from the same stream on fixed windows.

```
            +-----------+  z, ovr, tag    +----------+  y, ovr, tag      o_data
 i_data --->| tic_ingest|---------------->| tic_diff |-----------------> o_ovr
 i_ovr      +-----------+                 +----------+        |          o_valid
 i_valid        ^ tag, offset, gain           ^ skew          | y, tag
            +-----------+  shadow writes  +-----------+ snapshot +-----------+
            | tic_coef  |<----------------| tic_loop  |<---------| tic_stats |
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
  masked too, and the qualifier takes its thresholds once per block.
- LMS loops with per-parameter steps, leakage, clamps, gain referenced to the
  channel mean and mean skew held at zero.
- APB4 register file with foreground override, readback, statistics snapshot,
  sticky status and a level interrupt. The C header is `include/tic_regs.h`.
- Parameters `NUM_CH` (4, 8, 16), `DATA_W` (10 to 14) and `DIFF_TAPS` (odd,
  7 to 23).

The specification is in `doc/` (reStructuredText): `interface.rst` for the
ports and registers, `microarchitecture.rst`, `differentiator.rst`,
`loop.rst`, `verification.rst` and `design_review.rst`.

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
```

The CI builds are the default (8, 12, 15), the smallest (4, 10, 7) and the
largest (16, 14, 23). `.ci/run` installs what is missing and runs lint, elab,
formal, coverage, mutants and test. The tools are Verilator 5.052, Yosys with
read_slang, slang, Verible, SymbiYosys, g++ and python3 with NumPy.

The design is too large to route whole, so `make pnr` runs the stock
OpenROAD flow on one unit at a time from `syn/config.mk` and
`syn/constraint.sdc`, with `tic_diff` at reduced size (4, 12, 7). Synthesis
runs without Yosys resource sharing, which once built a `tic_loop` that
disagreed with its RTL.

## Measured results

Spurs are the largest interleaving spur in dBFS of a -1 dBFS tone, measured
by NumPy's FFT on the captured output after 2^24 aggregate samples. Use-case
runs are at seed 1 and the default build unless the row says otherwise.

| What | Measured | Target | Make target (test) |
|---|---|---|---|
| latency, every mode, CI builds | 12 cycles | 12, same in every mode | `make test` (latency_modes) |
| output against the C++ model | bit-exact, CI builds | bit-exact | `make test` (frozen_random_sets, swap_full_range) |
| output against the double model, fixed coefficients | within 1 LSB | 1 LSB | `make test` (double_model) |
| differentiator ripple at 15 taps, 0.02 to 0.40 fs | 0.699% | below 0.7% | `make coef` |
| cold start, tone, (8, 12, 15), five tones | -91.0 to -102.1 dBFS | -72 dBFS | `make perf` (converge_tone, converge_tone_sweep) |
| the same at seeds 2 and 3, four tones each | -97.3 to -101.4 dBFS | -72 dBFS | `make -C dv run CFG=default PERF=1 SEED=2` (converge_tone_sweep), likewise `SEED=3` |
| cold start, tone, (8, 10, 15), four tones | -86.0 to -90.7 dBFS | -72 dBFS | `make -C dv run CFG=custom NUM_CH=8 DATA_W=10 DIFF_TAPS=15 PERF=1` (converge_tone_sweep) |
| cold start, tone, (8, 12, 7), four tones | -90.8 to -100.2 dBFS | -72 dBFS | `make -C dv run CFG=custom NUM_CH=8 DATA_W=12 DIFF_TAPS=7 PERF=1` (converge_tone_sweep) |
| cold start, one channel at +max and the rest at -max, NUM_CH 8 | -98.9 and -93.4 dBFS | -72 dBFS | `make perf` (converge_extreme) |
| the same at (16, 14, 23) | -104.4 and -103.4 dBFS | -72 dBFS | `make perf` (converge_extreme) |
| the same at seed 2, NUM_CH 8 | -100.4 and -93.5 dBFS | -72 dBFS | `make -C dv run CFG=default PERF=1 SEED=2` (converge_extreme) |
| cold start, one word in ten invalid | -97.4 dBFS | -72 dBFS | `make perf` (converge_drop) |
| cold start, pulsed traffic, 20% duty | -77.6 dBFS | -72 dBFS | `make perf` (converge_pulsed) |
| noise of width fs/256, fs/64 at 0.21 fs, then probed | -88.5, -88.6 dBFS | -72 dBFS | `make perf` (converge_noise_bands) |
| noise of width fs/16 at 0.21 fs, whole band, then probed | -58.9, -60.0 dBFS | -72 dBFS | `make perf` (converge_noise_bands) |
| drift, 0.5 ps skew ramp and 0.2% gain over 2^25 samples | worst -78.6 dBFS in 512 blocks | -66 dBFS | `make perf` (drift) |
| the same at seed 2 | worst -88.1 dBFS in 512 blocks | -66 dBFS | `make -C dv run CFG=default PERF=1 SEED=2` (drift) |
| blind inputs, 18 classes, largest move (offset, gain, skew units) | 23, 4, 2 | 82, 157, 13 | `make perf` (hold_all) |
| spur target after the blind input ends | -79.2 to -88.6 dBFS | -72 dBFS | `make perf` (hold_all) |
| blind inputs at seed 2, largest move, then the spur after | 6, 3, 3 units, then -91.9 to -99.7 dBFS | 82, 157, 13 units, then -72 dBFS | `make -C dv run CFG=default PERF=1 SEED=2` (hold_all) |
| tone at fs/8 and 3 fs/8 on 24 words in 128, largest move | 5, 2, 1 units, then -94.6 and -98.0 dBFS | 82, 157, 13 units, then -72 dBFS | `make perf` (hold_pulsed_tone) |
| the same at (16, 14, 23) | 25, 3, 6 units, then -94.9 and -90.3 dBFS | 82, 157, 13 units, then -72 dBFS | `make perf` (hold_pulsed_tone) |
| clipping channel, offset bias against a clean run | 0.00 units | 82 units | `make perf` (review_clipping_channel) |
| worst spur when CONVERGED rises at the CONV_OFF reset value, DATA_W 10, 12, 14 | -87.3, -89.2, -92.1 dBFS | -72 dBFS | `make -C dv run CFG=custom NUM_CH=8 DATA_W=10 DIFF_TAPS=15 PERF=1` (review_conv_off_scale), likewise 12 and 14 |
| tones at 0.401 and 0.4105 fs, cold start | -99.8 and -98.5 dBFS | -72 dBFS | `make perf` (review_nyquist_edge) |
| cells, (8, 12, 15) and (16, 14, 23) | 296,412 and 406,156 | | `make synth` |
| cells per unit, (8, 12, 15) | `tic_diff` 81,646, `tic_stats` 77,405, `tic_loop` 46,520, `tic_ingest` 36,200, `tic_qual` 39,334 (20,119 of them its sub-block test), `tic_coef` 8,091, `tic_regs` 7,198 | | `make synth` |
| cells per unit, (16, 14, 23) | `tic_diff` 110,766, `tic_stats` 103,113, `tic_loop` 65,625, `tic_ingest` 45,889, `tic_qual` 50,098 (28,981 of them its sub-block test), `tic_coef` 16,318, `tic_regs` 14,329 | | `make synth` |
| worst register-to-register setup slack at 3.0 ns, WC corner, ideal clock | +1,236 ps (`tic_loop`) and +1,243 ps (`tic_qual`) | 0 or more | `make synth` |
| worst input-to-output path (`i_paddr` to `o_pslverr`) | +412 and +351 ps | 0 or more | `make synth` |
| `tic_ingest` at (8, 12, 15) routed, 36,705 cells in synthesis | 0 DRC, setup +733 ps, hold +33.2 ps | 0 DRC, no negative slack | `make pnr UNIT=tic_ingest` |
| `tic_coef` at (8, 12, 15) routed, 8,091 cells in synthesis | 0 DRC, setup +1,023 ps, hold +22.5 ps | 0 DRC, no negative slack | `make pnr UNIT=tic_coef` |
| `tic_regs` at (8, 12, 15) routed, 6,763 cells in synthesis, 9,651 after timing repair | 0 DRC, setup +74.7 ps, hold +52.2 ps | 0 DRC, no negative slack | `make pnr UNIT=tic_regs` |
| `tic_qual` at (8, 12, 15) routed, 38,581 cells in synthesis | 0 DRC, setup +687.2 ps, hold +20.2 ps | 0 DRC, no negative slack | `make pnr UNIT=tic_qual` |
| `tic_loop` at (8, 12, 15) routed, 46,468 cells in synthesis | 0 DRC, setup +413.4 ps, hold +29.7 ps | 0 DRC, no negative slack | `make pnr UNIT=tic_loop` |
| `tic_diff` at (4, 12, 7) routed, 61,166 cells in synthesis | 0 DRC, setup +551.9 ps, hold +21.2 ps | 0 DRC, no negative slack | `make pnr UNIT=tic_diff UNIT_PARAMS=4-12-7` |
| `tic_stats` at (8, 12, 15), 76,222 cells in synthesis, after global routing (not detail-routed) | setup +1,178.2 ps, hold +25.3 ps, no overflow | 0 DRC, no negative slack | `make pnr UNIT=tic_stats`, global-route step |
| gate vectors (reset, foreground set, tracking with APB, first loop result at cycle 6,150) through the RTL | 6,147 words and 511 APB transfers match | all match | `make gates-rtl` |
| the same in Icarus on the default build of `make synth`, from unknown state | every control output known from reset on; 6,147 words (274 after the loop result) and 511 APB transfers match, 6,450 cycles | every output matches and is known after reset | `make gates-sim` (63 minutes) |
| proofs of latency, spacing, swap (window starts cut) and register rules | 4 unbounded, each under 4 minutes | all pass | `make formal` |
| swap proof on the uncut window counter | unbounded; 4 minutes on the current RTL, 2 to 4 minutes in three earlier runs, more than 12 in one | pass | `make formal-full` |
| lint, elaboration and the tests not limited to a CI build, at the nine parameter sets of the sweep | 51 of 51 pass at each set | all pass | `make sweep` |
| RTL line and branch coverage, three CI builds | 99.2% and 98.6% | 90% | `make coverage` |
| cover points of the test plan | 45 of 45 hit | all | `make coverage` |
| planted faults (deliberate test bugs on copies) | 34 killed, 1 proven equivalent, 2 waived of 37 | all killed or proven equivalent, at most 2 waived | `make mutants` |

The whitened image-power estimator was run in the double-precision model
beside the release estimator (`make study`, seed 1). Neither of its two forms
meets -72 dBFS on band-limited noise, and doc/design_review.rst gives the
figures and the reason the release estimator stays.

## Known issues

- Use case 2 is not met on band-limited noise. After converging on noise of
  width fs/16 at 0.21 fs or over the whole band, probes show -58.9 and
  -60.0 dBFS against -72 dBFS, and `make study` finds noise bands where the
  release estimator leaves -38 to -44 dBFS at (8, 12, 15) (some of the wide
  bands, and bands of width fs/16 and fs/64 at other centres). Gain from
  channel power and skew from adjacent-channel correlation use the signal as
  its own reference. The whitened image-power redesign was modelled in two
  forms and met the target in neither, because the signal's own scatter in the
  gradient limits it too, so it is not in the block.
- `converge_noise_cold` fails. With ±64 LSB offsets and noise over the band at
  a quarter of full scale, probes reach -52.8 dBFS at (8, 12, 15). A step
  schedule that firmware writes to STEP (`converge_noise_cold_sched`) reaches
  -60.9 dBFS. The cause is the self-noise above, not a bias.
- The sub-block tone test costs about 6 dB on noise of width fs/16 at 0.21 fs
  (-58.9 dBFS against -65.2 before it), because that band holds 3 fs/16 and
  the alternating test gates some of its sub-blocks, which are not a random
  choice of the signal. Without the alternating sub-block test at NUM_CH 8 a
  pulsed tone at fs/16 moved the gains by 7%.
- Tones within 0.004 fs of a multiple of fs/(2 NUM_CH) trip the sub-block
  test in most sub-blocks and are blind. Tones at odd multiples of
  fs/(2 NUM_CH) are blind at every NUM_CH, because the release estimator cannot
  see every mode of their images, and at NUM_CH 16 so are multiples of fs/16.
- A cold start whose input exceeds the converter's range does not converge.
  At DATA_W 10 a -1 dBFS tone on a sub-ADC with +64 LSB offset and +3% gain
  overranges 9.9% of its samples, every block is blind under the overrange
  rule, no loop run starts and the spur stays at -18.2 dBFS (`make perf`,
  converge_clipping_corner). The other cold-start tests lower the tone where
  a draw would clip.
- The design is larger than planned: 296,412 and 406,156 cells at the default and
  largest builds against about 148,000 and 187,000. `tic_diff` and `tic_stats` hold
  more than half of it, in the per-word multiplies that the throughput needs.
  The window folds of `tic_stats` are shared by the channels and the
  sub-block squares are made in two passes. The statistics delay still
  carries the 16-bit output where the 13-bit rounded sample would do (about
  1,000 flip-flops at the default build).
- `tic_stats` is not routed. It ran through placement, clock tree and
  global routing with no congestion overflow and reaches setup +1,178.2 ps
  and hold +25.3 ps there (76,222 cells in synthesis; the global-route step
  of `make pnr UNIT=tic_stats`, which was not run to the end). Detailed
  routing took 19 GB for the 61,166 cells of `tic_diff` with seven threads,
  more than the machine can give `tic_stats`, and its two earlier runs were
  stopped before routing for memory. `tic_diff` is routed at reduced size
  (4, 12, 7); its worst path runs from `i_act_skew` through the skew
  multiply, and the window-start tag bit is not on a failing path, so it
  was not duplicated.
- `tic_ingest`, `tic_coef` and `tic_regs` were routed from netlists
  synthesized while resource sharing was on. Each unit's netlist is the same
  file byte for byte with and without `-noshare` (the flow's synthesis step
  run both ways, not a make target), so the figures hold for the current
  configuration.
- The differentiator ripple is 0.699% as half the peak-to-peak spread of
  H(w)/w. The peak relative error, which includes a constant gain error that
  the skew loop absorbs, is 0.701%.
- A multitone whose sum or difference frequencies fall on k fs/NUM_CH biases
  gain and skew, and no blind test catches it. This was not measured again.
- The use-case runs were made at one seed unless the row says otherwise.
- The uncut swap proof has finished in 2 to 4 minutes in four runs, the last
  on the current RTL, and had not finished after 12 minutes in another, so CI
  relies on `swap_window` with `spacing` and the uncut proof runs under
  `make formal-full`.
- The formal wrappers bind to internal signal names of `tic_coef`,
  `tic_ingest` and `tic_diff`, so a rename breaks the proofs.
