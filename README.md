# Anahuac-TIADC

Anahuac-TIADC is the background calibration engine of an eight-way
time-interleaved 12-bit, 5.333 GS/s RF-sampling ADC. It corrects each
sub-ADC's offset, gain and sampling-time skew on the live stream, 16 samples
per 333.33 MHz word clock, with a latency of exactly 12 clocks in every mode,
and it estimates those mismatches from the same stream: offsets on fixed
windows, gain and skew from the cross-spectrum of short FFT blocks.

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
  masked too, and the qualifier takes its thresholds once per block.
- Offset loop on every eligible window. Gain and skew from a spectral
  estimator: blocks of 512 output samples are windowed and transformed
  (256-point complex FFT with block scaling and a split stage), the
  cross-spectrum of every spatial mode is summed with weights that favour bins
  whose image falls where the spectrum is empty, and at the end of each
  estimator epoch a 2 x 2 solve per mode and an inverse mode DFT give the
  channel steps. Blocks measured under another coefficient set, or in flight
  at an epoch end, are dropped. Cold and tracking steps, leakage, clamps, gain
  referenced to the channel mean and mean skew held at zero.
- APB4 register file with foreground override, readback, statistics snapshot,
  sticky status and a level interrupt. The C header is `include/tic_regs.h`.
- Parameters `NUM_CH` (4, 8, 16), `DATA_W` (10 to 14) and `DIFF_TAPS` (odd,
  7 to 23).

The specification is in `doc/` (reStructuredText): `interface.rst` for the
ports and registers, `microarchitecture.rst`, `differentiator.rst`,
`loop.rst`, `estimator.rst`, `verification.rst` and `design_review.rst`.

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
| FFT against a double FFT, 25 seeds | at most 16.4 LSB of Y 2^E | below 32 LSB | `make -C dv/unit/est_fft test` |
| cycles: transform (start to last bin) | 1,392 | 1,500 | `make -C dv/unit/est_fft test` |
| cycles: cross-spectral pass, NUM_CH 4, 8, 16 | 1,134, 1,954, 1,754 | 2,040 | `make -C dv/unit/est_xspec test` |
| cycles: weight forming, NUM_CH 4, 8, 16 | 4,869, 4,617, 4,113 | 6,000 | `make -C dv/unit/est_weight test` |
| cycles: loop run that ends an epoch, NUM_CH 4, 8, 16 | 200, 448, 1,136 | shortest window less its first block: 960, 1,920, 3,840 | `make -C dv/unit/loop_epoch test` |
| cold start on noise, default build, seed 1, over 0.02-0.40, 0.02-0.20, 0.20-0.40, 0.10-0.30 fs | -74.6, -59.1, -74.2, -79.0 dBFS | -72 dBFS | `make -C dv run CFG=default PERF=1 TEST=est_grid_wide` |
| the same, noise fs/16 wide at 0.05, 0.10, 0.20, 0.30, 0.37 fs | -86.2, -73.9, -88.6, -87.9, -51.1 dBFS | -72 dBFS | `make -C dv run CFG=default PERF=1 TEST=est_grid_fs16` |
| proofs of latency, spacing, swap (window starts cut) and register rules | 4 unbounded; swap_window 2 min 30 s, the others under 30 s | all pass | `make formal` |
| RTL line and branch coverage, three CI builds | 99.1% and 98.2% | 90% | `make coverage` |
| cover points of the test plan | 45 of 45 hit | all | `make coverage` |
| planted faults (deliberate test bugs on copies) | 48 killed, 1 proven equivalent, 2 waived of 51 | all killed or proven equivalent, at most 2 waived | `make mutants` |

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
it, so the `tic_stats` figure includes its estimator modules.

| Module | Cells (8, 12, 15) | Cells (16, 14, 23) | Setup slack (8, 12, 15) | Setup slack (16, 14, 23) |
|---|---|---|---|---|
| `tic_ingest` | 36,689 | 45,922 | +1,410.3 ps | +1,322.3 ps |
| `tic_diff` | 82,357 | 109,031 | +1,492.3 ps | +1,417.3 ps |
| `tic_stats` | 77,060 | 103,844 | +1,037.6 ps | +1,286.3 ps |
| `tic_est_ctrl` (in `tic_stats`) | 66,817 | 125,520 | +1,037.6 ps | +1,454.2 ps |
| `tic_est_fft` (in `tic_stats`) | 22,150 | 22,041 | +1,408.9 ps | +1,401.3 ps |
| `tic_est_xspec` (in `tic_stats`) | 154,274 | 191,586 | +1,427.1 ps | +1,286.3 ps |
| `tic_est_weight` (in `tic_stats`) | 4,071 | 3,901 | +2,165.3 ps | +2,116.7 ps |
| `tic_qual` | 18,682 | 20,562 | +1,399.6 ps | +1,284.7 ps |
| `tic_qual_sub` (in `tic_qual`) | 13,240 | 17,881 |  |  |
| `tic_loop` | 49,763 | 65,578 | +1,082.5 ps | +1,244.4 ps |
| `tic_coef` | 8,419 | 15,844 | +1,791.0 ps | +1,726.5 ps |
| `tic_regs` | 8,113 | 14,578 | +1,061.4 ps | +1,091.2 ps |
| `tic_top` | 21 | 21 |  |  |
| whole block | 541,656 | 736,309 |  |  |
| inputs to outputs | | | +202.2 ps | +218.0 ps |

