#!/usr/bin/env python3
"""Gardner detector slope and timing jitter per roll-off."""
import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from dv.model import loops, registers  # noqa: E402
from dv.model.receiver import A_REF, gardner_error  # noqa: E402

SYMBOLS = 40000
STEP = 0.02
SLOPE_SEEDS = 4
SEGMENT = 4096
# PSD bins next to DC that stand for the loop's passband
DC_BINS = 8


def detector(rolloff, esn0, offset, seed):
    """Gardner outputs on matched filter outputs at a fixed timing offset in symbols."""
    rng = np.random.default_rng(seed)
    points = np.exp(2j * np.pi * rng.integers(0, 4, SYMBOLS) / 4)
    x = loops._shaped(points, rolloff, offset)
    if esn0 is not None:
        # two samples per symbol and unit symbol energy
        sigma2 = 2 / 10 ** (esn0 / 10)
        x = x + (rng.standard_normal(len(x)) + 1j * rng.standard_normal(len(x))) * math.sqrt(sigma2 / 2)
    on, mid = loops._on_time(loops._matched(x, rolloff))
    return np.array([gardner_error(mid[i + 1], on[i], on[i + 1]) for i in range(len(on) - 1)])


def psd_near_dc(errors):
    errors = errors - errors.mean()
    count = len(errors) // SEGMENT
    window = np.hanning(SEGMENT)
    segments = errors[:count * SEGMENT].reshape(count, SEGMENT) * window
    power = np.mean(np.abs(np.fft.fft(segments, axis=1)) ** 2, axis=0) / np.sum(window ** 2)
    return float(np.mean(power[1:DC_BINS + 1]))


def main(argv=None):
    parser = argparse.ArgumentParser(description="Gardner slope, loop bandwidth and jitter per roll-off")
    parser.add_argument("--rolloff", type=float, nargs="+", default=[0.05, 0.20])
    parser.add_argument("--esn0", type=float, nargs="+", default=[8.22, 10.0, 14.0])
    parser.add_argument("--blt", type=float, nargs="+", default=[0.005, 0.002, 0.001])
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)
    print(f"loop gains from TLOOP at the register default slope {loops.GARDNER_SLOPE}", flush=True)
    print(f"{'roll-off':>8} {'slope':>7} {'BLT set':>8} {'BLT':>8} {'margin':>7} "
          + "".join(f"{f'jitter {esn0:g} dB':>15}" for esn0 in args.esn0), flush=True)
    for rolloff in args.rolloff:
        # measure the slope on noise-free symbols, averaged over a few symbol sequences
        slope = float(np.mean([-(detector(rolloff, None, STEP, seed).mean()
                                 - detector(rolloff, None, -STEP, seed).mean()) / (2 * STEP)
                               for seed in range(args.seed, args.seed + SLOPE_SEEDS)]))
        noise = [psd_near_dc(detector(rolloff, esn0, 0.0, args.seed + 1)) for esn0 in args.esn0]
        for blt in args.blt:
            words = registers.loop_words(blt, 0.002, 1)[0]
            kp = registers.decode_gain(words & 0xFFFF)
            ki = registers.decode_gain(words >> 16)
            bandwidth = loops.noise_bandwidth(kp, ki, slope)
            margin, _ = loops.margins(kp, ki, slope)

            # jitter from the detector noise in the loop passband, in percent of a symbol
            jitter = [100 * math.sqrt(2 * bandwidth * psd) / slope for psd in noise]
            print(f"{rolloff:>8.2f} {slope:>7.4f} {blt:>8.4f} {bandwidth:>8.5f} {margin:>6.1f}d "
                  + "".join(f"{value:>14.2f}%" for value in jitter), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
