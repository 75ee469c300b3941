#!/usr/bin/env python3
"""Demapper vectors and expected LLRs from a floating-point max-log model."""
import os
import sys

import numpy as np

SEED = 7
COUNT = 6000
FULL_GAIN_COUNT = 4000
FAINT_COUNT = 60
EXACT_SCALE = 1024
AMP_FRAC = 4
NOISE_SHIFT = 6
ROT_STEPS = 1024
MAX_GAIN = 1.0


def gray(g):
    return g ^ (g >> 1)


def constellation(mod):
    """Points and their bit labels, b0 first."""
    if mod == 0:
        order, bits = 2, 1
    elif mod == 2:
        order, bits = 8, 3
    else:
        order, bits = 4, 2
    points = np.exp(2j * np.pi * np.arange(order) / order)
    labels = np.array([[(gray(g) >> (bits - 1 - b)) & 1 for b in range(bits)] for g in range(order)])
    return points, labels


def max_log(y, mod):
    points, labels = constellation(mod)
    metric = np.real(y * np.conj(points))
    out = np.zeros(3)
    for b in range(labels.shape[1]):
        out[b] = metric[labels[:, b] == 0].max() - metric[labels[:, b] == 1].max()
    return out


def vector(rng, y, mod, rot, amp_field, noise, shift):
    """One row: inputs, rounded LLRs, the LLRs before rounding and the steps per unit of y."""
    amp = amp_field / 2 ** AMP_FRAC
    sigma2 = noise * 2.0 ** NOISE_SHIFT
    y_i = int(np.clip(np.round(y.real), -2048, 2047))
    y_q = int(np.clip(np.round(y.imag), -2048, 2047))
    sof = int(rng.random() < 0.1)
    slip = int(rng.random() < 0.05)
    y_rot = complex(y_i, y_q) * np.exp(-2j * np.pi * rot / ROT_STEPS)
    scaled = 2.0 * amp / sigma2 * max_log(y_rot, mod) / 2.0 ** (shift - 2)
    expect = np.clip(np.floor(scaled + 0.5), -31, 31).astype(int)
    exact = np.round(np.clip(scaled, -32, 32) * EXACT_SCALE).astype(int)
    gain = int(np.round(2.0 * amp / sigma2 / 2.0 ** (shift - 2) * EXACT_SCALE))
    return (y_i, y_q, mod, sof, slip, rot, amp_field, noise, shift, *expect, *exact, gain)


def main():
    out_dir = sys.argv[1]
    rng = np.random.default_rng(SEED)
    rows = []
    for n in range(COUNT):
        mod = int(rng.integers(0, 4))
        amp_field = int(rng.integers(3000, 25000)) if n % 50 else int(rng.integers(1, 65536))
        amp = amp_field / 2 ** AMP_FRAC
        shift = int(rng.integers(0, 4))

        # Pick sigma2 so that one unit of y moves the output by at most MAX_GAIN steps
        gain_floor = 2.0 * amp * 2.0 ** (2 - shift) / MAX_GAIN
        sigma2 = gain_floor * np.exp(rng.uniform(0, np.log(400)))
        noise = int(np.clip(np.round(sigma2 / 2 ** NOISE_SHIFT), 1, 65535))

        # Place a point near the constellation, then add noise
        points, _ = constellation(mod)
        point = points[rng.integers(0, len(points))] * amp
        y = point + (rng.normal() + 1j * rng.normal()) * np.sqrt(noise * 2.0 ** NOISE_SHIFT / 2)
        if n % 97 == 0:
            y = complex(rng.choice([-2048, 2047]), rng.choice([-2048, 2047]))
        rot = int(rng.integers(0, ROT_STEPS)) if n % 5 else 0
        rows.append(vector(rng, y, mod, rot, amp_field, noise, shift))

    # Run small symbols near the full gain, where a bias of a quarter unit in y
    # is close to a quarter step and few LLRs saturate. The noise field is at
    # least one, so only LLR_SHIFT 0 reaches that gain with small symbols.
    print(f"gen: {FULL_GAIN_COUNT} vectors at full gain")
    extra = np.random.default_rng(SEED + 1)
    for n in range(FULL_GAIN_COUNT):
        mod = int(extra.integers(0, 4))
        amp_field = int(extra.integers(96, 192))
        amp = amp_field / 2 ** AMP_FRAC
        shift = 0
        noise = int(np.clip(np.ceil(2.0 * amp * 2.0 ** (2 - shift) / MAX_GAIN / 2 ** NOISE_SHIFT), 1, 65535))
        points, _ = constellation(mod)
        point = points[extra.integers(0, len(points))] * amp
        y = point + (extra.normal() + 1j * extra.normal()) * np.sqrt(noise * 2.0 ** NOISE_SHIFT / 2)
        rows.append(vector(extra, y, mod, int(extra.integers(0, ROT_STEPS)), amp_field, noise, shift))

    # Use a faint amplitude under heavy noise, where 2A / sigma2 underflows the
    # shifter and every LLR must come out as zero
    print(f"gen: {FAINT_COUNT} vectors with a faint amplitude")
    for n in range(FAINT_COUNT):
        mod = int(extra.integers(0, 4))
        y = complex(extra.integers(-2048, 2048), extra.integers(-2048, 2048))
        rows.append(vector(extra, y, mod, int(extra.integers(0, ROT_STEPS)), int(extra.integers(1, 16)),
                           int(extra.integers(30000, 65536)), 3))

    with open(os.path.join(out_dir, "vectors.txt"), "w", encoding="ascii") as handle:
        handle.write(f"{len(rows)} {AMP_FRAC} {NOISE_SHIFT} {EXACT_SCALE}\n")
        for row in rows:
            handle.write(" ".join(str(v) for v in row) + "\n")
    print(f"gen: {len(rows)} demapper vectors, amplitude fraction {AMP_FRAC}, noise shift {NOISE_SHIFT}")


if __name__ == "__main__":
    main()
