# Interrupt checks placed around the model's frame sync events

import numpy as np

from dv.model import registers
from dv.tests import counters

IRQ_STATUS = 0x0008
IRQ_ENABLE = 0x000C
IRQ_CHANNELS0 = 0x001C
IRQ_CHANNELS1 = 0x0020
UNMAPPED = 0x0024

CHANNEL = 1
DISCARD = 2
REFUSED = 4

LOCK = counters.EVENT_LOCK
LOSS = counters.EVENT_LOSS
SLIP = counters.EVENT_SLIP

CTRL = 0x00
STATUS = 0x40
CH_IRQ_ENABLE = 0x6C

GAP = 8
# irq follows a write or a refused transfer within three cycles
IRQ_BOUND = 3
# The RTL may lock up to two frames away from the model
LOCK_MARGIN_FRAMES = 3
# The refined carrier handover reaches phase tracking two frames after the
# first unique word found in LOCK, where the direct one did
HANDOVER_FRAMES = 2
EVENT_MARGIN = 2000
RESET_LENGTH = 16


class Lines:
    def __init__(self):
        self.lines = []
        self.now = 0

    def at(self, cycle):
        if cycle < self.now:
            raise ValueError(f"check at cycle {cycle} overlaps the checks before it, up to {self.now}")
        self.now = cycle

    def read(self, addr, value, ok=True, mask=None):
        data = "-" if value is None else f"{value:08x}"
        self.lines.append(f"{self.now} R {addr:04x} {data} {'ok' if ok else 'err'}"
                          + (f" {mask:08x}" if mask is not None else ""))
        self.now += GAP

    def write(self, addr, value):
        self.lines.append(f"{self.now} W {addr:04x} {value:08x} ok")
        self.now += GAP

    def irq(self, level):
        self.lines.append(f"{self.now} IRQ {level}")
        self.now += GAP

    def irq_after(self, level):
        """irq at the other level in the last transfer's access cycle, and at this one
        from three cycles after it."""
        self.lines.append(f"{self.now} IRQ {level} {IRQ_BOUND}")
        self.now += GAP


def event_cycles(run, number):
    beats = run["beats"][number]
    found = {}
    for session in run["sessions"][number]:
        for event in session.events:
            found.setdefault(event[0], []).append(int(beats[session.start + event[2]]))
    return found


