#!/usr/bin/env python3
# Register map test program

import argparse
import os
import random
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, ROOT)

from dv.model import registers  # noqa: E402
from dv.tests.program import write_program  # noqa: E402

FULL = 0xFFFFFFFF
GAP = 4
APPLY_GAP = 24
RESTART_GUARD = 256
BEATS_FROM = 200
# irq follows a write or a refused transfer within three cycles
IRQ_BOUND = 3

IRQ_CHANNEL = 1
IRQ_DISCARD = 2
IRQ_REFUSED = 4

# Global registers: name, address, access, reset value, defined bits
GLOBALS = [
    ("ID", 0x0000, "RO", registers.ID_VALUE, FULL),
    ("BUILD", 0x0004, "RO", None, 0x000FFFFF),
    ("IRQ_STATUS", 0x0008, "W1C", 0, 0x7),
    ("IRQ_ENABLE", 0x000C, "RW", 0, 0x7),
    ("IN_ACCEPTED", 0x0010, "RO", 0, FULL),
    ("IN_DISCARDED", 0x0014, "RO", 0, FULL),
    ("OUT_SYMBOLS", 0x0018, "RO", 0, FULL),
    ("IRQ_CHANNELS0", 0x001C, "RO", 0, FULL),
    ("IRQ_CHANNELS1", 0x0020, "RO", 0, FULL),
]

# Channel registers: name, offset, access, reset value, defined bits
CHANNEL = [
    ("CTRL", 0x00, "RW", 0, 0x7),
    ("MODE", 0x04, "shadow", 0x00003301, FULL),
    ("SPS", 0x08, "shadow", 0x10000000, FULL),
    ("FRAME", 0x0C, "shadow", 0x00200100, FULL),
    ("UW0", 0x10, "shadow", 0xD4F208B8, FULL),
    ("UW1", 0x14, "shadow", 0x7A687E0E, FULL),
    ("TLOOP", 0x18, "shadow", 0x0B50045D, FULL),
    ("CLOOP", 0x1C, "shadow", 0x114C096F, FULL),
    ("ACQ", 0x20, "shadow", 0x00210A51, FULL),
    ("AGC", 0x24, "shadow", 0x00000270, FULL),
    ("THRESH", 0x28, "shadow", 0x000040A0, FULL),
    ("STATUS", 0x40, "RO", 0, FULL),
    ("FREQ", 0x44, "RO", 0, FULL),
    ("NOISE", 0x48, "RO", 0, FULL),
    ("AGC_GAIN", 0x4C, "RO", 0, FULL),
    ("DROP_FRAMES", 0x50, "RO", 0, FULL),
    ("DROP_SYMBOLS", 0x54, "RO", 0, FULL),
    ("SLIPS", 0x58, "RO", 0, FULL),
    ("UW_MISSES", 0x5C, "RO", 0, FULL),
    ("LOSSES", 0x60, "RO", 0, FULL),
    ("SYMBOLS_OUT", 0x64, "RO", 0, FULL),
    ("CH_IRQ_STATUS", 0x68, "W1C", 0, 0x1F),
    ("CH_IRQ_ENABLE", 0x6C, "RW", 0, 0x1F),
]
SHADOWS = [row for row in CHANNEL if row[2] == "shadow"]
CHANNEL_OFFSETS = {row[1] for row in CHANNEL}

# STATUS fields other than RESTART_BUSY, which the test leaves open once a channel has been applied
STATUS_STEADY = 0x0000030B
CTRL_ENABLE = 1
CTRL_RESTART = 2
CTRL_COMMIT = 4
SETS = 4
TAPS = 17


