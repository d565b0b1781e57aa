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
- Offset loop on every eligible window, whose step ramps from 1 down to
  2^-KO (KO 8 at reset) after a cold start, so that it ends on the mean of
  every window since. Gain and skew from a spectral
  estimator: blocks of 512 output samples are windowed (four-term
  Blackman-Harris) and transformed (256-point complex FFT with block scaling
  and a split stage), the
  cross-spectrum of every spatial mode is summed with weights that favour bins
  whose image falls where the spectrum is empty, and at the end of each
  estimator epoch a 2 x 2 solve per mode and an inverse mode DFT give the
  channel steps. A block is dropped when it was measured under another
  coefficient set, is in flight at an epoch end, lies in a blind qualifier
  block, or holds an invalid, bypassed or overrange word or a quiet
  sub-block. Cold and tracking steps, leakage, clamps, gain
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
| FFT against a double FFT, 25 seeds | at most 16.9 LSB of Y 2^E | below 32 LSB | `make -C dv/unit/est_fft test` |
| cycles: transform (start to last bin) | 1,392 | 1,500 | `make -C dv/unit/est_fft test` |
| cycles: cross-spectral pass, NUM_CH 4, 8, 16 | 1,142, 2,002, 1,850 | 2,040 | `make -C dv/unit/est_xspec test` |
| cycles: weight forming, NUM_CH 4, 8, 16 | 4,943, 4,763, 4,403 | 6,000 | `make -C dv/unit/est_weight test` |
| cycles: loop run that ends an epoch, NUM_CH 4, 8, 16 | 200, 448, 1,136 | shortest window less its first block: 960, 1,920, 3,840 | `make -C dv/unit/loop_epoch test` |
| proofs of latency, spacing, swap (window starts cut) and register rules | 4 unbounded; swap_window 2 min 30 s, the others under 30 s | all pass | `make formal` |
| RTL line and branch coverage, three CI builds | 99.1% and 98.2% | 90% | `make coverage` |
| cover points of the test plan | 57 of 57 hit | all | `make coverage` |
| planted faults (deliberate test bugs on copies) | 51 killed, 1 proven equivalent, 2 waived of 54 | all killed or proven equivalent, at most 2 waived | `make mutants` |

### Use case 2 on the RTL

Cold starts with random mismatches over the full offset and gain range and
±0.5% skew, seed 1, within 2^24 aggregate samples, target -72 dBFS. A noise
entry gives the worst probe at its band's centre and edges, a tone entry its
own spurs. Each row is one perf test, run as
`make -C dv run CFG=<build> PERF=1 TEST=<test>`.

| Test | default (8, 12, 15) | small (4, 10, 7) | large (16, 14, 23) |
|---|---|---|---|
| `est_grid_wide`: 0.02-0.40, 0.02-0.20, 0.20-0.40, 0.10-0.30 fs | -74.1, -80.4, -85.1, -87.8 | **-63.2**, -78.7, **-72.0**, **-62.9** | -79.8, -86.0, -82.6, -86.8 |
| `est_grid_fs16`: fs/16 wide at 0.05, 0.10, 0.20, 0.30, 0.37 fs | -89.8, -80.5, -92.0, -87.5, **-67.1** | -82.2, -74.3, -77.3, -78.4, **-65.6** | -77.5, -82.0, -91.2, -84.8, -79.7 |
| `est_grid_fs64`: the same centres | -87.5, -93.2, -89.0, -91.5, **-53.3** | -83.0, -80.6, -83.7, -83.5, **-71.8** | -96.2, -95.2, -97.7, -93.4, **-60.8** |
| `est_grid_fs256`: the same centres | -90.4, -89.7, -90.7, -88.6, -78.8 | -79.6, -81.0, -85.1, -81.0, -80.5 | -96.8, -95.9, -92.8, -91.3, -73.5 |
| `est_grid_tones`: four tones drawn over the band | -92.3 to -94.2 | -85.8 to -89.3 | -94.9, -97.4, -94.7, -91.9 |
| `est_exact_tones`: fs/16, 3 fs/16, 5 fs/16 (default); 1 to 11 fs/32 (large) | -75.5, -85.8, -87.6 | not applicable | **-55.3**, **-44.9**, **-59.3**, -79.1, -83.5, -92.6 |
| `converge_noise_cold`, worst probe over the band | -78.1 | **-69.0** | -84.1 |
| `converge_noise_cold_sched`: KG and KS 2 from EST_EPOCH 12, 3 from 18 | -83.3 | not run | not run |
| `converge_pulsed` | -89.3 | -84.5 | -80.0 |
| `drift` (use case 3, target -66), worst over the ramp | -69.4 | -69.6 | -69.0 |

