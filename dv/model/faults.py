# Faulty copies of a run's outputs that the check must reject

import numpy as np

from . import frames
from .outputs import rtl_frames

TAIL_CUT = 40
FLIP_EVERY = 8


def corruptions(rtl, number, drops):
    """Faulty versions of one channel's output, each of which the check must reject:
    (name, table, drop counts)."""
    rows = np.flatnonzero(rtl[:, 1] == number)
    spans, _ = frames.split_frames(rtl[rows, 6])
    lengths = [stop - start for start, stop in spans]
    if len(spans) < 3:
        return []
    full = max(lengths)

    # the first whole frame after a short one, else the second frame
    pick = next((i for i in range(1, len(spans)) if lengths[i] == full and lengths[i - 1] < full), 1)
    start, stop = spans[pick]
    middle = rows[(start + stop) // 2]
    result = []

    table = np.delete(rtl, middle, axis=0)
    result.append(("one symbol missing inside a whole frame", table, drops))

    table = np.delete(rtl, rows[start + (stop - start) // 3:start + (stop - start) // 3 + 20], axis=0)
    result.append(("a drop of 20 symbols that resumes before the next frame start", table, drops))

    table = rtl.copy()
    table[rows[start], 6] = 0
    result.append(("a frame start flag lost", table, drops))

    table = np.delete(rtl, rows[start:start + 8], axis=0)
    table[rows[start + 8] - 8, 6] = 1
    result.append(("a frame whose first 8 symbols are dropped", table, drops))

    table = np.insert(rtl, rows[stop - 1] + 1, rtl[rows[start:stop]], axis=0)
    result.append(("a frame delivered twice", table, drops))

    if drops not in (None, "missing"):
        result.append(("DROP_FRAMES one too high", rtl, (drops[0] + 1, drops[1])))
        result.append(("DROP_SYMBOLS one too low", rtl, (drops[0], drops[1] - 1)))
    return result


def cut_tail(rtl, number, truth, beats, prediction, drops):
    """Copy of the output with the end of one frame that the prediction holds whole
    removed, and drop counts raised to match."""
    _, whole_always, _ = prediction
    rows = np.flatnonzero(rtl[:, 1] == number)
    mine = rtl[rows]
    rframes, _ = rtl_frames(truth, beats, mine[:, 2:5], mine[:, 5], mine[:, 6], mine[:, 0])
    for item in rframes:
        if (number, item["frame"]) in whole_always and item["stop"] - item["start"] > 2 * TAIL_CUT:
            table = np.delete(rtl, rows[item["stop"] - TAIL_CUT:item["stop"]], axis=0)
            if drops not in (None, "missing"):
                drops = (drops[0] + 1, drops[1] + TAIL_CUT)
            return table, drops
    return None, drops


def flip_signs(rtl, number, truth, beats, chosen):
    """Copy of the output with the first LLR sign of every eighth symbol of one
    channel's chosen frames flipped, few enough that each frame still aligns."""
    table = rtl.copy()
    rows = np.flatnonzero(table[:, 1] == number)
    mine = table[rows]
    rframes, _ = rtl_frames(truth, beats, mine[:, 2:5], mine[:, 5], mine[:, 6], mine[:, 0])
    for item in rframes:
        if item["frame"] in chosen:
            picked = rows[item["start"]:item["stop"]:FLIP_EVERY]
            table[picked, 2] = -table[picked, 2] - 1
    return table


def flip_model_signs(model, number, chosen):
    """Copy of the model's output with the first LLR sign of every eighth symbol of
    one channel's chosen frames flipped."""
    changed = dict(model)
    llr = model["llr0"].copy()
    rows = np.flatnonzero(model["ch"] == number)
    spans, _ = frames.split_frames(model["sof"][rows])
    for start, stop in spans:
        if int(model["tx_frame"][rows[start]]) in chosen:
            picked = rows[start:stop:FLIP_EVERY]
            llr[picked] = -llr[picked] - 1
    changed["llr0"] = llr
    return changed
