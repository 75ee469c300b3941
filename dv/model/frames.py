# Frame alignment against the transmitted truth

import numpy as np

from .scenario import MOD_ORDER
from .wavegen import GRAY

MATCH_FRACTION = 0.75
SEARCH_BACK = 6
SEARCH_AHEAD = 2


def llr_bits(llrs, order):
    width = {2: 1, 4: 2, 8: 3}[order]
    return (np.asarray(llrs)[:, :width] < 0).astype(np.int8)


def bits_to_index(bits, order):
    table = {tuple(row): g for g, row in enumerate(GRAY[order])}
    return np.array([table[tuple(row)] for row in bits], dtype=np.int64)


def truth_bits(truth, frame):
    order = MOD_ORDER[int(truth.frame_mod[frame])]
    return np.array(GRAY[order])[truth.received(frame)]


def split_frames(sof):
    """Start and stop index of each frame; symbols before the first start are returned apart."""
    starts = np.flatnonzero(np.asarray(sof) == 1)
    if len(starts) == 0:
        return [], len(sof)
    stops = np.append(starts[1:], len(sof))
    return list(zip(starts, stops)), int(starts[0])


def align(truth, llrs, mod, first_beat, previous=-1):
    """Transmitted frame whose payload the released frame matches best, or -1."""
    order = MOD_ORDER[int(mod)]
    rx = llr_bits(llrs, order)
    symbol = int(np.searchsorted(truth.centres, first_beat))
    estimate = int(np.searchsorted(truth.frame_start, symbol, side="right")) - 1
    best, best_score = -1, 0.0
    low = max(previous + 1, estimate - SEARCH_BACK, 0)
    high = min(estimate + SEARCH_AHEAD, len(truth.frame_start) - 1)
    for frame in range(low, high + 1):
        if MOD_ORDER[int(truth.frame_mod[frame])] != order:
            continue
        tx = truth_bits(truth, frame)
        length = min(len(tx), len(rx))
        if length == 0:
            continue
        score = float(np.mean(np.all(tx[:length] == rx[:length], axis=1)))
        if score > best_score:
            best, best_score = frame, score
    if best_score < MATCH_FRACTION:
        return -1, best_score
    return best, best_score


def symbol_errors(truth, frame, llrs, mod):
    order = MOD_ORDER[int(mod)]
    rx = llr_bits(llrs, order)
    tx = truth_bits(truth, frame)
    length = min(len(tx), len(rx))
    errors = int(np.sum(np.any(tx[:length] != rx[:length], axis=1)))
    return errors + (len(rx) - length), len(rx)


def shifted_match(truth, llrs, mod, first_beat, shifts=(-2, -1, 1, 2)):
    """Transmitted frame and symbol shift that an unaligned frame matches, as
    (frame, shift, score), or None."""
    order = MOD_ORDER[int(mod)]
    rx = llr_bits(llrs, order)
    symbol = int(np.searchsorted(truth.centres, first_beat))
    estimate = int(np.searchsorted(truth.frame_start, symbol, side="right")) - 1
    table = np.array(GRAY[order])
    best = None
    low = max(estimate - SEARCH_BACK, 0)
    high = min(estimate + SEARCH_AHEAD, len(truth.frame_start) - 1)
    for frame in range(low, high + 1):
        if MOD_ORDER[int(truth.frame_mod[frame])] != order:
            continue
        first = int(truth.frame_start[frame] + truth.frame_uw[frame])
        for shift in shifts:
            low = first + shift
            high = min(low + len(rx), len(truth.symbols))
            if low < 0 or high <= low:
                continue
            tx = table[truth.symbols[low:high]]
            score = float(np.mean(np.all(tx == rx[:high - low], axis=1)))
            if score >= MATCH_FRACTION and (best is None or score > best[2]):
                best = (frame, shift, score)
    return best
