#!/usr/bin/env python3
"""Demapper vectors and expected LLRs from a floating-point max-log model."""
import os
import sys

import numpy as np

SEED = 7
COUNT = 6000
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
        sigma2 = noise * 2.0 ** NOISE_SHIFT

        # Place a point near the constellation, then add noise
        points, _ = constellation(mod)
        point = points[rng.integers(0, len(points))] * amp
        y = point + (rng.normal() + 1j * rng.normal()) * np.sqrt(sigma2 / 2)
        if n % 97 == 0:
            y = complex(rng.choice([-2048, 2047]), rng.choice([-2048, 2047]))
        y_i = int(np.clip(np.round(y.real), -2048, 2047))
        y_q = int(np.clip(np.round(y.imag), -2048, 2047))
        rot = int(rng.integers(0, ROT_STEPS)) if n % 5 else 0
        sof = int(rng.random() < 0.1)
        slip = int(rng.random() < 0.05)

        y_rot = complex(y_i, y_q) * np.exp(-2j * np.pi * rot / ROT_STEPS)
        scaled = 2.0 * amp / sigma2 * max_log(y_rot, mod) / 2.0 ** (shift - 2)
        expect = np.clip(np.floor(scaled + 0.5), -31, 31).astype(int)
        rows.append((y_i, y_q, mod, sof, slip, rot, amp_field, noise, shift, *expect))

    with open(os.path.join(out_dir, "vectors.txt"), "w", encoding="ascii") as handle:
        handle.write(f"{len(rows)} {AMP_FRAC} {NOISE_SHIFT}\n")
        for row in rows:
            handle.write(" ".join(str(v) for v in row) + "\n")
    print(f"gen: {len(rows)} demapper vectors, amplitude fraction {AMP_FRAC}, noise shift {NOISE_SHIFT}")


if __name__ == "__main__":
    main()
