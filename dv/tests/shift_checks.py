# Generator self-test of the symbol shift

import os
from dataclasses import replace

import numpy as np

from dv.model import wavegen
from dv.model.registers import rrc_pulse
from dv.tests.counters import LOSSES, READ_GAP, UW_MISSES, addr

# Es/N0 of the noise-free copies, in dB
NOISE_FREE_ESN0 = 200.0
# Symbols decided on either side of each moved frame start
WINDOW = 96
# Reads of the miss and loss counters, after those of dv.tests.counters
READ_DELAY = 6000
# Misses per shift. A held commit that applies right after the first missed
# word does not hold the move back, so only that word is missed.
MISSES_PER_SHIFT = {
    "timing_slip": 1,
    "timing_slip_commit": 1,
}
# Scenarios whose commit must apply right after the first missed word
COMMIT_AT_MISS = ("timing_slip_commit",)


def copy_of(scen, number, noise_free, keep_shifts):
    """The scenario with one channel's noise or shifts taken out."""
    channels = dict(scen.channels)
    if noise_free:
        channels[number] = replace(channels[number], esn0=NOISE_FREE_ESN0)
    events = []
    for event in scen.events:
        fields = dict(event.fields)
        if event.channel == number and noise_free and "esn0" in fields:
            fields["esn0"] = NOISE_FREE_ESN0
        if event.channel == number and not keep_shifts and "shift" in fields:
            continue
        events.append(replace(event, fields=fields))
    return replace(scen, channels=channels, events=events)


def decide(i, q, truth, symbols):
    """Point index of each listed symbol from a matched filter at its truth centre."""
    samples = (i.astype(float) + 1j * q.astype(float)) * np.exp(-2j * np.pi * truth.carrier)
    rolloff = 0.20
    decided = []
    for k in symbols:
        centre = truth.centres[k]
        width = truth.centres[k + 1] - truth.centres[k]
        first = max(int(centre - wavegen.PULSE_SPAN * width), 0)
        last = min(int(centre + wavegen.PULSE_SPAN * width) + 1, len(samples))
        n = np.arange(first, last)
        value = np.sum(samples[first:last] * rrc_pulse((n - centre) / width, rolloff))
        order = int(truth.orders[k])
        decided.append(int(np.round(np.angle(value) * order / (2 * np.pi))) % order)
    return np.array(decided)


def check_channel(run, number):
    scen, beats, seed = run["scen"], run["beats"][number], run["seed"]
    shifts = [event for event in scen.events if event.channel == number and "shift" in event.fields]
    if not shifts:
        return
    if scen.channels[number].rolloff != 0.20:
        raise ValueError(f"ch {number}: the shift self-test decides symbols at roll-off 0.20 only")

    # frame starts move by the shift after its frame and nowhere else
    shifted = run["truths"][number]
    _, _, plain = wavegen.generate(copy_of(scen, number, False, False), number, beats, seed)
    count = min(len(plain.frame_start), len(shifted.frame_start))
    moves = shifted.frame_start[:count] - plain.frame_start[:count]
    steps = np.flatnonzero(np.diff(moves))
    expected = []
    total = 0
    for event in shifts:
        total += event.fields["shift"]
        expected.append(total)
    if len(steps) != len(shifts) or list(moves[steps + 1]) != expected:
        raise ValueError(f"ch {number}: frame starts moved by {sorted(set(moves.tolist()))} at frames "
                         f"{[int(step) + 1 for step in steps]}, expected steps to {expected}")
    print(f"shift self-test: ch {number} frame starts move by {expected} from frames "
          f"{[int(step) + 1 for step in steps]}", flush=True)

    # every frame before the first move sends the same samples as without the shift
    i_shift, q_shift, _ = wavegen.generate(scen, number, beats, seed)
    i_plain, q_plain, _ = wavegen.generate(copy_of(scen, number, False, False), number, beats, seed)
    boundary = int(steps[0]) + 1
    width = plain.centres[1] - plain.centres[0]
    # a sample sums the pulses of the symbols up to PULSE_SPAN after its nearest centre
    last_same = int(plain.centres[plain.frame_start[boundary] - 1] - (wavegen.PULSE_SPAN + 2) * width)
    if not (np.array_equal(i_shift[:last_same], i_plain[:last_same])
            and np.array_equal(q_shift[:last_same], q_plain[:last_same])):
        raise ValueError(f"ch {number}: samples before beat {last_same} differ from the run "
                         f"without the shift")
    print(f"shift self-test: ch {number} samples up to beat {last_same} equal the run without the shift",
          flush=True)
    if np.array_equal(i_shift, i_plain):
        raise ValueError(f"ch {number}: the shift changed no sample")

    # noise-free symbols around each moved start are the transmitted ones
    i, q, truth = wavegen.generate(copy_of(scen, number, True, True), number, beats, seed)
    for frame in steps + 1:
        start = int(truth.frame_start[frame])
        symbols = range(max(start - WINDOW, 0), min(start + WINDOW, len(truth.centres) - 1))
        wrong = np.flatnonzero(decide(i, q, truth, symbols) != truth.symbols[list(symbols)])
        if len(wrong):
            raise ValueError(f"ch {number}: {len(wrong)} noise-free symbols around frame {frame} differ "
                             f"from the truth, first symbol {symbols[wrong[0]]}")
        print(f"shift self-test: ch {number} {len(symbols)} noise-free symbols around the start of "
              f"frame {frame} (symbol {start}) equal the truth", flush=True)


def commit_waits(run, number):
    """Require the model's first miss after a shift to meet a held commit whose
    apply symbol follows that miss."""
    session = run["sessions"][number][0]
    commits = [event for event in session.events if event[0] == "commit"]
    misses = [event for event in session.events if event[0] == "miss"]
    if not commits or not misses:
        raise ValueError(f"ch {number}: the model shows no commit or no miss")
    decided, apply, missed = int(commits[0][1]), int(commits[0][3]), int(misses[0][1])
    if not (decided <= missed and apply == missed + 1):
        raise ValueError(f"ch {number}: commit decided at {decided} applies at {apply}, "
                         f"not right after the miss at {missed}")
    print(f"shift self-test: ch {number} commit decided at model symbol {decided} applies at {apply}, "
          f"right after the missed word at {missed}", flush=True)


def checks(run):
    """Self-test of every shifted channel, then reads of its counters. A channel whose
    next unique word comes a symbol early or late misses that word and moves its
    frame timing, so it never loses lock."""
    name = os.path.splitext(os.path.basename(run["scen"].path))[0]
    if name not in MISSES_PER_SHIFT:
        raise ValueError(f"no expected miss count for scenario {name}")
    cycle = max(run["last_line"], run["scen"].cycles) + READ_DELAY
    lines = []
    for number in sorted(run["scen"].channels):
        check_channel(run, number)
        shifts = sum(1 for event in run["scen"].events if event.channel == number and "shift" in event.fields)
        if not shifts:
            continue
        if run["scen"].channels[number].miss < 2:
            raise ValueError(f"ch {number}: a shift needs MISS_LIMIT 2 or more to keep the lock")
        if name in COMMIT_AT_MISS:
            commit_waits(run, number)
        misses = shifts * MISSES_PER_SHIFT[name]
        lines.append(f"{cycle} R {addr(number, UW_MISSES):04x} {misses:08x} ok")
        lines.append(f"{cycle + READ_GAP} R {addr(number, LOSSES):04x} 00000000 ok")
        cycle += 2 * READ_GAP
    return lines
