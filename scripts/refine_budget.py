#!/usr/bin/env python3
"""Wrong-turn rate of the carrier refinement at the limits of its range."""
import argparse
import math
import sys

import numpy as np

# Largest FRAME_LEN with the refinement, per UW_LEN, for BPSK and QPSK and for 8PSK
LIMITS = {
    16: (0, 200),
    20: (0, 272),
    24: (160, 360),
    28: (208, 456),
    32: (256, 560),
    36: (304, 664),
    40: (352, 776),
    44: (408, 904),
    48: (464, 1024),
    52: (520, 1160),
    56: (584, 1296),
    60: (648, 1432),
    64: (720, 1576),
}
# Es/N0 in dB at which each row of LIMITS is judged
ROW_ESN0 = (6.0, 13.0)
# Largest wrong-turn rate allowed at a limit
WRONG_BOUND = 0.006
# Verification threshold at its reset value
VERIFY_TH = 64
# Frequency error that the acquisition gear pulls in for QPSK at 6 dB
PULL_IN = 0.0004
# Bound on the quarter estimate of a sign of a wrong turn, in cycles per frame
DRIFT_BOUND = 0.75


def leading8(value):
    drop = max(int(value).bit_length() - 8, 0)
    return (int(value) >> drop) << drop


def unique_word(rng, length, esn0, phase):
    """Found test, quarter estimate and phase of one unique word per trial."""
    trials = phase.shape[0]
    sigma = math.sqrt(10 ** (-esn0 / 10) / 2)
    pattern = rng.choice([-1.0, 1.0], length)
    noise = rng.standard_normal((trials, length)) + 1j * rng.standard_normal((trials, length))
    y = pattern * np.exp(2j * math.pi * phase) + sigma * noise
    quarters = (y * pattern).reshape(trials, 4, length // 4).sum(axis=2)
    whole = quarters.sum(axis=1)
    power = (np.abs(y) ** 2).sum(axis=1)
    found = np.abs(whole) ** 2 >= VERIFY_TH * power * length / 256
    product = (quarters[:, 1:] * np.conj(quarters[:, :-1])).sum(axis=1)
    estimate = np.angle(product) / (2 * math.pi * length / 4)
    return found, estimate, np.angle(whole) / (2 * math.pi)


def refine(rng, trials, esn0, length, frame, offset=0.015):
    """Error left by VERIFY and by the refinement, with the carrier held between the words."""
    offsets = rng.uniform(-offset, offset, trials)
    start = rng.uniform(0, 1, trials)
    taps = np.arange(length) - (length - 1) / 2
    found1, first, phase1 = unique_word(rng, length, esn0, start[:, None] + offsets[:, None] * taps)
    # the VERIFY step leaves the phase at the centre of its word off by the
    # error of its own phase estimate
    error = offsets - first
    slant = (phase1 - start + 0.5) % 1.0 - 0.5
    found2, second, phase2 = unique_word(rng, length, esn0, error[:, None] * (frame + taps) - slant[:, None])
    found3, third, _ = unique_word(rng, length, esn0, error[:, None] * (2 * frame + taps) - slant[:, None])
    turns = np.floor(frame * (second + third) / 3 - phase2 + 0.5)
    left = error - (phase2 + turns) / leading8(frame)
    kept = found1 & found2 & found3
    return error[kept], left[kept]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--trials", type=int, default=50000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    failures = 0

    # check every limit at the Es/N0 of its row
    for row, esn0 in enumerate(ROW_ESN0):
        for length, limits in LIMITS.items():
            frame = limits[row]
            if frame == 0:
                continue
            _, left = refine(rng, args.trials, esn0, length, frame)
            wrong = np.mean(np.abs(left) > 1 / (2 * frame))
            verdict = "ok" if wrong <= WRONG_BOUND else "FAIL"
            failures += wrong > WRONG_BOUND
            print(f"Es/N0 {esn0:4.1f} dB UW_LEN {length:2d} FRAME_LEN {frame:4d}: "
                  f"{wrong * 100:5.2f}% wrong turns {verdict}", flush=True)

    # report the settings quoted with the budget
    for esn0, length, frame in ((6.0, 32, 256), (4.3, 32, 256), (6.0, 16, 128), (6.0, 32, 512)):
        error, left = refine(rng, args.trials, esn0, length, frame)
        wrong = np.mean(np.abs(left) > 1 / (2 * frame))
        magnitude = np.abs(left[np.abs(left) <= 1 / (2 * frame)])
        print(f"Es/N0 {esn0:4.1f} dB UW_LEN {length:2d} FRAME_LEN {frame:4d}: "
              f"VERIFY rms {np.sqrt(np.mean(error ** 2)):.5f}, {wrong * 100:5.2f}% wrong turns, "
              f"right turns p90 {np.percentile(magnitude, 90):.6f} p99 {np.percentile(magnitude, 99):.6f}",
              flush=True)

    # report the direct handover, VERIFY error beyond the pull-in range
    for length in (16, 32, 64):
        error, _ = refine(rng, args.trials, 6.0, length, 128)
        print(f"Es/N0  6.0 dB UW_LEN {length:2d}: VERIFY error above {PULL_IN} in "
              f"{np.mean(np.abs(error) > PULL_IN) * 100:4.1f}% of trials", flush=True)

    # report how often a channel with the right turn count looks like a wrong
    # turn, at the Es/N0 of each modulation's SER 1e-2 point and of the budget
    for esn0, length, frame in ((4.32, 24, 160), (4.32, 32, 256), (4.32, 64, 720), (6.0, 32, 256),
                                (8.22, 32, 256), (13.55, 32, 560), (13.55, 16, 200)):
        found, estimate, _ = unique_word(rng, length, esn0, np.zeros((4 * args.trials, length)))
        bound = DRIFT_BOUND / leading8(frame)
        above = np.mean(estimate[found] > bound)
        print(f"Es/N0 {esn0:5.2f} dB UW_LEN {length:2d} FRAME_LEN {frame:4d}: quarter estimate above "
              f"{DRIFT_BOUND}/L8 in {above * 100:.3f}% of unique words, three in a row with one "
              f"sign {2 * above ** 3:.1e}", flush=True)

    if failures:
        print(f"refine_budget: {failures} limits above {WRONG_BOUND * 100:.1f}% wrong turns")
        return 1
    print("refine_budget: every limit within the bound")
    return 0


if __name__ == "__main__":
    sys.exit(main())
