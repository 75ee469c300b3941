#!/usr/bin/env python3
# Interrupt timing and write-one-to-clear races

import argparse
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, ROOT)

from dv.model import registers  # noqa: E402
from dv.tests.program import write_program  # noqa: E402

IRQ_STATUS = 0x0008
IRQ_ENABLE = 0x000C
UNMAPPED = 0x0024
DISCARD = 2
REFUSED = 4

# irq follows its cause within one to three cycles
IRQ_BOUND = 3
GAP = 8
# A beat this many cycles or more before the clearing write has set its bit before
# the write, because irq shows the event within three cycles of the beat
CLEARED_BEFORE = -IRQ_BOUND - 1
SWEEP = range(-8, 4)
SWEEP_PERIOD = 200


class Bus:
    def __init__(self):
        self.now = 0
        self.lines = []
        self.beats = []

    def at(self, cycle):
        if cycle < self.now:
            raise ValueError(f"line at cycle {cycle} overlaps the lines before it, up to {self.now}")
        self.now = cycle

    def write(self, addr, data, ok=True):
        """A write whose setup starts at the current cycle on an idle bus; returns its
        access cycle."""
        self.lines.append(f"{self.now} W {addr:04x} {data:08x} {'ok' if ok else 'err'}")
        access = self.now + 1
        self.now += GAP
        return access

    def read(self, addr, expected, ok=True, mask=None):
        text = "-" if expected is None else f"{expected:08x}"
        self.lines.append(f"{self.now} R {addr:04x} {text} {'ok' if ok else 'err'}"
                          + (f" {mask:08x}" if mask is not None else ""))
        access = self.now + 1
        self.now += GAP
        return access

    def irq(self, level):
        self.lines.append(f"{self.now} IRQ {level}")
        self.now += GAP

    def irq_after(self, level, cause=None):
        """irq at the other level in the cause cycle and at this one from three cycles on.
        Without a cause, the last transfer is the cause."""
        line = f"{self.now} IRQ {level} {IRQ_BOUND}"
        if cause is not None:
            line += f" {cause}"
            self.now = max(self.now, cause + IRQ_BOUND)
        self.lines.append(line)
        self.now += GAP

    def irq_seen(self, since):
        self.lines.append(f"{self.now} IRQ_SEEN {since}")
        self.now += GAP

    def discard_beat(self, cycle, channel):
        self.beats.append((cycle, channel))


def build(build_name):
    num_ch = registers.BUILDS[build_name]["num_ch"]
    channel = 5
    outside = num_ch + 1
    bus = Bus()

    # Check that nothing is pending after reset
    bus.at(20)
    bus.irq(0)
    bus.read(IRQ_STATUS, 0, mask=0x7)
    bus.write(IRQ_ENABLE, DISCARD)
    bus.irq(0)

    # Raise irq with a discarded beat
    bus.at(200)
    bus.discard_beat(200, channel)
    bus.irq_after(1, cause=200)
    bus.read(IRQ_STATUS, DISCARD, mask=0x7)

    # Drop irq with the clearing write
    bus.at(300)
    bus.write(IRQ_STATUS, DISCARD)
    bus.irq_after(0)
    bus.read(IRQ_STATUS, 0, mask=0x7)

    # Gate a pending event with enable writes
    bus.at(400)
    bus.write(IRQ_ENABLE, 0)
    bus.irq(0)
    bus.at(500)
    bus.discard_beat(500, outside)
    bus.at(520)
    bus.irq(0)
    bus.read(IRQ_STATUS, DISCARD, mask=0x7)
    bus.write(IRQ_ENABLE, DISCARD)
    bus.irq_after(1)
    bus.write(IRQ_ENABLE, REFUSED)
    bus.irq_after(0)
    bus.write(IRQ_ENABLE, DISCARD | REFUSED)
    bus.irq_after(1)
    bus.write(IRQ_STATUS, DISCARD)
    bus.irq_after(0)

    # Raise irq with a refused transfer and drop it with its clear
    bus.at(700)
    bus.read(UNMAPPED, 0, ok=False)
    bus.irq_after(1)
    bus.read(IRQ_STATUS, REFUSED, mask=0x7)
    bus.write(IRQ_STATUS, REFUSED)
    bus.irq_after(0)
    bus.write(IRQ_ENABLE, DISCARD)
    bus.irq(0)

    # Race a discard against the write of 1 to its bit. Each event must show on irq
    # for at least one cycle whatever the offset, and leaves the bit set from the
    # write's access cycle on.
    start = 1000
    for index, offset in enumerate(SWEEP):
        base = start + SWEEP_PERIOD * index
        bus.at(base)
        access = bus.write(IRQ_STATUS, DISCARD)
        if access != base + 1:
            raise ValueError("the clearing write must start on an idle bus")
        beat = access + offset
        bus.discard_beat(beat, channel if offset % 2 else outside)
        bus.now = max(bus.now, access + 2 * IRQ_BOUND, beat + 2 * IRQ_BOUND)
        bus.irq_seen(beat)
        if offset >= 0:
            bus.read(IRQ_STATUS, DISCARD, mask=0x7)
            bus.irq(1)
        elif offset <= CLEARED_BEFORE:
            bus.read(IRQ_STATUS, 0, mask=0x7)
            bus.irq(0)
        else:
            bus.read(IRQ_STATUS, None)

        # Clear again before the next offset
        bus.write(IRQ_STATUS, DISCARD)
        bus.irq(0)
        bus.read(IRQ_STATUS, 0, mask=0x7)
    cycles = bus.now + 100

    # Place the discarded beats, never two of one channel in consecutive cycles
    slots = ["0 0 0 0"] * cycles
    for cycle, number in sorted(bus.beats):
        if slots[cycle] != "0 0 0 0":
            raise ValueError(f"two beats in cycle {cycle}")
        slots[cycle] = f"1 {number} {cycle % 2000} {-(cycle % 1000)}"
    return slots, bus.lines, len(bus.beats)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the interrupt timing test program")
    parser.add_argument("--build", choices=sorted(registers.BUILDS), default="small")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)

    try:
        slots, lines, beats = build(args.build)
    except ValueError as error:
        print(f"irq_timing: {error}", file=sys.stderr)
        return 2
    write_program(args.out, slots, lines)
    print(f"irq_timing: {args.build} build, {len(lines)} APB lines, {beats} discarded beats, "
          f"{len(slots)} cycles", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
