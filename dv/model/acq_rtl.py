# Acquisition figures of an RTL run

import argparse
import json
import os
import sys

import numpy as np

from . import outputs
from .receiver import LOCK

LOCK_LIMIT = 3000
SYMNUM_WRAP = 2 ** 16
# A last frame this short, cut by the end of the input, gives the aligner too little to match
STUB_SYMBOLS = 32
STUB_CYCLES = 5000


def rtl_states(table, number):
    """Symbol numbers and frame sync states of the first session of one channel."""
    rows = table[(table[:, 0] == number) & (table[:, 1] == 0)]
    if len(rows) == 0:
        return None, None
    raw = rows[:, 2]
    steps = np.diff(raw) % SYMNUM_WRAP
    first = raw[0] - SYMNUM_WRAP if raw[0] >= SYMNUM_WRAP // 2 else raw[0]
    symbols = first + np.concatenate(([0], np.cumsum(steps)))
    keep = symbols >= 0
    return symbols[keep], rows[keep, 3]


def lock_and_losses(symbols, state):
    """Take the symbol before the first one met in LOCK as the lock, as ber does, and count the exits."""
    if symbols is None:
        return None, 0
    locked = np.flatnonzero(state == LOCK)
    if len(locked) == 0:
        return None, 0
    held = state[locked[0]:] == LOCK
    return int(symbols[locked[0]]) - 1, int(np.sum(held[:-1] & ~held[1:]))


def released_frames(directory, number, rtl, end):
    """Released frames, slip flags, unaligned frames and end stubs of one channel."""
    truth, beats = outputs.load_truth(directory, number)
    mine = rtl[rtl[:, 1] == number]
    if len(mine) == 0:
        return 0, 0, 0, 0
    spans, _ = outputs.rtl_frames(truth, beats, mine[:, 2:5], mine[:, 5], mine[:, 6], mine[:, 0])
    flagged = sum(1 for item in spans if mine[item["start"], 7] == 1)
    stubs = sum(1 for item in spans if item["frame"] < 0 and item["stop"] == len(mine)
                and item["stop"] - item["start"] < STUB_SYMBOLS and mine[item["start"], 0] > end - STUB_CYCLES)
    unaligned = sum(1 for item in spans if item["frame"] < 0) - stubs
    return len(spans), flagged, unaligned, stubs


def summary(name, rows, lock_index, loss_index, slip_index, limit):
    in_time = [row for row in rows if row[lock_index] is not None and row[lock_index] <= limit]
    held = [row for row in in_time if row[loss_index] == 0]
    misses = [row[0] for row in rows if row not in held]
    slipping = [row[0] for row in rows if row[lock_index] is not None and row[slip_index] > 0]
    losing = [row[0] for row in in_time if row[loss_index] > 0]
    print(f"{name}: {len(held)} of {len(rows)} channels locked by symbol {limit} and held lock, "
          f"misses {misses}, slipping after lock {slipping}, losing lock after a lock in time {losing}")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Lock, losses of lock and slips per channel of a ber run")
    parser.add_argument("--dir", required=True)
    parser.add_argument("--limit", type=int, default=LOCK_LIMIT, help="lock deadline in symbols")
    args = parser.parse_args(argv)

    # Read the run
    try:
        with open(os.path.join(args.dir, "meta.json")) as handle:
            meta = json.load(handle)
        track = np.loadtxt(os.path.join(args.dir, "track.txt"), dtype=np.int64, comments="#", ndmin=2)
        rtl, problems = outputs.read_rtl(os.path.join(args.dir, "out.txt"))
        with open(os.path.join(args.dir, "slots.txt")) as handle:
            end = sum(1 for _ in handle)
    except (OSError, ValueError) as error:
        print(f"FAIL: cannot read the run in {args.dir}: {error}")
        return 1
    if problems or track.shape[1] != 8:
        print(f"FAIL: unreadable output or tracking trace in {args.dir}")
        return 1

    # List every channel
    print(f"acq_rtl {args.dir}: scenario {meta['scenario']}, seed {meta['seed']}")
    print(f"{'ch':>3} {'cfo':>8} {'RTL lock':>8} {'losses':>6} {'flagged':>7} {'unaligned':>9} {'stub':>4} "
          f"{'frames':>6} {'model lock':>10} {'slips':>5} {'losses':>6}")
    rows = []
    for key in sorted(meta["channels"], key=int):
        number = int(key)
        info = meta["channels"][key]
        lock, losses = lock_and_losses(*rtl_states(track, number))
        frames, flagged, unaligned, stubs = released_frames(args.dir, number, rtl, end)
        session = info["sessions"][0] if info["sessions"] else {"lock_symbol": None, "counts": {}}
        counts = session["counts"]
        row = (number, lock, losses, flagged, unaligned, stubs, session["lock_symbol"],
               counts.get("slips", 0), counts.get("losses", 0))
        rows.append(row)
        print(f"{number:>3} {info['cfo']:>+8.4f} {str(lock):>8} {losses:>6} {flagged:>7} {unaligned:>9} "
              f"{stubs:>4} {frames:>6} {str(row[6]):>10} {row[7]:>5} {row[8]:>6}", flush=True)

    # Count the channels as the model's trial sets do
    summary("RTL", rows, 1, 2, 3, args.limit)
    unaligned = [row[0] for row in rows if row[4]]
    stubs = [row[0] for row in rows if row[5]]
    print(f"RTL: channels releasing unaligned frames {unaligned}, last frames cut to a stub by the end "
          f"of the input {stubs}")
    summary("model", rows, 6, 8, 7, args.limit)
    return 0


if __name__ == "__main__":
    sys.exit(main())
