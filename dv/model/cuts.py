# Output FIFO cuts under a random TREADY pattern

import numpy as np

from .outputs import load_truth, prefix_reasons, rtl_frames

MASK = 0xFFFFFFFF
FIFO_DEPTH = 16
# Cycles by which a symbol may enter its FIFO before the shortest delay seen at the
# port, which the specification does not state
ENTRY_SPREAD = 6
SEED_MIX = 0x9E3779B9
# Cycles of the pattern drawn past the last output beat
PATTERN_MARGIN = 2000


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


def check_cuts(number, rframes, llrs, m_llr, model_by_frame, truth, rtl_first, prediction):
    """Frames cut by the output FIFOs against the prediction from the TREADY pattern:
    every frame cut in every variant must be cut, every frame whole in every variant
    must arrive whole, and every delivered part must start the model's frame."""
    cut_always, whole_always, _ = prediction
    reasons = prefix_reasons(rframes, llrs, m_llr, model_by_frame, truth)
    got = {f["frame"]: f["stop"] - f["start"] for f in rframes if f["frame"] >= 0}
    cut, whole, open_frames = [], [], []
    for frame, (start, stop) in sorted(model_by_frame.items()):
        if rtl_first is None or frame < rtl_first:
            continue
        short = got.get(frame, 0) < stop - start
        if (number, frame) in cut_always:
            cut.append(frame)
            if not short:
                reasons.append(f"frame {frame} delivered whole, predicted cut")
        elif (number, frame) in whole_always:
            whole.append(frame)
            if short:
                reasons.append(f"frame {frame} cut with {got.get(frame, 0)} of {stop - start} symbols, "
                               f"predicted whole")
        else:
            open_frames.append((frame, short))
    return reasons, {"cut": cut, "whole": len(whole), "open": open_frames}


def predict_cuts(rtl, model, meta, directory):
    """Frames cut in every variant and whole in every variant of the output FIFO
    prediction, fed with the model's symbols and the run's TREADY pattern."""
    delays = []
    for number in sorted({int(k) for k in meta["channels"]}):
        truth, beats = load_truth(directory, number)
        mine = rtl[rtl[:, 1] == number]
        rframes, _ = rtl_frames(truth, beats, mine[:, 2:5], mine[:, 5], mine[:, 6], mine[:, 0])
        select = model["ch"] == number
        m_frame, m_cycle = model["tx_frame"][select], model["cycle"][select]
        starts = {int(m_frame[i]): i for i in np.flatnonzero(model["sof"][select] == 1)}
        for item in rframes:
            if item["frame"] in starts:
                first = starts[item["frame"]]
                length = min(item["stop"] - item["start"], len(m_cycle) - first)
                delays.append(int(np.min(mine[item["start"]:item["start"] + length, 0]
                                         - m_cycle[first:first + length])))
    if not delays:
        raise ValueError("no frame delivered, so no port delay")
    delay = min(delays)

    cycles = int(rtl[:, 0].max()) + 1 if len(rtl) else 0
    ready, divisor_first = match_pattern(int(meta["seed"]), rtl[:, 0], cycles + PATTERN_MARGIN)
    if ready is None:
        raise ValueError("no draw order of the random TREADY pattern is high at every output beat")
    arrivals = [(int(c), int(ch), int(f), bool(s)) for c, ch, f, s in
                zip(model["cycle"], model["ch"], model["tx_frame"], model["sof"])]
    print(f"cuts: TREADY pattern of seed {meta['seed']} matches all {len(rtl)} output beats "
          f"({'divisor' if divisor_first else 'dividend'} drawn first), {int(np.sum(ready[:cycles]))} of "
          f"{cycles} cycles ready, shortest delay from the model's cycle to the port {delay} cycles",
          flush=True)
    return predict(arrivals, ready, range(delay - ENTRY_SPREAD, delay + 1))
