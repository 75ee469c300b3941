#!/usr/bin/env python3
# Counter reads across carries

import argparse
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, ROOT)

from dv.model import registers  # noqa: E402
from dv.tests.program import write_program  # noqa: E402

FIRST_BEAT = 100
# A read may return the count of any cycle from its setup phase to its end, and the
# ingress counts a beat a few cycles after it. A read that mixes halves of two cycles
# across a carry is off by a power of two of at least 16.
COUNT_LAG = 8
# Reads from before to after each carry, at two spacings so that both parities of
# the setup cycle meet it
CARRIES = ((0x100, 2), (0x1000, 2), (0x10000, 2), (0x20000, 3), (0x30000, 2))
READS_EACH_SIDE = 24


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the counter carry test program")
    parser.add_argument("--build", choices=sorted(registers.BUILDS), default="small")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    channels = (2, 3)

    # Send a beat in every cycle on two channels that are never enabled
    last_carry = CARRIES[-1][0]
    cycles = FIRST_BEAT + last_carry + 400
    beat_cycles = np.arange(FIRST_BEAT, cycles - 100)

    def beats_up_to(cycle):
        return int(np.searchsorted(beat_cycles, cycle, side="right"))

    # Read IN_DISCARDED back to back around each carry
    lines = [f"20 R {registers.ADDR_IN_DISCARDED:04x} 00000000 ok"]
    reads = 0
    for carry, spacing in CARRIES:
        crossing = FIRST_BEAT + carry
        setup = crossing - spacing * READS_EACH_SIDE
        for _ in range(2 * READS_EACH_SIDE):
            low = beats_up_to(setup - COUNT_LAG)
            high = beats_up_to(setup + 1)
            lines.append(f"{setup} R {registers.ADDR_IN_DISCARDED:04x} {low:08x}:{high:08x} ok")
            setup += spacing
            reads += 1
        print(f"read_carry: {2 * READS_EACH_SIDE} reads every {spacing} cycles across count "
              f"{carry:#x}", flush=True)
    lines.append(f"{cycles - 50} R {registers.ADDR_IN_DISCARDED:04x} {len(beat_cycles):08x} ok")
    lines.append(f"{cycles - 40} R {registers.ADDR_IN_ACCEPTED:04x} 00000000 ok")

    slots = ["0 0 0 0"] * cycles
    for cycle in beat_cycles:
        slots[cycle] = f"1 {channels[cycle % 2]} {cycle % 4096} {-(cycle % 2048)}"
    write_program(args.out, slots, lines)
    print(f"read_carry: {args.build} build, {reads} reads, {len(beat_cycles)} beats, {cycles} cycles",
          flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