class Program:
    """APB lines with their cycles and the register state that they leave."""

    def __init__(self, build, rng):
        info = registers.BUILDS[build]
        self.num_ch = info["num_ch"]
        self.build_word = registers.build_word(build)
        self.rng = rng
        self.now = 0
        self.lines = []
        self.irq_status = 0
        self.irq_enable = 0
        self.discarded = 0
        self.shadow = {(c, row[0]): row[3] for c in range(self.num_ch) for row in SHADOWS}
        self.enabled = [False] * self.num_ch
        self.ch_irq_enable = [0] * self.num_ch
        self.coef = [[0] * TAPS for _ in range(SETS)]
        self.last_apply = {}

    # Bus
    def comment(self, text):
        self.lines.append(f"# {text}")

    def write(self, addr, data, ok=True, strobe=None, gap=GAP):
        text = f"{self.now} W {addr:04x} {data & FULL:08x} {'ok' if ok else 'err'}"
        self.lines.append(text + (f" {strobe:x}" if strobe is not None else ""))
        self.now += gap
        if not ok:
            self.irq_status |= IRQ_REFUSED

    def read(self, addr, data, ok=True, mask=FULL):
        expected = "-" if data is None else f"{data & FULL:08x}"
        text = f"{self.now} R {addr:04x} {expected} {'ok' if ok else 'err'}"
        self.lines.append(text + (f" {mask:08x}" if mask != FULL else ""))
        self.now += GAP
        if not ok:
            self.irq_status |= IRQ_REFUSED

    def irq(self, level):
        self.lines.append(f"{self.now} IRQ {int(level)}")
        self.now += GAP

    def irq_after(self, level):
        """irq at the other level in the last transfer's access cycle, and at this one
        from three cycles after it."""
        self.lines.append(f"{self.now} IRQ {int(level)} {IRQ_BOUND}")
        self.now += GAP

    def wait_until(self, cycle):
        self.now = max(self.now, cycle)

    # Expected values
    def global_value(self, name):
        values = {"ID": registers.ID_VALUE, "BUILD": self.build_word,
                  "IRQ_STATUS": self.irq_status, "IRQ_ENABLE": self.irq_enable,
                  "IN_ACCEPTED": 0, "IN_DISCARDED": self.discarded, "OUT_SYMBOLS": 0,
                  "IRQ_CHANNELS0": 0, "IRQ_CHANNELS1": 0}
        return values[name]

    def channel_value(self, channel, name):
        if (channel, name) in self.shadow:
            return self.shadow[(channel, name)]
        if name == "CTRL":
            return CTRL_ENABLE if self.enabled[channel] else 0
        if name == "CH_IRQ_ENABLE":
            return self.ch_irq_enable[channel]
        return 0

    def check_global(self, name):
        _, addr, _, _, bits = next(row for row in GLOBALS if row[0] == name)
        self.read(addr, self.global_value(name), mask=bits if name in ("IRQ_STATUS", "IRQ_ENABLE") else FULL)

    def check_channel(self, channel, name):
        _, offset, access, _, bits = next(row for row in CHANNEL if row[0] == name)
        mask = FULL if access == "shadow" or access == "RO" else bits
        if name == "STATUS" and channel in self.last_apply:
            mask = STATUS_STEADY
        self.read(ch_addr(channel, offset), self.channel_value(channel, name), mask=mask)

    def check_everything(self):
        for row in GLOBALS:
            self.check_global(row[0])
        for s in range(SETS):
            for t in range(TAPS):
                self.read(coef_addr(s, t), self.coef[s][t], mask=0xFFFF)
        for channel in range(self.num_ch):
            for row in CHANNEL:
                self.check_channel(channel, row[0])

    # Channel control
    def apply(self, channel, data, at=None):
        """A write that starts a session, refused within the restart guard."""
        if at is not None:
            self.wait_until(at)
        access = self.now + 1
        previous = self.last_apply.get(channel)
        ok = previous is None or access - previous >= RESTART_GUARD
        self.write(ch_addr(channel, 0), data, ok=ok, gap=APPLY_GAP if ok else GAP)
        if ok:
            self.last_apply[channel] = access
            self.enabled[channel] = True
        return access

    def sets_in_use(self):
        return {(self.shadow[(c, "MODE")] >> 4) & 3 for c in range(self.num_ch) if self.enabled[c]}

    def write_coef(self, rrc_set, tap, value):
        ok = rrc_set not in self.sets_in_use()
        self.write(coef_addr(rrc_set, tap), value, ok=ok)
        if ok:
            self.coef[rrc_set][tap] = value & 0xFFFF

    def disable(self, channel):
        self.write(ch_addr(channel, 0), 0)
        self.enabled[channel] = False