def checks(run):
    if len(run["scen"].channels) != 1:
        raise ValueError("the scenario must have one channel")
    number = next(iter(run["scen"].channels))
    ch = run["scen"].channels[number]
    beats = run["beats"][number]
    sessions = run["sessions"][number]
    frame_cycles = ch.frame * ch.sps * (beats[-1] - beats[0]) / (len(beats) - 1)
    events = event_cycles(run, number)
    locks, slips, losses = events.get("lock", []), events.get("slip", []), events.get("unlock", [])
    if len(locks) != 2 or len(slips) != 1 or len(losses) != 1 or len(events.get("miss", [])) != 1:
        raise ValueError(f"the scenario must give two locks, one slip and one loss with one miss, "
                         f"the model gives {events}")
    off = [c for c in run["program"].controls if c.channel == number and c.kind == "disable"]
    if len(off) != 1:
        raise ValueError("the scenario must switch the channel off once")
    off_cycle = off[0].access
    reset_at = run["reset_at"]
    if reset_at is None:
        raise ValueError("pass --reset-at with the testbench reset cycle")

    def ch_addr(offset):
        return registers.CHANNEL_BASE + registers.CHANNEL_STRIDE * number + offset

    def discarded_before(cycle):
        inside = np.zeros(len(beats), dtype=bool)
        for session in sessions:
            inside[session.start:session.stop] = True
        return bool(np.any(~inside & (beats < cycle)))

    def settle(cycle):
        return cycle + LOCK_MARGIN_FRAMES * frame_cycles

    out = Lines()

    # Enable the channel's events before the first lock
    out.at(int(locks[0] - frame_cycles))
    discard = DISCARD if discarded_before(out.now - 100) else 0
    out.write(ch_addr(CH_IRQ_ENABLE), 0xF)
    out.write(IRQ_ENABLE, CHANNEL)
    out.read(ch_addr(counters.CH_IRQ_STATUS), 0)
    out.read(IRQ_CHANNELS0 + 4 * (number // 32), 0)
    out.read(IRQ_STATUS, discard, mask=0x7)
    out.irq(0)

    # LOCK, with both enables gating irq and with CHANNEL read only
    out.at(int(settle(locks[0]) + HANDOVER_FRAMES * frame_cycles))
    if out.now > slips[0] - EVENT_MARGIN:
        raise ValueError("the slip comes too soon after the first lock")
    out.read(ch_addr(counters.CH_IRQ_STATUS), LOCK, mask=0xF)
    out.read(IRQ_CHANNELS0 + 4 * (number // 32), 1 << (number % 32))
    out.read(IRQ_CHANNELS1 - 4 * (number // 32), 0)
    out.read(IRQ_STATUS, CHANNEL | discard, mask=0x7)
    out.read(ch_addr(STATUS), 0x202, mask=0x303)
    out.irq(1)
    out.write(ch_addr(CH_IRQ_ENABLE), 0xE)
    out.irq_after(0)
    out.read(IRQ_CHANNELS0 + 4 * (number // 32), 0)
    out.read(IRQ_STATUS, discard, mask=0x7)
    out.read(ch_addr(counters.CH_IRQ_STATUS), LOCK, mask=0xF)
    out.write(ch_addr(CH_IRQ_ENABLE), 0xF)
    out.irq_after(1)
    out.write(IRQ_ENABLE, REFUSED)
    out.irq_after(0)
    out.read(IRQ_STATUS, CHANNEL | discard, mask=0x7)
    out.write(IRQ_ENABLE, CHANNEL)
    out.irq_after(1)
    out.write(IRQ_STATUS, CHANNEL)
    out.read(IRQ_STATUS, CHANNEL | discard, mask=0x7)
    out.irq(1)
    out.write(IRQ_STATUS, DISCARD)
    out.read(IRQ_STATUS, CHANNEL, mask=0x7)
    out.write(ch_addr(counters.CH_IRQ_STATUS), 0xE)
    out.read(ch_addr(counters.CH_IRQ_STATUS), LOCK, mask=0xF)
    out.write(ch_addr(counters.CH_IRQ_STATUS), LOCK)
    out.irq_after(0)
    out.read(ch_addr(counters.CH_IRQ_STATUS), 0, mask=0xF)
    out.read(IRQ_CHANNELS0 + 4 * (number // 32), 0)
    out.read(IRQ_STATUS, 0, mask=0x7)
    for offset in (counters.SLIPS, counters.UW_MISSES, counters.LOSSES):
        out.read(ch_addr(offset), 0)

    # SLIP
    out.at(int(slips[0] + EVENT_MARGIN))
    if out.now > losses[0] - EVENT_MARGIN:
        raise ValueError("the loss comes too soon after the slip")
    out.read(ch_addr(counters.CH_IRQ_STATUS), SLIP, mask=0xF)
    out.irq(1)
    out.read(IRQ_CHANNELS0 + 4 * (number // 32), 1 << (number % 32))
    out.read(ch_addr(counters.SLIPS), 1)
    out.read(ch_addr(counters.UW_MISSES), 0)
    out.read(ch_addr(counters.LOSSES), 0)
    out.write(ch_addr(counters.CH_IRQ_STATUS), SLIP)
    out.irq_after(0)
    out.read(ch_addr(counters.CH_IRQ_STATUS), 0, mask=0xF)

    # LOSS after the one miss that MISS_LIMIT allows
    out.at(int(losses[0] + EVENT_MARGIN))
    if out.now > locks[1] - EVENT_MARGIN:
        raise ValueError("the second lock comes too soon after the loss")
    out.read(ch_addr(counters.CH_IRQ_STATUS), LOSS, mask=0xF)
    out.irq(1)
    out.read(ch_addr(counters.LOSSES), 1)
    out.read(ch_addr(counters.UW_MISSES), 1)
    out.read(ch_addr(counters.SLIPS), 1)
    out.write(ch_addr(counters.CH_IRQ_STATUS), LOSS)
    out.irq_after(0)

    # LOCK again
    out.at(int(settle(locks[1])))
    if out.now > off_cycle - 2 * EVENT_MARGIN:
        raise ValueError("the channel is switched off too soon after the second lock")
    out.read(ch_addr(counters.CH_IRQ_STATUS), LOCK, mask=0xF)
    out.irq(1)
    out.write(ch_addr(counters.CH_IRQ_STATUS), 0xF)
    out.irq_after(0)
    out.read(ch_addr(counters.CH_IRQ_STATUS), 0, mask=0xF)

    # DISCARD from the beats of the disabled channel, set again while they last
    out.at(off_cycle - EVENT_MARGIN)
    out.write(IRQ_STATUS, 0x7)
    out.read(IRQ_STATUS, 0, mask=0x7)
    out.write(IRQ_ENABLE, CHANNEL | DISCARD)
    out.irq(0)
    out.at(off_cycle + EVENT_MARGIN)
    out.read(IRQ_STATUS, DISCARD, mask=0x7)
    out.irq(1)
    out.write(IRQ_STATUS, DISCARD)
    out.read(IRQ_STATUS, DISCARD, mask=0x7)
    out.at(run["scen"].cycles + 200)
    out.write(IRQ_STATUS, DISCARD)
    out.irq_after(0)
    out.read(IRQ_STATUS, 0, mask=0x7)

    # REFUSED from an unmapped read
    out.read(UNMAPPED, 0, ok=False)
    out.read(IRQ_STATUS, REFUSED, mask=0x7)
    out.irq(0)
    out.write(IRQ_ENABLE, REFUSED)
    out.irq_after(1)
    out.write(IRQ_STATUS, REFUSED)
    out.irq_after(0)
    out.read(IRQ_STATUS, 0, mask=0x7)

    # Counters once the output has drained, without the event bits cleared above
    out.at(max(run["last_line"], run["scen"].cycles) + counters.READ_DELAY)
    for line in counters.counter_lines(run, out.now, status=False):
        out.lines.append(line)
        out.now = int(line.split()[0]) + GAP
    out.read(ch_addr(CTRL), 0, mask=0x7)

    # irq high going into reset, and every register cleared after it
    out.at(reset_at - EVENT_MARGIN)
    out.read(UNMAPPED, 0, ok=False)
    out.irq_after(1)
    if out.now > reset_at - 100:
        raise ValueError("checks run into the reset")
    out.at(reset_at + RESET_LENGTH)
    out.irq(0)
    out.read(IRQ_STATUS, 0)
    out.read(IRQ_ENABLE, 0)
    out.read(IRQ_CHANNELS0, 0)
    out.read(IRQ_CHANNELS1, 0)
    out.read(ch_addr(counters.CH_IRQ_STATUS), 0)
    out.read(ch_addr(CH_IRQ_ENABLE), 0)
    for offset in (counters.SLIPS, counters.UW_MISSES, counters.LOSSES, counters.SYMBOLS_OUT,
                   counters.DROP_FRAMES, counters.DROP_SYMBOLS):
        out.read(ch_addr(offset), 0)
    out.read(registers.ADDR_OUT_SYMBOLS, 0)
    out.read(registers.ADDR_IN_ACCEPTED, 0)
    out.irq(0)
    return out.lines
