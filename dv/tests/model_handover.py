#!/usr/bin/env python3
# Carrier handover of the model

import math
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, ROOT)

from dv.model import handover, registers, scenario, schedule, wavegen  # noqa: E402
from dv.model.receiver import MF_DELAY, POST_DELAY, run_session  # noqa: E402

FRAME = 256
UW = 32
CFO = 0.021
CYCLES = 60000
# Samples of one symbol around the unique-word window that a disturbance covers
MARGIN_SYMBOLS = 10
REFINED_ERROR = 2e-4
LONG_FRAME = 720
LONG_UW = 64


def session(events="", frame=FRAME, uw=UW, mod="qpsk", esn0=20, level=-20, seed=5):
    """One session of one channel from the scenario text, with its beat cycles."""
    text = (f"seed {seed}\ncycles {CYCLES}\n"
            f"ch 0 mod={mod} sps=4.0 rolloff=0.20 cfo={CFO:+.6f} sto=100ppm esn0={esn0} level={level} "
            f"uw={uw} frame={frame} slots=1/2\n" + events)
    scen = scenario.parse(text)
    beats = schedule.beat_cycles(schedule.build(scen), 0)
    i, q, _truth = wavegen.generate(scen, 0, beats, seed)
    ch = scen.channels[0]
    coef_sets = {index: [0] * 17 for index in range(4)}
    coef_sets[0] = registers.rrc_taps(ch.rolloff)
    cfg = registers.decode_words(registers.channel_words(ch, 0), coef_sets)
    return run_session(i.astype(float) + 1j * q.astype(float), beats, cfg), beats


def kinds(result, kind):
    return [event for event in result.events if event[0] == kind]


def first_release(result):
    starts = [row[1] for row in result.outputs if row[6]]
    return starts[0] if starts else None


def error_after(result, symbol):
    trace = result.trace
    return trace["front_offset"][symbol] + trace["carrier_int"][symbol + MF_DELAY] - CFO


def window_cycles(result, beats, end, uw=UW):
    """Input cycles around the unique word that ends at symbol end."""
    front = result.trace["front_beat"]
    first = int(front[end - uw + 1]) - 4 * MARGIN_SYMBOLS
    last = int(front[end]) + 4 * MARGIN_SYMBOLS
    return int(beats[first]), int(beats[last])


def check(failures, condition, text):
    print(f"model_handover:   {'ok  ' if condition else 'FAIL'} {text}", flush=True)
    if not condition:
        failures.append(text)


def check_tables(failures):
    print("model_handover: limits, leading bits and the turn count", flush=True)
    check(failures, handover.refined(4, 32, 256) and not handover.refined(4, 32, 257),
          "QPSK with UW_LEN 32 is refined up to FRAME_LEN 256")
    check(failures, not handover.refined(2, 16, 128) and handover.refined(8, 16, 200)
          and not handover.refined(8, 16, 201), "UW_LEN 16 is refined for 8PSK up to 200 only")
    check(failures, handover.leading_bits(255) == 255 and handover.leading_bits(301) == 300
          and handover.leading_bits(1027) == 1024, "D8 keeps the eight leading bits")

    # an error of 1.3 turns over D, measured exactly, gives the whole error back
    distance = 256
    error = 1.3 / distance
    ph2 = 0.3
    _phase, frequency, turns = handover.refinement((error * 1.5, ph2, distance), error * 1.5, 0.0, UW, POST_DELAY)
    check(failures, turns == 1 and math.isclose(frequency, error),
          f"turn count 1 and dfr {frequency:.6f} for an error of {error:.6f}")


def check_normal(failures):
    print("model_handover: refined handover at FRAME_LEN 256, UW_LEN 32", flush=True)
    result, _beats = session()
    locks = kinds(result, "lock")
    refines = kinds(result, "refine")
    check(failures, len(locks) == 1 and locks[0][5], "one lock, refined")
    if not locks or not refines:
        check(failures, False, "a refinement follows the lock")
        return
    lock = locks[0][1]
    check(failures, refines[0][1] == lock + 2 * FRAME, f"refinement at the second word after VERIFY ({refines[0][1]})")
    error = error_after(result, refines[0][1] + POST_DELAY)
    check(failures, abs(error) < REFINED_ERROR, f"error after the refinement {error:+.6f}")
    check(failures, first_release(result) == lock + 3 * FRAME + 1,
          f"first frame released after the word found in pull-in ({first_release(result)})")
    stages = result.trace["stage"]
    seen = [stage for index, stage in enumerate(stages) if stage >= 0 and (index == 0 or stages[index - 1] != stage)]
    check(failures, seen[:4] == [handover.HOLD_1, handover.HOLD_2, handover.PULL_IN, handover.TRACK],
          f"stages hold 1, hold 2, pull-in, track ({seen[:4]})")
    check(failures, not kinds(result, "restart_word") and not kinds(result, "slip"), "no restart word and no slip")


def check_direct(failures):
    print("model_handover: direct handover at FRAME_LEN 512, UW_LEN 32", flush=True)
    result, _beats = session(frame=512)
    locks = kinds(result, "lock")
    check(failures, len(locks) == 1 and not locks[0][5], "one lock, direct")
    if locks:
        check(failures, first_release(result) == locks[0][1] + 512 + 1,
              f"first frame released after the first word found in LOCK ({first_release(result)})")
    check(failures, not kinds(result, "refine"), "no refinement")