Each row was measured on the RTL of its time, with the RTL equal to the model
in every case. `est_grid_wide`, `est_grid_tones` and `est_exact_tones` were
measured with the four-term Blackman-Harris window while tone-gated words still
dropped estimator captures. `est_grid_fs16` and `est_grid_fs64` were measured
with the Blackman window once they no longer did. The `converge_pulsed` row was measured
once a quiet qualifier sub-block dropped its capture. The other rows are older
still. Seeds 2 and 3 of the grid were not run on the RTL.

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

- Use case 2 is missed on the inputs in bold above. Each was measured once,
  at seed 1, and the perf tests that check them fail:
  - Noise bands at 0.37 fs contain 3 fs/8, and signal there cannot be told
    from an offset, even with the offset ramp to KO 8. In the bit-exact
    closed loop at the default build (`build/modelrun/closed_loop --noise
    0.3621875,0.3778125` after `make -C dv/modelrun`, seed 1) the band
    fs/64 wide trips the DC-class sub-block test on about 45% of sub-blocks
    and tone-gates 83% of the words. A tone-gated word does not drop an
    estimator capture, so 127 of 458 captures are dropped, 8 of them for an
    overrange word and none for a gated word, and the worst spur is the
    offset line at 3 fs/8 at -60.3 dBFS.
    When every tone-gated word dropped its capture, the same run dropped 495
    of 508 captures, ended no epoch and left the images at -38.9 dBFS. On
    the RTL, `est_grid_fs64` ends 17 epochs with 16 updates at the default
    build and 22 epochs with 21 updates at the large build, and its worst
    probe there is the offset line (-53.3 and -60.8 dBFS). At the small build
    it ends only 6 epochs and an image leaves -71.8 dBFS, because many of the
    band's qualifier blocks fail the alternating test or hold no accepted
    word (the closed loop with `--num-ch 4 --data-w 10 --taps 7` drops 219
    of 497 captures for them). At fs/16 wide `est_grid_fs16` leaves the
    offset line at 3 fs/8 at -67.1 dBFS at the default build, and an image
    at the band's upper edge leaves -65.6 dBFS at the small build.
  - At (4, 10, 7) the 7-tap differentiator's ripple limits skew to the
    frequencies where the loop converged (-63 to -72 dBFS on wide bands,
    -69.0 for `converge_noise_cold`), as the study also found.
  - Tones whose images share bins stay below target at NUM_CH 16. With the
    four-term Blackman-Harris window `est_exact_tones` (perf, large build)
    gives -55.3, -44.9 and -59.3 dBFS for fs/32, 3 fs/32 and 5 fs/32, against
    -64.4, -65.5 and -67.8 with the Blackman window. Exact fs/16 at NUM_CH 8
    reaches -75.5 dBFS at seed 1 (`est_exact_tones`, default build), but the
    bit-exact closed loop (`closed_loop --tone 0.0625 --seed N` of
    `make -C dv/modelrun`) gives -74.5 dBFS at seed 1 and -31.6 to -83.8 dBFS
    at seeds 2 to 6. Neither a joint solve nor a hold of the modes that share
    bins is built (DR-20). A hold on coherent mirror bins was specified and
    built, held ordinary tones in the integer arithmetic, and was removed.
- `converge_pulsed` was measured at one phase of the bursts only. At
  (16, 14, 23) it left -31.2 dBFS while a capture that held a burst edge
  passed the qualifier block around it, and the spread of the tone read as
  a gain and skew mismatch. A capture with a quiet sub-block is now dropped
  (DR-18), and
  `make -C dv run CFG=<build> PERF=1 TEST=converge_pulsed` gives -89.3,
  -84.5 and -80.0 dBFS at the default, small and large builds. The default
  and small builds lost 3.1 and 3.4 dB against their figures before the
  drop, and other phases were not run on the RTL.
