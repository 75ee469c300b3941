#!/usr/bin/env python3
"""Decimator unit vectors: slot schedules, stimulus and expected outputs."""
import sys
from pathlib import Path

import numpy as np

SEED = 21
NUM_CH = {"large": 64, "small": 8}
NUM_HB = {"large": 3, "small": 2}
SPS_FRAC = 26
# Lowest SPS code that takes the anti-alias filter without halfbands (2.8 rounded)
AA_CODE = 187904819
APPLY_CYCLES = 17

# Coefficients from h[0] to the centre tap, Q1.15
HALF = {
    "A": [-1068, 0, 9260, 16384],
    "B": [254, 0, -1766, 0, 9704, 16384],
    "C": [72, 0, -334, 0, 1020, 0, -2711, 0, 10145, 16384],
    "AA": [447, 0, -785, 0, 1527, 0, -3117, 0, 10306, 16012],
}
TAPS = {name: np.array(half + half[-2::-1], dtype=np.int64) for name, half in HALF.items()}


def sps_word(value):
    return int(round(value * (1 << SPS_FRAC)))


def stages_and_aa(word, build):
    """Stages and anti-alias enable for an SPS word, exact integer rules."""
    stages = 0
    for k, limit in ((3, 16), (2, 8), (1, 4)):
        if word >= limit << SPS_FRAC:
            stages = k
            break
    stages = min(stages, NUM_HB[build])
    return stages, word >= AA_CODE << stages


def tag(word, build):
    """Slot tag that the ingress sends with each sample: anti-alias bit over the stage count."""
    stages, anti_alias = stages_and_aa(word, build)
    return (int(anti_alias) << 2) | stages


def plan(word, build):
    """Filters that a channel's samples pass through, in order."""
    stages, anti_alias = stages_and_aa(word, build)
    chain = ["A", "B", "C"][3 - stages:] if stages else []
    return chain + (["AA"] if anti_alias else [])


def filt(samples, name, decimate):
    acc = np.convolve(samples, TAPS[name])[: len(samples)]
    out = np.clip((acc + (1 << 14)) >> 15, -2048, 2047)
    return out[1::2] if decimate else out


def model(i_samples, q_samples, word, build):
    i_out = np.array(i_samples, dtype=np.int64)
    q_out = np.array(q_samples, dtype=np.int64)
    for name in plan(word, build):
        i_out = filt(i_out, name, name != "AA")
        q_out = filt(q_out, name, name != "AA")
    return i_out, q_out


