# Placement of level steps and Es/N0 dips around the carrier handover

import os

import numpy as np

from dv.tests.counters import LOSSES, READ_GAP, addr

# Where each test places the first event of each channel: a step in the payload
# after the unique word that moves the channel into LOCK (frame 1) or after the
# next word (frame 2), a step inside the first or second word after it (word 1,
# word 2), or a dip over exactly one of those words
PLACES = {
    "handover_step_frame": [("frame", 1), ("frame", 1), ("frame", 2), ("frame", 2)],
    "handover_step_word": [("word", 1), ("word", 1), ("word", 2), ("word", 2)],
    "handover_dip": [("dip", 1), ("dip", 2), ("dip", 1), ("dip", 2)],
}
# Symbols kept clear after a word end and before the next word, so that the
# level hold of a step in the payload cannot reach the next word
FRAME_GUARD_AFTER = 16
FRAME_GUARD_BEFORE = 96
# Symbols a dip may reach beyond the word on either side
DIP_SLACK = 2
# Reads of the loss counters, after those of dv.tests.counters
READ_DELAY = 6000


def symbol_at(truth, beats, cycle):
    """First transmitted symbol whose centre lies at or after the channel's beat at cycle."""
    beat = int(np.searchsorted(beats, cycle))
    return int(np.searchsorted(truth.centres, beat))


def lock_frame(truth, session):
    """Transmitted frame whose unique word moved the channel into LOCK."""
    lock = next((event for event in session.events if event[0] == "lock"), None)
    if lock is None:
        return None
    beat = session.start + int(lock[2])
    ends = truth.frame_start + truth.frame_uw - 1
    return int(np.searchsorted(truth.centres[ends], beat, side="right")) - 1


def check_channel(run, number, place):
    kind, index = place
    scen, truth, beats = run["scen"], run["truths"][number], run["beats"][number]
    events = [event for event in scen.events if event.channel == number
              and ("level" in event.fields or "esn0" in event.fields)]
    if not events:
        raise ValueError(f"ch {number}: no level or esn0 event to place")
    frame = lock_frame(truth, run["sessions"][number][0])
    if frame is None:
        raise ValueError(f"ch {number}: the model does not lock in the first session")
    before_end = int(truth.frame_start[frame + index - 1] + truth.frame_uw[frame + index - 1] - 1)
    word_first = int(truth.frame_start[frame + index])
    word_last = word_first + int(truth.frame_uw[frame + index]) - 1
    first = symbol_at(truth, beats, events[0].cycle)
    print(f"handover placement: ch {number} locks on the word of frame {frame}, {kind} {index} "
          f"expected after the word ending at symbol {before_end} or in the word of symbols "
          f"{word_first} to {word_last}, event at cycle {events[0].cycle} (symbol {first})", flush=True)

    if kind == "frame" and not before_end + FRAME_GUARD_AFTER <= first <= word_first - FRAME_GUARD_BEFORE:
        raise ValueError(f"ch {number}: step at symbol {first}, outside {before_end + FRAME_GUARD_AFTER} "
                         f"to {word_first - FRAME_GUARD_BEFORE}")
    if kind == "word" and not word_first < first <= word_last:
        raise ValueError(f"ch {number}: step at symbol {first}, outside the word {word_first} to {word_last}")
    if kind == "dip":
        if len(events) < 2 or "esn0" not in events[0].fields or "esn0" not in events[1].fields:
            raise ValueError(f"ch {number}: a dip needs two esn0 events")
        last = symbol_at(truth, beats, events[1].cycle) - 1
        if not (word_first - DIP_SLACK <= first <= word_first and word_last <= last <= word_last + DIP_SLACK):
            raise ValueError(f"ch {number}: dip over symbols {first} to {last}, expected the word "
                             f"{word_first} to {word_last} within {DIP_SLACK} symbols")
        print(f"handover placement: ch {number} dip over symbols {first} to {last}", flush=True)


def checks(run):
    """Placement of every channel's events, then a read of its loss counter. A
    channel keeps its lock through a level step and through a single missed word."""
    name = os.path.splitext(os.path.basename(run["scen"].path))[0]
    if name not in PLACES:
        raise ValueError(f"no placement rule for scenario {name}")
    cycle = max(run["last_line"], run["scen"].cycles) + READ_DELAY
    lines = []
    for number in sorted(run["scen"].channels):
        check_channel(run, number, PLACES[name][number])
        if run["scen"].channels[number].miss < 2:
            raise ValueError(f"ch {number}: a missed word needs MISS_LIMIT 2 or more to keep the lock")
        lines.append(f"{cycle} R {addr(number, LOSSES):04x} 00000000 ok")
        cycle += READ_GAP
    return lines
