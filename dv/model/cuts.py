# Output FIFO cuts under a random TREADY pattern

import numpy as np

MASK = 0xFFFFFFFF
FIFO_DEPTH = 16
# Cycles by which a symbol may enter its FIFO before the shortest delay seen at the
# port, which the specification does not state
ENTRY_SPREAD = 6
SEED_MIX = 0x9E3779B9


def random_ready(seed, cycles, divisor_first):
    """TREADY of the testbench's random pattern for cycles 0 to cycles - 1. The
    pattern draws a level, then a run length from two draws, and the order of those
    two draws is left to the simulator, so both orders can be asked for."""
    state = (SEED_MIX ^ seed) & MASK or 1

    def draw():
        nonlocal state
        state ^= (state << 13) & MASK
        state ^= state >> 17
        state ^= (state << 5) & MASK
        return state

    ready = np.zeros(cycles, dtype=bool)
    run_left, level = 0, True
    for cycle in range(cycles):
        if run_left == 0:
            level = draw() % 2 == 0
            first, second = draw(), draw()
            dividend, select = (second, first) if divisor_first else (first, second)
            run_left = 1 + dividend % (64 if select % 4 == 0 else 4)
        run_left -= 1
        ready[cycle] = level
    return ready


def match_pattern(seed, beat_cycles, cycles):
    """The draw order whose pattern is high in every cycle with an output beat, as
    (pattern, order), or (None, None) when neither is."""
    for divisor_first in (False, True):
        ready = random_ready(seed, cycles, divisor_first)
        if np.all(ready[beat_cycles]):
            return ready, divisor_first
    return None, None


def serve(arrivals, ready, depth, write_first):
    """Delivered symbols per (channel, frame) when the symbols of arrivals (cycle,
    channel, frame, first) enter output FIFOs of the given depth, a full FIFO drops up
    to the next frame start, and a ready cycle takes one symbol from the next channel
    with a waiting symbol in round-robin order."""
    order = sorted(range(len(arrivals)), key=lambda i: arrivals[i][0])
    channels = sorted({item[1] for item in arrivals})
    fifo = {ch: [] for ch in channels}
    cutting = {ch: False for ch in channels}
    delivered = {}
    turn = 0
    index = 0
    cycle = arrivals[order[0]][0] if arrivals else 0

    def write(until):
        nonlocal index
        while index < len(order) and arrivals[order[index]][0] <= until:
            _, ch, frame, first = arrivals[order[index]]
            index += 1
            if first:
                cutting[ch] = False
            if cutting[ch] or len(fifo[ch]) >= depth:
                cutting[ch] = True
                continue
            fifo[ch].append(frame)

    def read():
        nonlocal turn
        if not (cycle < len(ready) and ready[cycle]):
            return
        for step in range(len(channels)):
            ch = channels[(turn + step) % len(channels)]
            if fifo[ch]:
                frame = fifo[ch].pop(0)
                delivered[(ch, frame)] = delivered.get((ch, frame), 0) + 1
                turn = (turn + step + 1) % len(channels)
                return

    while index < len(order) or any(fifo.values()):
        if cycle >= len(ready) and index >= len(order):
            break
        if write_first:
            write(cycle)
            read()
        else:
            read()
            write(cycle)
        cycle += 1
    return delivered


def predict(arrivals, ready, shift_range):
    """Frames cut in every variant and frames whole in every variant, over entry
    shifts and both orders of a write and a read in one cycle."""
    lengths = {}
    for _, ch, frame, _ in arrivals:
        lengths[(ch, frame)] = lengths.get((ch, frame), 0) + 1
    cut_always = set(lengths)
    whole_always = set(lengths)
    for shift in shift_range:
        moved = [(cycle + shift, ch, frame, first) for cycle, ch, frame, first in arrivals]
        for write_first in (True, False):
            delivered = serve(moved, ready, FIFO_DEPTH, write_first)
            cut = {key for key, length in lengths.items() if delivered.get(key, 0) < length}
            cut_always &= cut
            whole_always -= cut
    return cut_always, whole_always, lengths
