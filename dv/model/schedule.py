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

    # check the channelizer rule
    same = (owner[1:] == owner[:-1]) & (owner[1:] != IDLE)
    if np.any(same):
        cycle = int(np.flatnonzero(same)[0]) + 1
        raise ScheduleError(f"ch {owner[cycle]} has beats in cycles {cycle - 1} and {cycle}")
    return owner


def beat_cycles(owner, channel):
    return np.flatnonzero(owner == channel)