- A coherent tone within about 0.0035 fs of a multiple of fs / (2 NUM_CH)
  can still bias a mode, because twice its frequency then lies within 3.6
  bins of a mode shift and the edge of its main lobe falls on bins with a
  weight. `make -C dv/modelrun bias` builds `tone_bias`, which runs one
  epoch on an ideal converter. Over 378 coherent tones from 0.02 to 0.40 fs
  (`tone_bias --scan --num-ch 16`, and `--num-ch 8`) it finds a bias above
  -80 dBFS for 56 tones at NUM_CH 16 and 27 at NUM_CH 8. With the Blackman
  window it found 95 and 48, up to 0.0055 fs from such a multiple, because
  the window's first sidelobes kept the tone's own product in pairs 5 to 7
  bins from the tone (estimator, section Normalisation and hold). Every
  tone still biased lies inside the 0.004 fs that `random_tone` keeps clear
  of these multiples. The two drawn tones that missed at (16, 14, 23) with
  the Blackman window now pass in `est_grid_tones` (-97.4 dBFS at 0.0571 fs
  and -94.7 at 0.2451 fs). In the bit-exact closed loop
  (`closed_loop --tone 0.0571441650390625 --adc-seed 57144164 --phase 0.4`,
  and 0.2451324462890625 with seed 245132447, with the build's
  `--num-ch`, `--data-w` and `--taps`) they go from -69.1 and -63.9 to
  -95.0 and -91.8 dBFS at (16, 14, 23) and from -71.7 and -63.7 to -88.5
  and -93.2 at (8, 12, 15), and 0.2451 fs from -64.3 to -85.7 at
  (4, 10, 7). On the nine noise bands of `make -C dv/modelrun grid`
  (NUM_CH 8, seed 1) the worst probe moves by -2.0 to +2.4 dB against the
  Blackman window, and none crosses -72 dBFS.
- The study's choice of one block per 1,024 word slots is not built, because
  it needs twice the transform and cross-spectral rate. The block has its
  choice at 2,048 slots (MASK 2, EST_LOG2 and EST_COLD_LOG2 4, N_COLD 6),
  with which the study still misses on drift with noise at (8, 12, 15)
  (-60.5 against -66 dBFS) and is within 0.3 dB of the target on the whole
  band (-72.3 dBFS), both with the four-term Blackman-Harris window
  (`make study SET=taper BUILDS=1`).
- Two tones whose difference or sum is fs/NUM_CH bias gain and skew, and no
  blind test catches them: `est_two_tone_on_mode` leaves -47.0 (difference)
  and -34.1 dBFS (sum) at the default build, -50.9 and -25.4 at the small
  and -51.8 and -44.9 at the large build.
- Use case 4 is missed on alternating tones at NUM_CH 8 and 16. The qualifier
  passes an odd multiple of fs/(2 NUM_CH) there, and the spectral estimator
  holds none of the modes whose images share its bins (DR-20). In `hold_all`
  (seed 1) fs/16, 3 fs/16, 5 fs/16 and a pulsed fs/16 move gain by up to
  20,227 and skew by up to 1,941 units at the default build. Every odd
  multiple of fs/32 below 0.412 fs and a pulsed fs/32 move them by up to
  22,905 and 2,184 at the large build. The limits are 157 and 13. The
  tones above 0.412 fs fail the near-fs/2 test and hold. The spur target
  returns within 2^24 samples in every case except fs/32 at the large build
  (-71.6 dBFS), whose drawn tone stays near -72 dBFS even without a blind
  input. The small build passes every case.
- `hold_all` counts the epoch updates on normal input that follow a blind
  input, and at the large build these moved skew by 13 units, the whole 1%
  limit, after 15 fs/32, whose windows were all ineligible.
- The offset ramp's first update takes the mean of one window. At DATA_W 14
  with noise at a quarter of full scale that mean scatters by about 1.5 LSB,
  so a start offset within 1.5 LSB of the range edge can touch the clamp and
  set STICKY_MISC.CLAMP_OFF (`cold_offset_range_large`, perf). With signal
  at a multiple of fs/NUM_CH the first update can be far off
  (`cold_offset_range_on_mode`, perf).
- The model takes the lengths of the cross-spectral pass and of weight
  forming from the unit benches, so a change of either needs the model's two
  tables changed with it. A change of MASK did that once, and the large build
  disagreed with the model until the tables followed.
- Not run since the spectral estimator: seeds 2 and 3 of the grid on the RTL,
  the older perf tests beyond those in the table and `hold_all` (converge,
  hold, review and window rewrite runs, the clipping corner of DR-16),
  `make sweep` and `make formal-full`.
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
- The differentiator ripple is 0.699% as half the peak-to-peak spread of
  H(w)/w. The peak relative error, which includes a constant gain error that
  the skew loop absorbs, is 0.701%.
- The uncut swap proof has finished in 2 to 4 minutes in four runs and had
  not finished after 12 minutes in another, so CI relies on `swap_window`
  with `spacing` and the uncut proof runs under `make formal-full`.
- The formal wrappers bind to internal signal names of `tic_coef`,
  `tic_ingest` and `tic_diff`, so a rename breaks the proofs.