def check_missed_refinement(failures):
    print("model_handover: first refinement word wiped by an Es/N0 dip", flush=True)
    clean, beats = session()
    lock = kinds(clean, "lock")[0][1]
    start, stop = window_cycles(clean, beats, lock + FRAME)
    result, _beats = session(f"at {start} ch 0 esn0=-15\nat {stop} ch 0 esn0=20\n")
    misses = [event[1] for event in kinds(result, "miss")]
    restarts = [event[1] for event in kinds(result, "restart_word")]
    refines = [event[1] for event in kinds(result, "refine")]
    check(failures, misses == [lock + FRAME], f"one miss, at the first refinement word ({misses})")
    check(failures, restarts == [lock + 2 * FRAME], f"restart word at the next word ({restarts})")
    check(failures, refines == [lock + 4 * FRAME], f"refinement two words after it ({refines})")
    check(failures, first_release(result) == lock + 5 * FRAME + 1,
          f"nothing released before the word found in pull-in ({first_release(result)})")
    if refines:
        error = error_after(result, refines[0] + POST_DELAY)
        check(failures, abs(error) < REFINED_ERROR, f"error after the refinement {error:+.6f}")


def check_level_flag(failures):
    print("model_handover: level steps of 30 dB inside and outside the unique-word windows", flush=True)
    clean, beats = session(level=-35)
    lock = kinds(clean, "lock")[0][1]
    front = clean.trace["front_beat"]

    # A step inside the second refinement word makes it a restart word through its
    # large outputs, before any level hold
    end = lock + 2 * FRAME
    inside = int(beats[int(front[end - UW // 2])])
    result, _beats = session(f"at {inside} ch 0 level=-5\n", level=-35)
    restarts = [event[1] for event in kinds(result, "restart_word")]
    check(failures, restarts[:1] == [end], f"step inside the second refinement word: restart word there ({restarts})")

    # a step just after it holds outputs in Pull-in, so the word found there restarts
    after = int(beats[int(front[end + 5])])
    result, _beats = session(f"at {after} ch 0 level=-5\n", level=-35)
    restarts = [event[1] for event in kinds(result, "restart_word")]
    check(failures, restarts[:1] == [end + FRAME] and kinds(result, "refine")[:1] and
          kinds(result, "refine")[0][1] == end, f"step after the second refinement word: refinement, "
          f"then restart word in pull-in ({restarts})")
    refines = [event[1] for event in kinds(result, "refine")]
    check(failures, len(refines) >= 2 and first_release(result) == refines[1] + FRAME + 1,
          f"nothing released before the word found in pull-in after the next refinement "
          f"({first_release(result)}, refinements {refines})")

    # The level hold of a 30 dB step lasts about 300 symbols, so the step between the
    # windows is placed in a long frame, 100 symbols after the VERIFY word
    clean, beats = session(level=-35, frame=LONG_FRAME, uw=LONG_UW)
    lock = kinds(clean, "lock")[0][1]
    outside = int(beats[int(clean.trace["front_beat"][lock + 100])])
    result, _beats = session(f"at {outside} ch 0 level=-5\n", level=-35, frame=LONG_FRAME, uw=LONG_UW)
    refines = [event[1] for event in kinds(result, "refine")]
    check(failures, refines[:1] == [lock + 2 * LONG_FRAME] and not kinds(result, "restart_word"),
          f"step between the windows of FRAME_LEN {LONG_FRAME}: refinement, no restart word ({refines})")


def check_two_slips(failures):
    print("model_handover: quarter-cycle slips in Track", flush=True)
    clean, beats = session()
    lock = kinds(clean, "lock")[0][1]
    front = clean.trace["front_beat"]
    first = lock + 5 * FRAME + FRAME // 2

    # one slip is stepped and flagged
    one = int(beats[int(front[first])])
    result, _beats = session(f"at {one} ch 0 slip=90\n")
    slips = kinds(result, "slip")
    flagged = [row[1] for row in result.outputs if row[7]]
    check(failures, len(slips) == 1 and not kinds(result, "wait") and len(flagged) == 1,
          f"one slip: counted, flagged, no wait ({len(slips)} slips, flags at {flagged})")

    # a second slip one frame later moves the channel to Wait
    two = int(beats[int(front[first + FRAME])])
    result, _beats = session(f"at {one} ch 0 slip=90\nat {two} ch 0 slip=90\n")
    slips = [event[1] for event in kinds(result, "slip")]
    waits = [event[1] for event in kinds(result, "wait")]
    restarts = [event[1] for event in kinds(result, "restart_word")]
    check(failures, len(slips) == 2 and waits == slips[1:], f"second slip moves to Wait ({slips}, {waits})")
    check(failures, restarts == [slips[1] + FRAME] if len(slips) == 2 else False,
          f"restart word at the next word ({restarts})")
    starts = [row[1] for row in result.outputs if row[6]]
    flagged = [row[1] for row in result.outputs if row[7]]
    if len(slips) == 2:
        held = [start for start in starts if slips[1] < start <= slips[1] + 4 * FRAME + 1]
        check(failures, held == [slips[1] + 4 * FRAME + 1],
              f"no frame released from the second slip to the word found in pull-in ({held})")
        check(failures, len(flagged) == 1, f"only the first slip is flagged ({flagged})")


def main():
    failures = []
    check_tables(failures)
    check_normal(failures)
    check_direct(failures)
    check_missed_refinement(failures)
    check_level_flag(failures)
    check_two_slips(failures)
    if failures:
        print(f"model_handover: FAIL, {len(failures)} checks", flush=True)
        return 1
    print("model_handover: PASS", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
