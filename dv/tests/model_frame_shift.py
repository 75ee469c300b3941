#!/usr/bin/env python3
# Frame timing moved by one symbol in the model

import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, ROOT)

from dv.model import registers, scenario, schedule, wavegen  # noqa: E402
from dv.model.receiver import MF_DELAY, run_session  # noqa: E402

FRAME = 256
UW = 32
SPS = 4
CYCLES = 60000
# Frames after the VERIFY word at which the channel is surely in Track
TRACK_FRAMES = 5


def session(shift=0, at=None, miss=3, events="", seed=7, uw=UW):
    """One QPSK session at 20 dB. With a negative shift that many symbols of input
    samples are dropped at input sample at, with a positive one sent twice."""
    text = (f"seed {seed}\ncycles {CYCLES}\n"
            f"ch 0 mod=qpsk sps={SPS}.0 rolloff=0.20 cfo=+0.013 esn0=20 uw={uw} frame={FRAME} "
            f"miss={miss} slots=1/2\n" + events)
    scen = scenario.parse(text)
    beats = schedule.beat_cycles(schedule.build(scen), 0)
    i, q, _truth = wavegen.generate(scen, 0, beats, seed)
    samples = i.astype(float) + 1j * q.astype(float)
    if shift < 0:
        samples = np.concatenate((samples[:at], samples[at - shift * SPS:]))
    elif shift > 0:
        samples = np.concatenate((samples[:at + shift * SPS], samples[at:]))[:len(beats)]
    ch = scen.channels[0]
    coef_sets = {index: [0] * 17 for index in range(4)}
    coef_sets[0] = registers.rrc_taps(ch.rolloff)
    cfg = registers.decode_words(registers.channel_words(ch, 0), coef_sets)
    return run_session(samples, beats[:len(samples)], cfg), beats


def kinds(result, kind):
    return [event for event in result.events if event[0] == kind]


def starts(result):
    return [row[1] for row in result.outputs if row[6]]


def check(failures, condition, text):
    print(f"model_frame_shift:   {'ok  ' if condition else 'FAIL'} {text}", flush=True)
    if not condition:
        failures.append(text)


def check_shift(failures, clean, shift):
    name = "early" if shift < 0 else "late"
    print(f"model_frame_shift: {abs(shift)} symbols {'dropped' if shift < 0 else 'repeated'}, "
          f"unique words come {name}", flush=True)
    lock = kinds(clean, "lock")[0][1]
    at = int(clean.trace["front_beat"][lock + TRACK_FRAMES * FRAME + FRAME // 2])
    end = lock + (TRACK_FRAMES + 1) * FRAME
    result, _beats = session(shift, at)
    misses = [event[1] for event in kinds(result, "miss")]
    moves = [(event[1], event[3]) for event in kinds(result, "move")]
    check(failures, misses == [end], f"one miss, at {end} ({misses})")
    check(failures, moves == [(end + 2, shift)], f"frame timing moved by {shift:+d} at {end + 2} ({moves})")
    check(failures, not kinds(result, "unlock") and not kinds(result, "slip"), "no loss of lock and no slip")
    released = starts(result)
    check(failures, end + 1 not in released and end + shift + FRAME + 1 in released,
          f"frame after the miss withheld, frame after {end + shift + FRAME} released")
    later = [start for start in released if start > end]
    check(failures, all((start - 1 - end - shift) % FRAME == 0 for start in later),
          "every later frame follows the moved timing")


def check_wiped(failures, clean, beats):
    print("model_frame_shift: unique word wiped by an Es/N0 dip", flush=True)
    lock = kinds(clean, "lock")[0][1]
    end = lock + (TRACK_FRAMES + 1) * FRAME
    front = clean.trace["front_beat"]
    first = int(beats[int(front[end - UW + 1]) - 40])
    last = int(beats[int(front[end]) + 40])
    result, _beats = session(events=f"at {first} ch 0 esn0=-15\nat {last} ch 0 esn0=20\n")
    misses = [event[1] for event in kinds(result, "miss")]
    released = starts(result)
    check(failures, misses == [end] and not kinds(result, "move"), f"one miss at {end}, no move ({misses})")
    check(failures, end + 1 not in released and end + FRAME + 1 in released,
          "frame after the unconfirmed miss withheld, the next one released")


def check_short_word(failures):
    print("model_frame_shift: one symbol dropped at UW_LEN 16", flush=True)
    clean, _beats = session(uw=16)
    lock = kinds(clean, "lock")[0][1]
    at = int(clean.trace["front_beat"][lock + TRACK_FRAMES * FRAME + FRAME // 2])
    end = lock + (TRACK_FRAMES + 1) * FRAME
    result, _beats = session(-1, at, uw=16)
    misses = [event[1] for event in kinds(result, "miss")]
    released = starts(result)
    check(failures, misses[:1] == [end] and not kinds(result, "move"), f"miss at {end}, no move ({misses})")
    check(failures, not any(miss + 1 in released for miss in misses), "no frame released after a miss")


def check_inside_word(failures, clean):
    print("model_frame_shift: one symbol dropped inside the third quarter of a found unique word", flush=True)
    lock = kinds(clean, "lock")[0][1]
    end = lock + (TRACK_FRAMES + 1) * FRAME
    at = int(clean.trace["front_beat"][end - 3 * UW // 8 + 1]) - SPS // 2
    result, _beats = session(-1, at)
    jumps = [event[1] for event in kinds(result, "false_jump")]
    misses = [event[1] for event in kinds(result, "miss")]
    moves = [(event[1], event[3]) for event in kinds(result, "move")]
    released = starts(result)
    check(failures, jumps == [end] and not kinds(result, "slip"), f"jump at {end} not counted, no slip ({jumps})")
    check(failures, end + 1 not in released, "frame after it withheld")
    check(failures, misses == [end + FRAME] and moves == [(end + FRAME + 2, -1)],
          f"next word missed and the timing moved by -1 ({misses}, {moves})")
    sigma2 = result.trace["sigma2"]
    check(failures, sigma2[end + MF_DELAY] == sigma2[end - 1 + MF_DELAY], "noise estimate of the word before kept")


def check_miss_limit(failures, clean):
    print("model_frame_shift: MISS_LIMIT 1", flush=True)
    lock = kinds(clean, "lock")[0][1]
    at = int(clean.trace["front_beat"][lock + TRACK_FRAMES * FRAME + FRAME // 2])
    end = lock + (TRACK_FRAMES + 1) * FRAME
    result, _beats = session(-1, at, miss=1)
    unlocks = [event[1] for event in kinds(result, "unlock")]
    check(failures, unlocks[:1] == [end] and not kinds(result, "move"), f"loss of lock at {end}, no move ({unlocks})")


def main():
    failures = []
    print("model_frame_shift: running the session without a shift", flush=True)
    clean, beats = session()
    check(failures, len(kinds(clean, "lock")) == 1 and not kinds(clean, "miss"), "one lock and no miss")
    check_shift(failures, clean, -1)
    check_shift(failures, clean, +1)
    check_shift(failures, clean, -2)
    check_shift(failures, clean, +2)
    check_short_word(failures)
    check_inside_word(failures, clean)
    check_wiped(failures, clean, beats)
    check_miss_limit(failures, clean)
    if failures:
        print(f"model_frame_shift: FAIL, {len(failures)} checks", flush=True)
        return 1
    print("model_frame_shift: PASS", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
