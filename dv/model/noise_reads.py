# NOISE reads judged after the run

import json
import math
import os

import numpy as np

from . import registers
from .outputs import read_apb_reads
from .parted import PARTED_TIMING, instant_gaps
from .receiver import A_REF

NOISE_UNIT = A_REF ** 2 / 4096
NOISE_MAX = 0xFFFF
NOISE_LOG2 = 6 / 64
NOISE_UNITS = 2
READS_FILE = "noise_reads.json"


def bounds(noise):
    """Lowest and highest NOISE that the comparison with the model allows for the
    model's sigma2 in NOISE units."""
    low = math.ceil(noise * 2.0 ** -NOISE_LOG2 - NOISE_UNITS)
    high = math.floor(noise * 2.0 ** NOISE_LOG2 + NOISE_UNITS)
    return max(low, 0), min(high, NOISE_MAX)


def read_line(run, cycle, number, session, end, uw_len, noise):
    """APB line of a NOISE read of the word ending at symbol end, which the testbench
    only logs. Its bound is kept in run for the generator to write next to apb.txt."""
    low, high = bounds(noise)
    run.setdefault("noise_reads", []).append(
        {"cycle": int(cycle), "channel": int(number), "session": int(session), "end": int(end),
         "uw_len": int(uw_len), "model": float(noise), "low": low, "high": high})
    return f"{cycle} R {registers.channel_addr(number, 'NOISE'):04x} - ok"


def logged_reads(directory):
    """apb.txt line of every unchecked read by cycle and address, and the value and
    PSLVERR of every read that the testbench logged, by line."""
    lines = {}
    with open(os.path.join(directory, "apb.txt")) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if len(words) >= 5 and words[1] == "R" and words[3] == "-":
                lines[(int(words[0]), int(words[2], 16))] = number
    values = {line: (data, error) for line, _, _, data, error in read_apb_reads(directory)}
    return lines, values


def word_parting(gaps, session, end, uw_len):
    """Largest distance of the RTL's on-time instants from the model's over the unique
    word ending at symbol end, in symbols. Raises ValueError when the probe did not
    see every symbol of the word."""
    if session >= len(gaps):
        raise ValueError(f"the tracking probe has no session {session}")
    symbols, distance = gaps[session]
    span = (symbols > end - uw_len) & (symbols <= end)
    seen = len(np.unique(symbols[span]))
    if seen != uw_len:
        raise ValueError(f"the tracking probe saw {seen} of the {uw_len} symbols of the word")
    return float(np.max(distance[span]))


def judge(directory, meta):
    """Hold every NOISE read of the run to its bound, except a read of a unique word
    over which the on-time instants of the RTL and the model lie more than
    PARTED_TIMING of a symbol apart. Returns the failures."""
    path = os.path.join(directory, READS_FILE)
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        expected = json.load(handle)
    lines, values = logged_reads(directory)
    print(f"noise: {len(expected)} NOISE reads from {READS_FILE}", flush=True)

    failures = []
    gaps = {}
    within = exempt = 0
    for read in expected:
        number, session, end = read["channel"], read["session"], read["end"]
        word = f"ch {number} session {session} word ending at symbol {end}"
        line = lines.get((read["cycle"], registers.channel_addr(number, "NOISE")))
        if line is None or line not in values:
            failures.append(f"{word}: NOISE read due at cycle {read['cycle']} not made")
            continue
        value, error = values[line]
        if error:
            failures.append(f"{word}: NOISE read refused")
            continue
        if read["low"] <= value <= read["high"]:
            within += 1
            continue

        # Take the instants from the probe only for a read out of bound
        text = f"NOISE {value}, bound {read['low']} to {read['high']} (model {read['model']:.1f})"
        try:
            if number not in gaps:
                gaps[number] = instant_gaps(directory, meta, number)
            parting = word_parting(gaps[number], session, end, read["uw_len"])
        except (OSError, KeyError, ValueError) as problem:
            failures.append(f"{word}: {text}, and the parting cannot be told: {problem}")
            continue
        if parting > PARTED_TIMING:
            exempt += 1
            print(f"noise: {word}, cycle {read['cycle']}: {text}, exempt, instants up to "
                  f"{parting:.3f} of a symbol apart", flush=True)
        else:
            failures.append(f"{word}: {text}, instants up to {parting:.3f} of a symbol apart")

    print(f"noise: {within} within bound, {exempt} exempt over parted words, "
          f"{len(failures)} failing", flush=True)
    return failures
