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
STEP = 0.01
SLOPE_SEEDS = 4
# Largest drift of a measured slope ratio from the table of the loop gains
RATIO_TOLERANCE = 0.03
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


def slope(rolloff, seed):
    """Gardner slope at A_ref on noise-free QPSK, averaged over a few symbol sequences."""
    return float(np.mean([-(loops.gardner_curve(STEP, rolloff, SYMBOLS, seed + index)
                            - loops.gardner_curve(-STEP, rolloff, SYMBOLS, seed + index)) / (2 * STEP)
                          for index in range(SLOPE_SEEDS)]))


def main(argv=None):
    parser = argparse.ArgumentParser(description="Gardner slope, loop bandwidth and jitter per roll-off")
    parser.add_argument("--rolloff", type=float, nargs="+",
                        default=[point for point, _ in loops.GARDNER_ROLLOFF])
    parser.add_argument("--esn0", type=float, nargs="+", default=[8.22, 10.0, 14.0])
    parser.add_argument("--blt", type=float, nargs="+", default=[0.005, 0.002, 0.001])
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)
    failures = []

    # measure the slope ratio against roll-off 0.20
    print(f"measuring the Gardner slope on {SLOPE_SEEDS} x {SYMBOLS} noise-free QPSK symbols ...", flush=True)
    reference = slope(0.20, args.seed)
    table = dict(loops.GARDNER_ROLLOFF)
    print(f"{'roll-off':>8} {'slope':>7} {'ratio':>7} {'table':>7}", flush=True)
    slopes = {}
    for rolloff in args.rolloff:
        slopes[rolloff] = reference if rolloff == 0.20 else slope(rolloff, args.seed)
        ratio = slopes[rolloff] / reference
        listed = table.get(rolloff)
        print(f"{rolloff:>8.2f} {slopes[rolloff]:>7.4f} {ratio:>7.3f} "
              f"{'-' if listed is None else f'{listed:.3f}':>7}", flush=True)
        if listed is not None and abs(ratio - listed) > RATIO_TOLERANCE * listed:
            failures.append(f"roll-off {rolloff}: ratio {ratio:.3f} against {listed:.3f} in the table")

    # loops from TLOOP at each roll-off, with the measured slope
    print(f"\n{'roll-off':>8} {'BLT set':>8} {'BLT':>8} {'margin':>7} "
          + "".join(f"{f'jitter {esn0:g} dB':>15}" for esn0 in args.esn0), flush=True)
    for rolloff in args.rolloff:
        noise = [psd_near_dc(detector(rolloff, esn0, 0.0, args.seed + 1)) for esn0 in args.esn0]
        for blt in args.blt:
            words = registers.loop_words(blt, 0.002, 1, rolloff)[0]
            kp = registers.decode_gain(words & 0xFFFF)
            ki = registers.decode_gain(words >> 16)
            bandwidth = loops.noise_bandwidth(kp, ki, slopes[rolloff])
            margin, _ = loops.margins(kp, ki, slopes[rolloff])

            # jitter from the detector noise in the loop passband, in percent of a symbol
            jitter = [100 * math.sqrt(2 * bandwidth * psd) / slopes[rolloff] for psd in noise]
            print(f"{rolloff:>8.2f} {blt:>8.4f} {bandwidth:>8.5f} {margin:>6.1f}d "
                  + "".join(f"{value:>14.2f}%" for value in jitter), flush=True)

    if failures:
        print("FAIL: " + "; ".join(failures))
        return 1
    print("PASS: the slope ratios match the table of the loop gains")
    return 0


if __name__ == "__main__":
    sys.exit(main())
