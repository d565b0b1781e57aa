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
  calibrates.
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
make elab       # Yosys elaboration with latch, loop and driver checks
make formal     # SymbiYosys proofs of latency, swap and register rules
make formal-full  # the same and the swap proof on the uncut window counter
make coverage   # line and branch coverage of rtl/ and the cover points
make mutants    # the planted-fault table against its catching tests
make perf       # use-case and convergence runs
make sweep      # every parameter set of the full list
make coef       # regenerates the differentiator table and prints its errors
make synth      # ASAP7 synthesis and timing at 3.0 ns, default and largest build
make pnr        # ASAP7 layout unit by unit
```

The CI builds are the default (8, 12, 15), the smallest (4, 10, 7) and the
largest (16, 14, 23). `.ci/run` installs what is missing and runs lint, elab,
formal, coverage, mutants and test. The tools are Verilator 5.052, Yosys with
read_slang, slang, Verible, SymbiYosys, g++ and python3 with NumPy.

The design is too large to route whole, so `make pnr` runs the stock
OpenROAD flow on one unit at a time from `syn/config.mk` and
`syn/constraint.sdc`, with `tic_diff` at reduced size.

## Measured results

Spurs are the largest interleaving spur in dBFS of a -1 dBFS tone, measured
by NumPy's FFT on the captured output after 2^24 aggregate samples. Use-case
runs are at seed 1. The synthesis figures were taken before the last change to
`tic_stats` and `tic_qual` (the per-block overrange count), which has not been
synthesized since.

| What | Measured | Target | Make target (test) |
|---|---|---|---|
| latency, every mode, CI builds | 12 cycles | 12, same in every mode | `make test` (latency_modes) |
| output against the C++ model | bit-exact, CI builds | bit-exact | `make test` (frozen_random_sets, swap_full_range) |
| output against the double model, fixed coefficients | within 1 LSB | 1 LSB | `make test` (double_model) |
| differentiator ripple at 15 taps, 0.02 to 0.40 fs | 0.699% | below 0.7% | `make coef` |
| cold start, tone, (8, 12, 15), five tones | -91.0 to -102.1 dBFS | -72 dBFS | `make perf` (converge_tone, converge_tone_sweep) |
| cold start, tone, (8, 10, 15), four tones | -86.0 to -90.7 dBFS | -72 dBFS | `make -C dv run CFG=custom NUM_CH=8 DATA_W=10 DIFF_TAPS=15 PERF=1` (converge_tone_sweep) |
| cold start, tone, (8, 12, 7), four tones | -90.8 to -100.2 dBFS | -72 dBFS | `make -C dv run CFG=custom NUM_CH=8 DATA_W=12 DIFF_TAPS=7 PERF=1` (converge_tone_sweep) |
| cold start, one channel at +max and the rest at -max, NUM_CH 8 | -98.9 and -93.4 dBFS | -72 dBFS | `make perf` (converge_extreme) |
| the same at (16, 14, 23) | -106.2 and -103.4 dBFS | -72 dBFS | `make perf` (converge_extreme) |
| cold start, one word in ten invalid | -97.4 dBFS | -72 dBFS | `make perf` (converge_drop) |
| cold start, pulsed traffic, 20% duty | -72.3 dBFS | -72 dBFS | `make perf` (converge_pulsed) |
| noise of width fs/256, fs/64, then probed | -88.5, -88.6 dBFS | -72 dBFS | `make perf` (converge_noise_bands) |
| noise of width fs/16, whole band, then probed | -65.2, -60.0 dBFS | -72 dBFS | `make perf` (converge_noise_bands) |
| drift, 0.5 ps skew ramp and 0.2% gain over 2^25 samples | worst -78.6 dBFS in 512 blocks | -66 dBFS | `make perf` (drift) |
| blind inputs, 15 classes, largest move (offset, gain, skew units) | 22, 5, 4 | 82, 157, 13 | `make perf` (hold_all) |
| spur target after the blind input ends | -79.7 to -89.5 dBFS | -72 dBFS | `make perf` (hold_all) |
| clipping channel, offset bias against a clean run | 0.00 units | 82 units | `make perf` (review_clipping_channel) |
| cells, (8, 12, 15) and (16, 14, 23) | 267,624 and 377,561 | | `make synth` |
| worst register-to-register setup slack at 3.0 ns, WC corner, ideal clock | +1,183 and +1,227 ps (`tic_loop`) | 0 or more | `make synth` |
| worst input-to-output path (`i_paddr` to `o_pslverr`) | +322 and +319 ps | 0 or more | `make synth` |
| `tic_coef` at (4, 10, 7) routed | 0 DRC, setup +991 ps, hold +14.7 ps | 0 DRC, no negative slack | `make pnr UNIT=tic_coef UNIT_PARAMS=4-10-7` |
| proofs of latency, spacing, swap (window starts cut) and register rules | 4 unbounded, each under 3 minutes | all pass | `make formal` |
| swap proof on the uncut window counter | unbounded, 2 to 4 minutes in three runs, more than 12 in a fourth | pass | `make formal-full` |
| RTL line and branch coverage, three CI builds | 99.1% and 98.2% | 90% | `make coverage` |
| cover points of the test plan | 41 of 41 hit | all | `make coverage` |
| planted faults (deliberate test bugs on copies) | 27 killed, 1 proven equivalent, 2 waived of 30 | 30, at most 2 waived | `make mutants` |

## Known issues

- Broadband noise still limits the skew estimate. After converging on noise of
  width fs/16 or the whole band, probes show -65.2 and -60.0 dBFS against
  -72 dBFS. The adjacent-correlation estimator uses the signal as its own
  reference, so its self-noise falls only as the square root of the sample
  count. An estimator driven by image energy in the empty bands is the
  candidate redesign.
- `converge_noise_cold` fails. With ±64 LSB offsets and noise over the band at
  a quarter of full scale, probes reach -52.8 dBFS at (8, 12, 15) and
  -53.4 dBFS at (8, 10, 15). A step schedule that firmware writes to STEP
  (`converge_noise_cold_sched`) reaches -60.9 and -61.5 dBFS. The cause is the
  self-noise above, not a bias.
- Pulsed traffic meets the spur target by 0.3 dB only (-72.3 dBFS).
- The design is larger than planned: 267,624 and 377,561 cells against about
  148,000 and 187,000, mostly `tic_diff` and `tic_stats`.
- Layout has been run to the end for `tic_coef` at the smallest build only,
  and the synthesized netlist has not been simulated in Icarus. The other
  slacks are from synthesis with an ideal clock.
- The differentiator ripple is 0.699% as half the peak-to-peak spread of
  H(w)/w. The peak relative error, which includes a constant gain error that
  the skew loop absorbs, is 0.701%.
- The CONV_OFF reset value suits DATA_W 12. At DATA_W 10 it leaves about
  12 dB less margin, and firmware scales it by 2^(DATA_W - 12).
- A qualifier threshold written while a block is being judged can mix old and
  new values in that block's tests.
- Tones from 0.40 to 0.415 fs are neither judged blind nor inside the band the
  loops are specified for.
- A multitone whose sum or difference frequencies fall on k fs/NUM_CH biases
  gain and skew, and no blind test catches it.
- The use-case runs were made at one seed, and `make sweep` was not run.
- The estimation model starts the loop engine in its verdict cycle, while the
  RTL starts it 24 to 36 cycles later. Tests keep CTRL writes out of that
  interval.
- The uncut swap proof finished in 2 to 4 minutes in three runs and had not
  finished after 12 minutes in a fourth, so CI relies on `swap_window` with
  `spacing` and the uncut proof runs under `make formal-full`.
- The formal wrappers bind to internal signal names of `tic_coef`,
  `tic_ingest` and `tic_diff`, so a rename breaks the proofs.

