#!/usr/bin/env python3
"""Largest interleaving spur of captured int16 output samples, as one SPUR or ERROR line."""

import argparse
import sys

import numpy as np

FULL_SCALE = 32768.0
MAIN_LOBE = 4


def blackman_harris(n):
    a = (0.35875, 0.48829, 0.14128, 0.01168)
    k = np.arange(n) * 2.0 * np.pi / n
    return a[0] - a[1] * np.cos(k) + a[2] * np.cos(2 * k) - a[3] * np.cos(3 * k)


def line_amplitude(power, scale, bin_index):
    # the main lobe is summed, so the estimate does not depend on where the line falls in its bin
    lo = max(bin_index - MAIN_LOBE, 1)
    hi = min(bin_index + MAIN_LOBE, len(power) - 2)
    if hi < lo:
        return 0.0
    return 2.0 * np.sqrt(power[lo:hi + 1].sum() / scale)


def fold(freq):
    freq = freq % 1.0
    return 1.0 - freq if freq > 0.5 else freq


def analyse(block, num_ch, f0, window):
    n = len(block)
    w = blackman_harris(n) if window == "bh4" else np.ones(n)
    spectrum = np.fft.rfft(block * w)
    power = np.abs(spectrum) ** 2
    scale = n * np.sum(w * w)

    if f0 is None:
        search = power.copy()
        search[: MAIN_LOBE + 1] = 0.0
        tone_bin = int(np.argmax(search))
        f0 = tone_bin / n
    tone_bin = int(round(f0 * n))
    tone = line_amplitude(power, scale, tone_bin)

    worst = None
    for k in range(num_ch):
        candidates = [("offset", k / num_ch)]
        if k > 0:
            candidates.append(("image", k / num_ch + f0))
            candidates.append(("image", k / num_ch - f0))
        for kind, freq in candidates:
            f = fold(freq)
            b = int(round(f * n))
            if b <= MAIN_LOBE or abs(b - tone_bin) <= 2 * MAIN_LOBE:
                continue
            amp = line_amplitude(power, scale, b)
            level = 20.0 * np.log10(max(amp, 1e-12) / FULL_SCALE)
            if worst is None or level > worst[0]:
                worst = (level, f, kind, k)
    return worst, 20.0 * np.log10(max(tone, 1e-12) / FULL_SCALE), f0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("capture")
    parser.add_argument("--num-ch", type=int, required=True)
    parser.add_argument("--f0", type=float, default=None, help="tone frequency in units of fs")
    parser.add_argument("--block", type=int, default=0, help="samples per FFT block, 0 for all")
    parser.add_argument("--window", choices=("bh4", "rect"), default="bh4")
    args = parser.parse_args()

    try:
        data = np.fromfile(args.capture, dtype="<i2").astype(np.float64)
    except OSError as err:
        print(f"ERROR cannot read {args.capture}: {err}")
        return 1
    block = args.block if args.block > 0 else len(data)
    if block < 1024 or len(data) < block:
        print(f"ERROR capture holds {len(data)} samples, need at least {max(block, 1024)}")
        return 1

    results = []
    tone_level = None
    for start in range(0, len(data) - block + 1, block):
        worst, tone_level, _ = analyse(data[start:start + block], args.num_ch, args.f0, args.window)
        if worst is None:
            print("ERROR no spur position outside the tone's main lobe")
            return 1
        results.append(worst)

    overall = max(results, key=lambda r: r[0])
    per_block = ",".join(f"{r[0]:.2f}" for r in results)
    print(
        f"SPUR worst_dbfs={overall[0]:.2f} freq={overall[1]:.6f} kind={overall[2]} k={overall[3]} "
        f"tone_dbfs={tone_level:.2f} blocks={len(results)} per_block={per_block}"
    )
    return 0


if __name__ == "__main__":
    sys.exit(main())