Both builds have the same five macros: two `fakeram7_128x64` and one
`fakeram7_64x256` in `tic_est_fft`, and two `fakeram7_256x32` in
`tic_est_weight`. Every slack is positive. The worst paths of `tic_coef` and
`tic_regs` start at the APB inputs, and their register-to-register slack is
+2,485.7 and +2,101.9 ps at the default build and +2,494.0 and +2,135.3 ps
at the largest. At the default build the worst register-to-register path runs
from the solve counter of `tic_loop` through a chain of 25 fanout buffers to
the read port of the epoch sums in `tic_est_ctrl`. The worst input-to-output
path is `i_paddr` to `o_pslverr` in both builds. The spectral estimator holds
247,312 of the 541,656 cells at the default build, and `tic_est_xspec`, whose
spectrum buffers and weights are flip-flops, alone holds 154,274.

## Known issues

- Use case 2 is not met on every noise input. The two misses above are offset
  lines at a multiple of fs/8, not gain or skew images. The converter model's
  noise is a sum of sinusoids, and the one nearest to k fs/8 turns by 0.5 to
  1.5 rad per window, so the offset loop (KO 4, WIN_LOG2 12) follows part of
  it. With more sinusoids, closer to real noise, two of four seeds still
  missed in the bit-exact model. Noise that covers k fs/NUM_CH can miss the
  target through the offset loop alone.
- The estimator is built with one block per 2,048 word slots, MASK 3 and
  EST_LOG2 7. `make study` chose one block per 1,024 slots, MASK 2 and
  EST_LOG2 5, and even with those its double-precision loop misses on noise
  over the whole band at (8, 12, 15) (-71.1 to -78.4 dBFS over three seeds),
  on drift with noise (-63.3 dBFS against -66 for use case 3), and on wide
  bands at (4, 10, 7) (-56 to -59 dBFS, limited by the 7-tap
  differentiator's ripple). EST_LOG2 7 was about 12 dB worse on drift in the
  study.
- Tones whose images share bins (exact fs/16 at NUM_CH 8, odd multiples of
  fs/32 at 16) do not converge: the study leaves -61.7 and -53.7 dBFS, and no
  joint solve of the modes that share bins is built (DR-20).
- Not run on the spectral estimator: the perf tests `est_grid_fs64`,
  `est_grid_fs256`, `est_grid_tones`, `est_exact_tones`,
  `est_full_step_w20`, `est_converged_w12` and `est_converged_w20`, the small
  and large builds and seeds 2 and 3 of the grid, every older perf test
  (converge, drift, hold and review runs, among them use case 3 and 4 and
  the clipping corner of DR-16), `make sweep`, `make formal-full`,
  `make synth`, `make pnr` and `make gates`. Their release 1.0 figures
  describe the former estimator and are not repeated here.
  `converge_noise_cold_sched` still writes a STEP schedule meant for
  per-window steps.
- `tic_est_xspec` keeps its two spectrum buffers and its weights in
  flip-flops (each bank is at most 4,096 bits). A synthesis of the unit alone
  (the flow's Yosys step, not `make synth`) gave 154,626 cells at NUM_CH 8 and
  186,520 at 16, mostly storage and read multiplexers, which alone exceeds the
  planned size of the whole block. A split stage that emits bins in the order
  of the pass would let the buffers move to RAM macros.
- `tic_stats` is not routed. Its release 1.0 netlist, detail-routed with three
  threads instead of seven, still reached 19.7 GB in the first iteration (90%,
  7,596 violations) and was stopped, so fewer threads do not bring it within
  the machine's 23 GB. With the spectral path it is larger still.
- Under synthesis `tic_ram_sp` keeps a copy of the last word read (336
  flip-flops in `tic_est_fft`), because the macro drives unknown data in
  cycles without a read. The flow's behavioural model of the macros writes
  `wd_in | mem` instead of `wd_in`, so a gate-level run needs macro models of
  its own.
- The test plan has no cover points for the estimator yet (a dropped block of
  each kind, a restart, a held mode, the pause for the weights, the first
  epoch); the unit testbenches check each of these events.
- VERSION still reads 1.0, although the register map has grown.
- The differentiator ripple is 0.699% as half the peak-to-peak spread of
  H(w)/w. The peak relative error, which includes a constant gain error that
  the skew loop absorbs, is 0.701%.
- A multitone whose sum or difference frequencies fall on k fs/NUM_CH biases
  gain and skew, and no blind test catches it. This was not measured on the
  spectral estimator.
- The uncut swap proof has finished in 2 to 4 minutes in four runs and had
  not finished after 12 minutes in another, so CI relies on `swap_window`
  with `spacing` and the uncut proof runs under `make formal-full`.
- The formal wrappers bind to internal signal names of `tic_coef`,
  `tic_ingest` and `tic_diff`, so a rename breaks the proofs.
