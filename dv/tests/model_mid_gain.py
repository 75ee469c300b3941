#!/usr/bin/env python3
# Symbol gain of the model at a block boundary

import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, ROOT)

from dv.model import receiver, registers, scenario, schedule, wavegen  # noqa: E402

# QPSK at roll-off 0.05 and 2.55 samples per symbol, where the acquisition
# step of the symbol gain is about +7 dB
SCENARIO = ("seed 64\ncycles 60000\n"
            "ch 0 mod=qpsk sps=2.55 rolloff=0.05 cfo=-0.008 sto=-100ppm esn0=10 blt_t=0.002 slots=1/2\n")
APPLY_DELAY = 17
FIRST = receiver.ACQUIRED_OUTPUT
BLOCK = receiver.GAIN_BLOCK
MIN_STEP_LOG2 = 0.25


def run(gain_limit):
    """One session of the channel with the symbol gain held to +-gain_limit."""
    scen = scenario.parse(SCENARIO)
    owner = schedule.build(scen)
    program = registers.Program(scen, "large")
    beats = schedule.beat_cycles(owner, 0)
    i, q, _truth = wavegen.generate(scen, 0, beats, scen.seed)
    control = program.controls[0]
    cfg = registers.decode_words(dict(control.words), program.coef_sets)
    start = int(np.searchsorted(beats, control.access + APPLY_DELAY))
    samples = (i.astype(float) + 1j * q.astype(float))[start:]
    saved = receiver.SYMBOL_GAIN_LIMIT
    receiver.SYMBOL_GAIN_LIMIT = gain_limit
    try:
        return receiver.run_session(samples, beats[start:], cfg).trace
    finally:
        receiver.SYMBOL_GAIN_LIMIT = saved


def main():
    failures = []

    # Run once with the symbol gain free and once held at 0
    print("model_mid_gain: running the session with the symbol gain", flush=True)
    free = run(receiver.SYMBOL_GAIN_LIMIT)
    print("model_mid_gain: running the session with the symbol gain held at 0", flush=True)
    flat = run(0.0)
    if len(free["y"]) < FIRST + BLOCK or len(flat["y"]) < FIRST + BLOCK:
        print(f"model_mid_gain: FAIL, fewer than {FIRST + BLOCK} on-time outputs")
        return 1

    # Take the gain of the first acquired block from the on-time outputs
    ratio = np.abs(free["y"][FIRST:FIRST + BLOCK]) / np.maximum(np.abs(flat["y"][FIRST:FIRST + BLOCK]), 1.0)
    step = float(np.log2(np.median(ratio)))
    print(f"model_mid_gain: symbol gain of block {FIRST // BLOCK} is {step:+.3f} log2", flush=True)
    if abs(step) < MIN_STEP_LOG2:
        failures.append(f"gain step {step:+.3f} is too small to tell the blocks apart")

    # Every output up to on-time output FIRST - 1 has a gain of 0
    if not np.array_equal(free["y"][:FIRST], flat["y"][:FIRST]):
        failures.append(f"on-time outputs before {FIRST} differ")

    # The mid output ahead of the block's first on-time output keeps the old gain
    before = (free["mid"][FIRST], flat["mid"][FIRST])
    print(f"model_mid_gain: mid output before on-time output {FIRST}: {before[0]} and {before[1]}", flush=True)
    if np.isnan(before[0]) or before[0] != before[1]:
        failures.append(f"mid output before on-time output {FIRST} is {before[0]}, expected {before[1]}")

    # The mid output after it carries the new gain
    after = (free["mid"][FIRST + 1], flat["mid"][FIRST + 1])
    expected = after[1] * 2.0 ** step
    print(f"model_mid_gain: mid output after on-time output {FIRST}: {after[0]}, expected about {expected:.1f}",
          flush=True)
    if np.isnan(after[0]) or abs(after[0] - expected) > 0.05 * abs(expected) + 2:
        failures.append(f"mid output after on-time output {FIRST} is {after[0]}, expected about {expected:.1f}")

    for failure in failures:
        print(f"model_mid_gain: {failure}")
    print(f"model_mid_gain: {'FAIL' if failures else 'PASS'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
