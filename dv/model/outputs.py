# RTL and model outputs of a run, split into frames

import math
import os

import numpy as np

from . import frames, theory
from .scenario import MOD_ORDER
from .wavegen import Truth

THEORY_MARGIN_DB = 0.5
PREFIX_SLACK = 2
PREFIX_FRACTION = 0.01


def load_truth(directory, number):
    with np.load(os.path.join(directory, "truth.npz")) as data:
        fields = {name: data[f"{name}_{number}"] for name in
                  ("symbols", "orders", "centres", "frame_start", "frame_uw", "frame_len",
                   "frame_mod", "esn0", "jumps")}
        beats = data[f"beats_{number}"]
    return Truth(channel=number, carrier=None, **fields), beats


def load_model(directory):
    with np.load(os.path.join(directory, "model.npz")) as data:
        columns = [str(c) for c in data["columns"]]
        table = data["table"]
    return {name: table[:, i] for i, name in enumerate(columns)}


def read_rtl(path):
    rows = []
    problems = []
    with open(path) as handle:
        for lineno, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                values = [int(f) for f in fields]
            except ValueError:
                problems.append(f"out.txt line {lineno}: not decimal: {line.strip()!r}")
                continue
            if len(values) != 8:
                problems.append(f"out.txt line {lineno}: {len(values)} fields, expected 8")
                continue
            cycle, ch, l0, l1, l2, mod, sof, slip = values
            if not all(-32 <= v <= 31 for v in (l0, l1, l2)) or mod not in (0, 1, 2, 3) \
                    or sof not in (0, 1) or slip not in (0, 1) or ch < 0:
                problems.append(f"out.txt line {lineno}: field out of range: {line.strip()!r}")
                continue
            rows.append(values)
    table = np.array(rows, dtype=np.int64).reshape(-1, 8)
    return table, problems


def read_apb_reads(directory):
    """Every read that the testbench logged in apb_reads.txt, as (line, cycle, address,
    data, PSLVERR)."""
    rows = []
    with open(os.path.join(directory, "apb_reads.txt")) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 5:
                raise ValueError(f"apb_reads.txt: bad line {line.strip()!r}")
            rows.append((int(fields[0]), int(fields[1]), int(fields[2], 16), int(fields[3], 16),
                         int(fields[4])))
    return rows


def frame_esn0(truth, frame):
    centre = truth.centres[min(truth.frame_start[frame], len(truth.centres) - 1)]
    return float(truth.esn0[min(int(centre), len(truth.esn0) - 1)])


def used_fields(mod):
    return {2: 1, 4: 2, 8: 3}[MOD_ORDER[int(mod)]]


def error_bound(symbols, order, esn0):
    """Symbol errors allowed in a span by the specification's bound on theory."""
    expected = symbols * theory.ser(order, esn0 - THEORY_MARGIN_DB)
    return expected + 3 * math.sqrt(expected) + 3


def rtl_frames(truth, beats, llrs, mods, sofs, cycles):
    spans, lead = frames.split_frames(sofs)
    result = []
    previous = -1
    for start, stop in spans:
        beat = int(np.searchsorted(beats, cycles[start])) - 1
        frame, score = frames.align(truth, llrs[start:stop], mods[start], max(beat, 0), previous)
        if frame >= 0:
            previous = frame
        result.append({"start": start, "stop": stop, "frame": frame, "score": score, "beat": max(beat, 0)})
    return result, lead


def prefix_reasons(rframes, llrs, m_llr, model_by_frame, truth):
    """Each delivered frame must be the start of the model's frame."""
    reasons = []
    for item in rframes:
        frame = item["frame"]
        if frame < 0 or frame not in model_by_frame:
            continue
        m_start, m_stop = model_by_frame[frame]
        length = item["stop"] - item["start"]
        if length > m_stop - m_start:
            reasons.append(f"frame {frame}: {length} symbols delivered, the model released {m_stop - m_start}")
            continue
        width = used_fields(truth.frame_mod[frame])
        differ = np.flatnonzero(np.any((llrs[item["start"]:item["stop"], :width] < 0)
                                       != (m_llr[m_start:m_start + length, :width] < 0), axis=1))
        if len(differ) > PREFIX_SLACK + PREFIX_FRACTION * length:
            reasons.append(f"frame {frame}: {len(differ)} of {length} delivered symbols differ from "
                           f"the start of the model's frame, first at symbol {differ[0]}")
    return reasons
