#!/usr/bin/env python3
# Carrier handover of the model

import math
import os
import sys
from dataclasses import replace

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


def session(events="", frame=FRAME, uw=UW, mod="qpsk", esn0=20, level=-20, seed=5, commit=None):
    """One session of one channel from the scenario text, with its beat cycles. A
    commit is an access cycle and the channel fields that it changes."""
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
    commits = []
    if commit is not None:
        changed = replace(ch, **commit[1])
        commits.append((commit[0], registers.decode_words(registers.channel_words(changed, 0), coef_sets)))
    return run_session(i.astype(float) + 1j * q.astype(float), beats, cfg, commits), beats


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

    # signs of a wrong turn over the words found in Pull-in and Track
    bound = 3 / (4 * FRAME)
    over = 1.1 * bound
    cases = [
        ([(True, 0.0), (False, 0.0), (False, 0.0)], True, 0.0, True, "slip three words after a slip"),
        ([(True, 0.0), (False, 0.0), (False, 0.0), (False, 0.0)], True, 0.0, False, "slip four words after a slip"),
        ([(False, over), (False, over)], False, over, True, "third estimate beyond the bound, one sign"),
        ([(False, -over), (False, over)], False, over, False, "third estimate beyond the bound, signs differ"),
        ([(False, over)], False, over, False, "second estimate beyond the bound"),
        ([(False, over), (False, 0.9 * bound)], False, over, False, "one estimate within the bound"),
    ]
    for history, slipped, estimate, expected, text in cases:
        check(failures, handover.wrong_turn(history, slipped, estimate, FRAME) == expected,
              f"{text}: {'wait' if expected else 'no wait'}")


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

    # A step inside the second refinement word flags it through its saturated
    # outputs, before any level hold, and the channel waits for a restart word
    end = lock + 2 * FRAME
    inside = int(beats[int(front[end - UW // 2])])
    result, _beats = session(f"at {inside} ch 0 level=-5\n", level=-35)
    waits = [event[1] for event in kinds(result, "wait")]
    restarts = [event[1] for event in kinds(result, "restart_word")]
    refines = [event[1] for event in kinds(result, "refine")]
    check(failures, waits[:1] == [end] and restarts[:1] == [end + FRAME] and end not in refines,
          f"step inside the second refinement word: wait there, restart word at the next word "
          f"(waits {waits}, restart words {restarts})")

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

    # a word missed in Pull-in with the flag set moves the channel to Wait
    start, stop = window_cycles(clean, beats, end + FRAME)
    result, _beats = session(f"at {after} ch 0 level=-5\nat {start} ch 0 esn0=-15\nat {stop} ch 0 esn0=20\n",
                             level=-35)
    misses = [event[1] for event in kinds(result, "miss")]
    waits = [event[1] for event in kinds(result, "wait")]
    restarts = [event[1] for event in kinds(result, "restart_word")]
    released = [row[1] for row in result.outputs if row[6]]
    check(failures, misses == [end + FRAME] and waits[:1] == misses and restarts[:1] == [end + 2 * FRAME]
          and end + FRAME + 1 not in released,
          f"flagged pull-in word missed: wait, frame withheld, restart word at the next word "
          f"(misses {misses}, waits {waits}, restart words {restarts})")

    # The level hold of a 30 dB step lasts about 300 symbols, so the step between the
    # windows is placed in a long frame, 100 symbols after the VERIFY word
    clean, beats = session(level=-35, frame=LONG_FRAME, uw=LONG_UW)
    lock = kinds(clean, "lock")[0][1]
    outside = int(beats[int(clean.trace["front_beat"][lock + 100])])
    result, _beats = session(f"at {outside} ch 0 level=-5\n", level=-35, frame=LONG_FRAME, uw=LONG_UW)
    refines = [event[1] for event in kinds(result, "refine")]
    check(failures, refines[:1] == [lock + 2 * LONG_FRAME] and not kinds(result, "restart_word"),
          f"step between the windows of FRAME_LEN {LONG_FRAME}: refinement, no restart word ({refines})")


def slip_session(words):
    """A session with a quarter-cycle slip in the middle of the frame before each of
    the given unique words, counted in frames after the VERIFY word."""
    clean, beats = session()
    lock = kinds(clean, "lock")[0][1]
    front = clean.trace["front_beat"]
    lines = "".join(f"at {int(beats[int(front[lock + word * FRAME - FRAME // 2])])} ch 0 slip=90\n"
                    for word in words)
    return session(lines)[0], lock


def check_two_slips(failures):
    print("model_handover: quarter-cycle slips in Track", flush=True)

    # one slip is stepped and flagged
    result, lock = slip_session([6])
    slips = kinds(result, "slip")
    flagged = [row[1] for row in result.outputs if row[7]]
    check(failures, len(slips) == 1 and not kinds(result, "wait") and len(flagged) == 1,
          f"one slip: counted, flagged, no wait ({len(slips)} slips, flags at {flagged})")

    # a second slip within four found words moves the channel to Wait
    for second in (7, 9):
        result, lock = slip_session([6, second])
        slips = [event[1] for event in kinds(result, "slip")]
        waits = [event[1] for event in kinds(result, "wait")]
        restarts = [event[1] for event in kinds(result, "restart_word")]
        check(failures, slips == [lock + 6 * FRAME, lock + second * FRAME] and waits == slips[1:],
              f"slips at words 6 and {second}: the second moves to Wait ({slips}, {waits})")
        check(failures, restarts == [slips[-1] + FRAME], f"restart word at the next word ({restarts})")
        starts = [row[1] for row in result.outputs if row[6]]
        flagged = [row[1] for row in result.outputs if row[7]]
        held = [start for start in starts if slips[-1] < start <= slips[-1] + 4 * FRAME + 1]
        check(failures, held == [slips[-1] + 4 * FRAME + 1],
              f"no frame released from the second slip to the word found in pull-in ({held})")
        check(failures, len(flagged) == 1, f"only the first slip is flagged ({flagged})")

    # four found words apart the second slip is only counted
    result, lock = slip_session([6, 10])
    slips = [event[1] for event in kinds(result, "slip")]
    check(failures, len(slips) == 2 and not kinds(result, "wait"),
          f"slips at words 6 and 10: both counted, no wait ({slips})")


def check_frequency_step(failures):
    print("model_handover: carrier offset stepped by 1 / FRAME_LEN in Track", flush=True)
    clean, beats = session()
    lock = kinds(clean, "lock")[0][1]
    cycle = int(beats[int(clean.trace["front_beat"][lock + 6 * FRAME - FRAME // 2])])
    result, _beats = session(f"at {cycle} ch 0 cfo={CFO + 1 / FRAME:+.6f}\n")
    waits = [event[1] for event in kinds(result, "wait")]
    refines = [event[1] for event in kinds(result, "refine") if event[1] > lock + 6 * FRAME]
    check(failures, len(waits) == 1 and lock + 6 * FRAME <= waits[0] <= lock + 9 * FRAME,
          f"wait within three words after the step ({waits})")
    if refines:
        step = kinds(result, "refine")[-1]
        error = error_after(result, step[1] + POST_DELAY) - 1 / FRAME
        check(failures, abs(error) < REFINED_ERROR, f"refined again, error {error:+.6f}")
    else:
        check(failures, False, "refined again after the wait")


def check_outside_limits(failures):
    print("model_handover: the same step after a commit of FRAME_LEN 512 in Track", flush=True)
    clean, beats = session()
    lock = kinds(clean, "lock")[0][1]
    front = clean.trace["front_beat"]
    access = int(beats[int(front[lock + 5 * FRAME - FRAME // 2])])
    cycle = int(beats[int(front[lock + 6 * FRAME + FRAME // 2])])
    result, _beats = session(f"at {cycle} ch 0 cfo={CFO + 1 / FRAME:+.6f}\n", commit=(access, {"frame": 2 * FRAME}))
    applied = [symbol for _access, symbol, _beat in result.commits_applied]
    waits = [event[1] for event in kinds(result, "wait")]
    check(failures, applied == [lock + 5 * FRAME + 1] and not waits,
          f"no sign of a wrong turn taken outside the limits (applied {applied}, waits {waits})")


def check_commit(failures):
    print("model_handover: commit applied in Hold 2", flush=True)
    clean, beats = session()
    lock = kinds(clean, "lock")[0][1]
    access = int(beats[int(clean.trace["front_beat"][lock + FRAME // 2])])
    result, _beats = session(commit=(access, {"llr_shift": 2}))
    applied = [symbol for _access, symbol, _beat in result.commits_applied]
    waits = [event[1] for event in kinds(result, "wait")]
    restarts = [event[1] for event in kinds(result, "restart_word")]
    check(failures, applied == [lock + FRAME + 1] and waits == applied,
          f"applied after the first refinement word, channel waits there ({applied}, {waits})")
    check(failures, restarts == [lock + 2 * FRAME] and first_release(result) == lock + 5 * FRAME + 1,
          f"restart word at the next word, first frame after the next pull-in ({restarts}, "
          f"{first_release(result)})")


def main():
    failures = []
    check_tables(failures)
    check_normal(failures)
    check_direct(failures)
    check_missed_refinement(failures)
    check_level_flag(failures)
    check_two_slips(failures)
    check_frequency_step(failures)
    check_outside_limits(failures)
    check_commit(failures)
    if failures:
        print(f"model_handover: FAIL, {len(failures)} checks", flush=True)
        return 1
    print("model_handover: PASS", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
