# Input rule event, interrupt and discard count

import numpy as np

from dv.model import registers, schedule
from dv.tests import counters
from dv.tests.irq_checks import CHANNEL, DISCARD, GAP, IRQ_CHANNELS0, IRQ_ENABLE, IRQ_STATUS, Lines

CH_IRQ_ENABLE = 0x6C
SPACING = 0x10

# Checks start this long before a burst and after its last beat
LEAD = 1000
SETTLE = 64


def addr(channel, offset):
    return registers.CHANNEL_BASE + registers.CHANNEL_STRIDE * channel + offset


def discarded_before(run, owner, cycle):
    """Beats discarded up to the cycle: every beat sent less every beat of a session."""
    sent = int(np.sum(owner[:cycle] >= 0))
    kept = 0
    for number, sessions in run["sessions"].items():
        beats = run["beats"][number]
        for session in sessions:
            kept += int(np.sum(beats[session.start:session.stop] < cycle))
    return sent - kept


def checks(run):
    owner = schedule.build(run["scen"])
    extra = schedule.extra_beats(owner)
    if not len(extra):
        raise ValueError("the scenario has no burst that breaks the input rule")
    offenders = sorted({int(owner[cycle]) for cycle in extra})
    watched = int(owner[extra[0]])
    watched_extra = [int(cycle) for cycle in extra if owner[cycle] == watched]
    if len(watched_extra) < 2:
        raise ValueError(f"ch {watched} needs two bursts, for the event set again after its clear")
    second = next(cycle for cycle in watched_extra if cycle > watched_extra[0] + 2 * LEAD)
    for cycle in extra:
        if owner[cycle] != watched and any(abs(int(cycle) - mine) < 2 * LEAD for mine in (watched_extra[0], second)):
            raise ValueError(f"a burst of ch {owner[cycle]} in cycle {cycle} falls inside the checks of ch {watched}")
    ch_irq = counters.CH_IRQ_STATUS
    channels_addr = IRQ_CHANNELS0 + 4 * (watched // 32)
    out = Lines()

    # Only the watched channel's input rule event drives irq
    out.at(watched_extra[0] - LEAD)
    before = discarded_before(run, owner, out.now)
    out.write(addr(watched, CH_IRQ_ENABLE), SPACING)
    out.write(IRQ_ENABLE, CHANNEL)
    out.write(IRQ_STATUS, DISCARD)
    out.read(IRQ_STATUS, 0, mask=DISCARD)
    out.read(addr(watched, ch_irq), 0, mask=SPACING)
    out.read(registers.ADDR_IN_DISCARDED, before)
    out.irq(0)

    # First burst: event, channel summary, discard flag and count
    cause = watched_extra[0]
    out.at(cause + SETTLE)
    out.lines.append(f"{out.now} IRQ 1 3 {cause}")
    out.now += GAP
    out.read(addr(watched, ch_irq), SPACING, mask=SPACING)
    out.read(channels_addr, 1 << (watched % 32))
    out.read(IRQ_STATUS, CHANNEL | DISCARD, mask=CHANNEL | DISCARD)
    out.read(registers.ADDR_IN_DISCARDED, discarded_before(run, owner, out.now))

    # Clear the event, which drops irq
    out.write(addr(watched, ch_irq), SPACING)
    out.irq_after(0)
    out.read(addr(watched, ch_irq), 0, mask=SPACING)
    out.read(channels_addr, 0)

    # Second burst sets the event again
    out.at(second - LEAD)
    out.irq(0)
    out.at(second + SETTLE)
    out.lines.append(f"{out.now} IRQ 1 3 {second}")
    out.now += GAP
    out.read(addr(watched, ch_irq), SPACING, mask=SPACING)

    # Every channel's event bit once all bursts have passed
    out.at(int(extra[-1]) + SETTLE + GAP)
    for number in sorted(run["sessions"]):
        expected = SPACING if number in offenders else 0
        out.read(addr(number, ch_irq), expected, mask=SPACING)
    return out.lines
