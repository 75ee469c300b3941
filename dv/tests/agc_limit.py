#!/usr/bin/env python3
# AGC gain at its lower limit

import argparse
import os
import random
import sys
from types import SimpleNamespace

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, ROOT)

from dv.model import registers  # noqa: E402
from dv.tests.program import write_program  # noqa: E402
from dv.model.receiver import AGC_BLOCK, ingress  # noqa: E402

CHANNEL = 0
GAP = 8
APPLY_GAP = 24
APPLY_DELAY = 17

# AGC_TARGET 0xFF puts the target at log2(2048^2) - 255/16, and a clipped input
# needs a gain of about -8.47 to reach it
AGC_TARGET = 0xFF
AGC_SHIFT = 2
GAIN_MIN_STEPS = -512
GAIN_MAX_STEPS = 1024
TOLERANCE = 8

FULL_SCALE = 32767
# At the limit this level still leaves outputs of about 2 LSB, so no block has zero power
LOW_AMPLITUDE = 8192

ENABLE_AT = 40
RESTART_AT = 8200
LEVEL_DROP_AT = 12000
CYCLES = 28000
FIRST_READ = 2600
READ_EVERY = 512


class Bus:
    def __init__(self):
        self.now = 0
        self.lines = []

    def at(self, cycle):
        if cycle < self.now:
            raise ValueError(f"line at cycle {cycle} overlaps the lines before it, up to {self.now}")
        self.now = cycle

    def write(self, addr, data, gap=GAP):
        self.lines.append(f"{self.now} W {addr:04x} {data & 0xFFFFFFFF:08x} ok")
        access = self.now + 1
        self.now += gap
        return access

    def read(self, addr, expected):
        self.lines.append(f"{self.now} R {addr:04x} {expected} ok")
        self.now += GAP


def channel_beats(cycles):
    """Channel 0 on every second cycle, from cycle 2 on."""
    return np.arange(2, cycles, 2)


def waveform(beats, rng, low_amplitude):
    """Random signs on I and Q, at full scale (clipped input) until the level drops."""
    amplitude = np.where(beats < LEVEL_DROP_AT, FULL_SCALE, low_amplitude)
    signs_i = np.array([rng.choice((-1, 1)) for _ in beats])
    signs_q = np.array([rng.choice((-1, 1)) for _ in beats])
    return signs_i * amplitude, signs_q * amplitude


def session_gains(beats, samples_i, samples_q, access):
    """Model gains of the session that an apply with this access cycle starts."""
    start = int(np.searchsorted(beats, access + APPLY_DELAY))
    config = SimpleNamespace(agc_target=AGC_TARGET, agc_shift=AGC_SHIFT)
    samples = samples_i[start:].astype(float) + 1j * samples_q[start:].astype(float)
    _, gains = ingress(samples, config)
    return start, gains


def candidates(beats, start, gains, cycle):
    """Gains in steps of 1/64 that a read at this cycle may return: the block in
    progress, the one already computed for the next block, and the one before."""
    taken = int(np.searchsorted(beats, cycle)) - start
    block = max(taken, 0) // AGC_BLOCK
    if block + 1 >= len(gains):
        raise ValueError(f"read at cycle {cycle} is past the last complete block")
    return [round(g * 64) for g in gains[max(block - 1, 0):block + 2]]


def expected_gain(steps):
    """At the limit the clamp leaves one value. Elsewhere the bound of the specification."""
    if all(s == GAIN_MIN_STEPS for s in steps):
        return f"{GAIN_MIN_STEPS & 0xFFFFFFFF:08x}"
    low = max(min(steps) - TOLERANCE, GAIN_MIN_STEPS) & 0xFFFFFFFF
    high = min(max(steps) + TOLERANCE, GAIN_MAX_STEPS) & 0xFFFFFFFF
    return f"{low:08x}:{high:08x}"


def build(seed, low_amplitude, name):
    rng = random.Random(seed)
    beats = channel_beats(CYCLES)
    samples_i, samples_q = waveform(beats, rng, low_amplitude)
    bus = Bus()
    ctrl = registers.channel_addr(CHANNEL, "CTRL")
    agc = registers.channel_addr(CHANNEL, "AGC")
    gain = registers.channel_addr(CHANNEL, "AGC_GAIN")
    limit_reads = 0
    range_reads = 0

    # Program the AGC target and enable the channel
    bus.write(agc, (AGC_SHIFT << 8) | AGC_TARGET)
    bus.read(agc, f"{(AGC_SHIFT << 8) | AGC_TARGET:08x}")
    bus.at(ENABLE_AT)
    enable_access = bus.write(ctrl, registers.CTRL_ENABLE, gap=APPLY_GAP)

    # Expect 0 before the first update
    bus.read(gain, "00000000")
    start, gains = session_gains(beats, samples_i, samples_q, enable_access)
    print(f"{name}: session 1 from beat {start}, model gains {gains[:6] * 64}", flush=True)

    # Drive the gain to -8 at the acquisition step with clipped input
    cycle = FIRST_READ
    while cycle < RESTART_AT - 2 * GAP:
        bus.at(cycle)
        steps = candidates(beats, start, gains, cycle)
        if not all(s == GAIN_MIN_STEPS for s in steps):
            raise ValueError(f"model gain {steps} at cycle {cycle} is not at the limit")
        bus.read(gain, expected_gain(steps))
        limit_reads += 1
        cycle += READ_EVERY

    # Restart, which returns the gain to 0 until the new session's first update
    bus.at(RESTART_AT)
    restart_access = bus.write(ctrl, registers.CTRL_ENABLE | registers.CTRL_RESTART, gap=APPLY_GAP)
    bus.read(gain, "00000000")
    start, gains = session_gains(beats, samples_i, samples_q, restart_access)
    print(f"{name}: session 2 from beat {start}, model gains {gains[:6] * 64}", flush=True)

    # Read the limit again, and the gain leaving it after the level drops
    cycle = RESTART_AT + 2600
    while cycle < CYCLES - 4 * AGC_BLOCK:
        bus.at(cycle)
        steps = candidates(beats, start, gains, cycle)
        text = expected_gain(steps)
        bus.read(gain, text)
        if ":" in text:
            range_reads += 1
        else:
            limit_reads += 1
        cycle += READ_EVERY
    if limit_reads < 8 or range_reads < 8:
        raise ValueError(f"{limit_reads} reads at the limit and {range_reads} away from it, "
                         "expected at least 8 of each")
    print(f"{name}: {limit_reads} reads at the limit, {range_reads} against the model "
          f"within {TOLERANCE} steps, final model gain {gains[-1] * 64:.0f} steps", flush=True)

    # Fill the slots of channel 0 only
    slots = ["0 0 0 0"] * CYCLES
    for cycle, value_i, value_q in zip(beats, samples_i, samples_q):
        slots[cycle] = f"1 {CHANNEL} {value_i} {value_q}"
    return slots, bus.lines


def main(argv=None, low_amplitude=LOW_AMPLITUDE, name="agc_limit"):
    parser = argparse.ArgumentParser(description=f"Write the {name} test program")
    parser.add_argument("--build", choices=sorted(registers.BUILDS), default="small")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)

    try:
        slots, lines = build(args.seed, low_amplitude, name)
    except ValueError as error:
        print(f"{name}: {error}", file=sys.stderr)
        return 2
    write_program(args.out, slots, lines)
    print(f"{name}: {args.build} build, seed {args.seed}, {len(lines)} APB lines, "
          f"{len(slots)} cycles", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
