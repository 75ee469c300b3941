# Input slot schedule

import math

import numpy as np

IDLE = -1


class ScheduleError(Exception):
    pass


def _dedicated_cycles(a, b, offset, period):
    cycles = np.arange(period)
    phase = (cycles - offset) % b
    return ((phase + 1) * a // b) > (phase * a // b)


def build(scen, cycles=None):
    """Return the channel of every cycle (IDLE when no beat)."""
    cycles = scen.cycles if cycles is None else cycles
    dedicated = [ch for ch in scen.channels.values() if ch.slots]
    shared = sorted(ch.number for ch in scen.channels.values() if not ch.slots)

    # place dedicated channels on a common period
    period = 1
    for ch in dedicated:
        period = period * ch.slots[1] // math.gcd(period, ch.slots[1])
    if period > 1 << 16:
        raise ScheduleError(f"slot pattern period {period} too long")
    pattern = np.full(period, IDLE, dtype=np.int32)
    for ch in sorted(dedicated, key=lambda c: (c.slots[0] / c.slots[1], c.number), reverse=True):
        a, b = ch.slots
        for offset in range(b):
            mask = _dedicated_cycles(a, b, offset, period)
            if np.any(pattern[mask] != IDLE):
                continue
            pattern[mask] = ch.number
            break
        else:
            raise ScheduleError(f"ch {ch.number}: no free slots for {a}/{b}")

    owner = np.resize(pattern, cycles)

    # share the free cycles round robin
    if shared:
        free = np.flatnonzero(owner == IDLE)
        turn = 0
        previous = IDLE
        count = len(shared)
        for cycle in free:
            if cycle > 0:
                previous = owner[cycle - 1]
            for attempt in range(count):
                candidate = shared[(turn + attempt) % count]
                if candidate != previous:
                    owner[cycle] = candidate
                    turn = (turn + attempt + 1) % count
                    break

    # hold every channel back until the first cycle with traffic
    owner[:scen.start] = IDLE

    # check the channelizer rule
    same = (owner[1:] == owner[:-1]) & (owner[1:] != IDLE)
    if np.any(same):
        cycle = int(np.flatnonzero(same)[0]) + 1
        raise ScheduleError(f"ch {owner[cycle]} has beats in cycles {cycle - 1} and {cycle}")
    return insert_bursts(scen, owner)


def insert_bursts(scen, owner):
    """Break the channelizer rule on purpose. A burst of n beats starts at the
    channel's first beat at or after the event and fills the n - 1 cycles after it
    with beats of the channel, and every later slot moves back by as many cycles.
    The input rule keeps every second beat of the burst, so the channel's next beats
    move into those cycles and their own cycles are left idle. The channel then
    receives the same samples in the same order as without the burst."""
    for event in scen.events:
        length = event.fields.get("burst")
        if length is None:
            continue
        after = np.flatnonzero(owner[event.cycle:] == event.channel)
        if not len(after):
            raise ScheduleError(f"line {event.line}: ch {event.channel} has no beat at or after "
                                f"cycle {event.cycle} to start a burst")
        cycle = event.cycle + int(after[0])
        owner = np.insert(owner, cycle + 1, np.full(length - 1, event.channel, dtype=owner.dtype))
        moved = np.flatnonzero(owner[cycle + length:] == event.channel)[:(length - 1) // 2]
        if len(moved) < (length - 1) // 2:
            raise ScheduleError(f"line {event.line}: ch {event.channel} has too few beats after the burst")
        owner[cycle + length + moved] = IDLE
    return owner


def rule_accepted(owner):
    """True for every beat that the ingress keeps under the input rule: a beat whose
    channel equals that of the beat accepted in the previous cycle is discarded."""
    keep = owner != IDLE
    repeat = np.flatnonzero((owner[1:] == owner[:-1]) & (owner[1:] != IDLE)) + 1
    for cycle in repeat:
        if keep[cycle - 1]:
            keep[cycle] = False
    return keep


def extra_beats(owner):
    """Cycles of the beats that the input rule discards."""
    return np.flatnonzero((owner != IDLE) & ~rule_accepted(owner))


def beat_cycles(owner, channel):
    """Cycles of the channel's beats that pass the input rule."""
    return np.flatnonzero((owner == channel) & rule_accepted(owner))