def ch_addr(channel, offset):
    return registers.CHANNEL_BASE + registers.CHANNEL_STRIDE * channel + offset


def coef_addr(rrc_set, tap):
    return registers.COEF_BASE + 0x80 * rrc_set + 4 * tap


def pattern(rng):
    return rng.getrandbits(32)


def unmapped_addresses(num_ch, rng):
    """Addresses that the map leaves out, with every kind of gap."""
    addrs = [0x0024, 0x0028, 0x0040, 0x0100, 0x0FFC]
    addrs += [0x0024 + 4 * rng.randrange((0x1000 - 0x24) // 4) for _ in range(4)]
    for s in range(SETS):
        addrs += [registers.COEF_BASE + 0x80 * s + 4 * t for t in (17, 18, 24, 31)]
    addrs += [0x1200, 0x1204, 0x1280, 0x1FFC]
    for channel in range(num_ch):
        for offset in range(0, 0x80, 4):
            if offset not in CHANNEL_OFFSETS:
                addrs.append(ch_addr(channel, offset))
    end = ch_addr(num_ch, 0)
    addrs += [end, end + 0x04, end + 0x40, end + 0x68, end + 0x7C]
    if num_ch < 64:
        addrs += [ch_addr(63, 0x00), ch_addr(63, 0x6C), ch_addr(num_ch + 1, 0x28)]
    addrs += [0x4000, 0x4004, 0x7FFC, 0x8000, 0xC000, 0xFFFC]
    addrs += [end + 4 * rng.randrange((0x10000 - end) // 4) for _ in range(8)]
    return addrs


def slots(num_ch):
    """Beats of disabled channels and of channels beyond the build, all discarded."""
    channels = [0, num_ch, 3, 63] if num_ch < 64 else [0, 63, 17, 40]
    lines = ["0 0 0 0"] * BEATS_FROM
    for index in range(64):
        channel = channels[index % len(channels)]
        lines.append(f"1 {channel} {100 * index - 3000} {-50 * index}")
    return lines


def build_program(build, seed):
    rng = random.Random(seed)
    prog = Program(build, rng)
    num_ch = prog.num_ch

    # Global reset values and irq, before the first beat
    prog.comment("global registers after reset")
    prog.irq(0)
    for row in GLOBALS:
        prog.check_global(row[0])

    # Reset values of every coefficient and every channel register
    prog.comment("coefficient sets and channel registers after reset")
    for s in range(SETS):
        for t in range(TAPS):
            prog.read(coef_addr(s, t), 0)
    for channel in range(num_ch):
        for row in CHANNEL:
            prog.check_channel(channel, row[0])
    prog.wait_until(BEATS_FROM + 200)
    prog.discarded = 64
    prog.irq_status |= IRQ_DISCARD

    # The discards raise DISCARD, and nothing else is pending yet
    prog.comment("discarded beats")
    prog.check_global("IN_DISCARDED")
    prog.check_global("IN_ACCEPTED")
    prog.check_global("IRQ_STATUS")
    prog.irq(0)

    # Unmapped reads return 0 and unmapped writes change nothing
    prog.comment("unmapped addresses")
    for addr in unmapped_addresses(num_ch, rng):
        prog.read(addr, 0, ok=False)
        prog.write(addr, pattern(rng), ok=False)
        prog.read(addr | 2, 0, ok=False)

    # Writes to read-only registers
    prog.comment("read-only registers refuse writes")
    for name, addr, access, _, _ in GLOBALS:
        if access == "RO":
            prog.write(addr, FULL, ok=False)
            prog.write(addr, 0, ok=False)
            prog.check_global(name)
    for channel in range(num_ch):
        for name, offset, access, _, _ in CHANNEL:
            if access == "RO":
                prog.write(ch_addr(channel, offset), pattern(rng), ok=False)
                prog.check_channel(channel, name)
    prog.check_global("IRQ_STATUS")

    # Shadow registers keep every bit, reserved ones included. Distinct values
    # on every channel show up any aliasing between channels.
    prog.comment("shadow registers read back")
    for channel in range(num_ch):
        for name, offset, _, _, _ in SHADOWS:
            value = pattern(rng)
            prog.write(ch_addr(channel, offset) | rng.randrange(4), value)
            prog.shadow[(channel, name)] = value
    for channel in range(num_ch):
        for name, _, _, _, _ in SHADOWS:
            prog.check_channel(channel, name)
    for channel in range(num_ch):
        for name, offset, _, _, _ in SHADOWS:
            for value in (FULL, 0):
                prog.write(ch_addr(channel, offset), value)
                prog.shadow[(channel, name)] = value
                prog.check_channel(channel, name)

    # Coefficients and the read-write enables
    prog.comment("coefficients and interrupt enables read back")
    for s in range(SETS):
        for t in range(TAPS):
            value = pattern(rng)
            prog.write(coef_addr(s, t), value)
            prog.coef[s][t] = value & 0xFFFF
    for s in range(SETS):
        for t in range(TAPS):
            prog.read(coef_addr(s, t), prog.coef[s][t], mask=0xFFFF)
    for channel in range(num_ch):
        value = pattern(rng)
        prog.write(ch_addr(channel, 0x6C), value)
        prog.ch_irq_enable[channel] = value & 0x1F
    for channel in range(num_ch):
        prog.check_channel(channel, "CH_IRQ_ENABLE")
    for value in (FULL, 0x5, 0x2, 0):
        prog.write(0x000C, value)
        prog.irq_enable = value & 0x7
        prog.check_global("IRQ_ENABLE")

    # Writes with a strobe low, on every kind of register
    prog.comment("partial strobes refused")
    ctrl = ch_addr(1, 0x00)
    targets = [ch_addr(0, 0x04), ch_addr(num_ch - 1, 0x28), ctrl, coef_addr(2, 7), 0x000C, 0x0008,
               ch_addr(2, 0x68), ch_addr(3, 0x6C)]
    for addr in targets:
        for strobe in (0x0, 0x1, 0x3, 0x7, 0x8, 0xE, 0xB):
            prog.write(addr, CTRL_ENABLE | 0x100 if addr == ctrl else FULL, ok=False, strobe=strobe)
    for channel in (0, 1, 2, 3, num_ch - 1):
        for row in CHANNEL:
            prog.check_channel(channel, row[0])
    prog.read(coef_addr(2, 7), prog.coef[2][7], mask=0xFFFF)
    prog.check_global("IRQ_ENABLE")

    # IRQ_STATUS: CHANNEL is read only, DISCARD and REFUSED clear on a write of 1
    prog.comment("interrupt status write one to clear")
    prog.check_global("IRQ_STATUS")
    prog.write(0x0008, IRQ_CHANNEL)
    prog.check_global("IRQ_STATUS")
    prog.write(0x0008, IRQ_DISCARD)
    prog.irq_status &= ~IRQ_DISCARD
    prog.check_global("IRQ_STATUS")
    prog.write(0x000C, IRQ_REFUSED)
    prog.irq_enable = IRQ_REFUSED
    prog.irq_after(1)
    prog.write(0x000C, IRQ_DISCARD | IRQ_CHANNEL)
    prog.irq_enable = IRQ_DISCARD | IRQ_CHANNEL
    prog.irq_after(0)
    prog.write(0x000C, IRQ_REFUSED)
    prog.irq_enable = IRQ_REFUSED
    prog.irq_after(1)
    prog.write(0x0008, FULL)
    prog.irq_status = 0
    prog.irq_after(0)
    prog.check_global("IRQ_STATUS")
    prog.read(0x0024, 0, ok=False)
    prog.irq_after(1)
    prog.check_global("IRQ_STATUS")
    prog.write(0x0008, IRQ_REFUSED)
    prog.irq_status = 0
    prog.irq_after(0)
    prog.check_global("IRQ_STATUS")
    prog.write(0x000C, 0)
    prog.irq_enable = 0

    # CH_IRQ_STATUS: a write of 1 never sets a bit
    for channel in range(num_ch):
        prog.write(ch_addr(channel, 0x68), FULL)
        prog.check_channel(channel, "CH_IRQ_STATUS")
    prog.check_global("IRQ_CHANNELS0")
    prog.check_global("IRQ_CHANNELS1")

    # Legal configuration on the channels that are enabled below
    prog.comment("enable, restart and commit with the restart guard")
    for channel in range(4):
        for name, offset, _, reset, _ in SHADOWS:
            prog.write(ch_addr(channel, offset), reset)
            prog.shadow[(channel, name)] = reset
    mode_set2 = 0x00003301 | (2 << 4)
    prog.write(ch_addr(1, 0x04), mode_set2)
    prog.shadow[(1, "MODE")] = mode_set2

    # The guard counts from the access phase of the last apply, so an access at
    # 255 cycles is refused and one at 256 is taken
    start0 = prog.apply(0, CTRL_ENABLE, at=prog.now + 64)
    start2 = prog.apply(2, CTRL_ENABLE)
    prog.check_channel(0, "CTRL")
    prog.check_channel(0, "STATUS")
    prog.apply(0, CTRL_ENABLE | CTRL_RESTART, at=start0 + 100 - 1)
    prog.apply(0, CTRL_ENABLE | CTRL_COMMIT)
    prog.apply(0, CTRL_ENABLE | CTRL_RESTART, at=start0 + RESTART_GUARD - 2)
    prog.apply(2, CTRL_ENABLE | CTRL_RESTART, at=start2 + RESTART_GUARD - 1)
    prog.check_channel(0, "CTRL")
    restart0 = prog.apply(0, CTRL_ENABLE | CTRL_RESTART, at=start0 + RESTART_GUARD + 40)
    prog.check_channel(0, "CTRL")
    prog.apply(0, CTRL_ENABLE | CTRL_COMMIT, at=restart0 + 50)
    prog.apply(0, CTRL_ENABLE | CTRL_COMMIT, at=restart0 + RESTART_GUARD + 8)
    prog.check_channel(0, "CTRL")

    # An enable rise soon after the last apply is refused and leaves ENABLE clear
    prog.apply(3, CTRL_ENABLE)
    prog.disable(3)
    prog.check_channel(3, "CTRL")
    prog.apply(3, CTRL_ENABLE)
    prog.check_channel(3, "CTRL")
    prog.check_channel(3, "STATUS")

    # Coefficient sets that an enabled channel selects refuse writes
    prog.comment("coefficient writes to sets in use")
    prog.apply(1, CTRL_ENABLE, at=prog.now + 8)
    for s, t in ((0, 5), (0, 16), (1, 3), (2, 0), (2, 9), (3, 16)):
        prog.write_coef(s, t, pattern(rng))
        prog.read(coef_addr(s, t), prog.coef[s][t], mask=0xFFFF)
    for channel in (0, 2, 1):
        prog.disable(channel)
        for s, t in ((0, 5), (2, 0)):
            prog.write_coef(s, t, pattern(rng))
            prog.read(coef_addr(s, t), prog.coef[s][t], mask=0xFFFF)

    # Everything once more, so a refused or stray write shows wherever it landed
    prog.comment("every register at the end")
    prog.check_everything()
    prog.write(0x0008, IRQ_REFUSED)
    prog.irq_status = 0
    prog.check_global("IRQ_STATUS")
    prog.irq(0)
    return prog


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the register map test program")
    parser.add_argument("--build", choices=sorted(registers.BUILDS), default="large")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)

    prog = build_program(args.build, args.seed)
    write_program(args.out, slots(prog.num_ch), prog.lines)
    transfers = sum(1 for line in prog.lines if not line.startswith("#"))
    refused = sum(1 for line in prog.lines if line.split()[-1] == "err"
                  or (len(line.split()) == 6 and line.split()[4] == "err"))
    print(f"regs_map: {args.build} build, seed {args.seed}, {transfers} lines, {refused} refused, "
          f"last at cycle {prog.now}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