def samples(rng, count, style):
    if style == "full":
        return rng.integers(-2048, 2048, count), rng.integers(-2048, 2048, count)
    if style == "edge":
        pattern = np.tile([2047, -2048, -2048, 2047, 2047, 2047, -2048, -2048], count // 8 + 1)[:count]
        return pattern, np.clip(-pattern, -2048, 2047)
    t = np.arange(count)
    tone_i = np.round(900 * np.cos(0.05 * t) + rng.normal(0, 150, count))
    tone_q = np.round(900 * np.sin(0.05 * t) + rng.normal(0, 150, count))
    return np.clip(tone_i, -2048, 2047).astype(int), np.clip(tone_q, -2048, 2047).astype(int)


def schedule(rng, cycles, channels, hogs=(), idle=0.1):
    """One channel per cycle at most, never the same channel twice in a row.

    A hog (channel, first, last) takes every second cycle of its span.
    """
    slots = []
    previous = -1
    for cycle in range(cycles):
        hog = next((c for c, first, last in hogs if first <= cycle < last), None)
        if hog is not None:
            if cycle % 2 == 0:
                choice = hog
            else:
                others = [c for c in channels if c != hog]
                choice = int(rng.choice(others)) if rng.random() > idle else -1
        elif rng.random() < idle:
            choice = -1
        else:
            options = [c for c in channels if c != previous]
            choice = int(rng.choice(options))
        slots.append(choice)
        previous = choice
    return slots


class Run:
    def __init__(self):
        self.lines = []
        self.streams = {}

    def cycle(self, ch=-1, i=0, q=0, restart=-1, word=None):
        tags = (tag(word, "large"), tag(word, "small")) if word is not None else (0, 0)
        self.lines.append(
            f"{int(ch >= 0)} {max(ch, 0)} {int(i)} {int(q)} {int(restart >= 0)} {max(restart, 0)} "
            f"{tags[0]} {tags[1]}"
        )


def build_run(rng, words, slots, restarts, data):
    """Turn a slot list into stimulus lines and per-session input lists."""
    run = Run()
    session = {ch: 0 for ch in words}
    inputs = {}
    current = dict(words)
    configs = {}
    # Idle cycles where the SPS words used to be written, so the slot timing stays
    for _ in range(65):
        run.cycle()
    blocked = {}
    position = {ch: 0 for ch in words}
    for cycle, ch in enumerate(slots):
        restart = -1
        if cycle in restarts:
            restart, new_word = restarts[cycle]
            session[restart] += 1
            current[restart] = new_word
            blocked[restart] = cycle + APPLY_CYCLES
        if ch >= 0 and blocked.get(ch, -1) >= cycle:
            ch = -1
        if ch >= 0:
            key = (ch, session[ch])
            configs[key] = current[ch]
            i_value = data[ch][0][position[ch]]
            q_value = data[ch][1][position[ch]]
            position[ch] += 1
            inputs.setdefault(key, ([], []))
            inputs[key][0].append(i_value)
            inputs[key][1].append(q_value)
            run.cycle(ch, i_value, q_value, restart, current[ch])
        else:
            run.cycle(restart=restart)
    for _ in range(80):
        run.cycle()
    return run, inputs, configs


def write_run(out, index, run, inputs, configs):
    (out / f"stim_{index}.txt").write_text("\n".join(run.lines) + "\n")
    for build in ("large", "small"):
        rows = []
        for (ch, session), (i_in, q_in) in sorted(inputs.items()):
            if ch >= NUM_CH[build]:
                continue
            i_out, q_out = model(i_in, q_in, configs[(ch, session)], build)
            rows += [f"{ch} {session} {a} {b}" for a, b in zip(i_out, q_out)]
        (out / f"expect_{index}_{build}.txt").write_text("\n".join(rows) + "\n")
        print(f"run {index} {build}: {len(rows)} expected samples")


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)

    # Channel plans: every stage count, anti-alias on and off, exact 2.8 boundary
    aa_edge = AA_CODE << 1
    words = {
        0: sps_word(2.0),
        1: sps_word(3.7),
        2: aa_edge,
        3: aa_edge - 1,
        4: sps_word(12.0),
        5: sps_word(16.0),
        6: sps_word(8.0),
        7: sps_word(5.0),
        9: sps_word(31.9),
        17: sps_word(20.0),
        40: sps_word(2.9),
        63: sps_word(6.0),
    }
    for ch, word in words.items():
        print(f"channel {ch}: sps {word / (1 << SPS_FRAC):.4f}, large {plan(word, 'large')}, "
              f"small {plan(word, 'small')}")
    cycles = 26000
    data = {}
    for ch in words:
        style = "edge" if ch == 7 else ("full" if ch % 3 == 0 else "tone")
        data[ch] = samples(rng, cycles, style)

    # Mixed traffic with a hog on every second slot and two restarts
    hogs = ((1, 4000, 8000), (4, 8000, 10000), (9, 14000, 16000))
    slots = schedule(rng, cycles, list(words), hogs)
    restarts = {9000: (4, sps_word(3.0)), 15000: (9, sps_word(17.5)), 15001: (2, sps_word(9.0))}
    run0, inputs0, configs0 = build_run(rng, words, slots, restarts, data)
    write_run(out, 0, run0, inputs0, configs0)

    # Channel 1 alone on every second slot, same samples
    alone = [1 if cycle % 2 == 0 else -1 for cycle in range(2 * len(inputs0[(1, 0)][0]))]
    run1, inputs1, configs1 = build_run(rng, {1: words[1]}, alone, {}, data)
    write_run(out, 1, run1, inputs1, configs1)
    (out / "runs.txt").write_text("2\n")


if __name__ == "__main__":
    main()
