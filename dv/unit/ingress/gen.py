#!/usr/bin/env python3
"""Ingress and AGC unit vectors: stimulus, expected samples and counts."""
import sys
from pathlib import Path

import numpy as np

SEED = 31
NUM_CH = {"large": 64, "small": 8}
CFGW_SPS = 2
CFGW_AGC = 9
RST_SPS = 0x10000000
RST_AGC = 0x270
APPLY_CYCLES = 17
BLOCK = 256
GAIN_MIN, GAIN_MAX = -512, 1024

# Gain mantissa 2^(f/64) in Q1.15
MANTISSA = [int(np.round(2.0 ** (15 + f / 64))) for f in range(64)]

# log2(1 + m) - m at the centre of each sixteenth, in 1/256
CORRECTION = [int(np.round(256 * (np.log2(1 + (s + 0.5) / 16) - (s + 0.5) / 16))) for s in range(16)]


def log2_fixed(value):
    """Leading one, eight bits below it, segment correction, rounded to 1/64."""
    if value <= 0:
        return 0
    exponent = value.bit_length() - 1
    mant = ((value << 8) >> exponent) & 0xFF
    return exponent * 64 + ((mant + CORRECTION[mant >> 4] + 2) >> 2)


def scale(sample, gain):
    shift = 19 - (gain >> 6)
    value = (sample * MANTISSA[gain & 63] + (1 << (shift - 1))) >> shift
    return min(max(value, -2048), 2047)


def agc(i_in, q_in, word):
    """Exact AGC of one session; G(b+2) = clamp(G(b+1) + (T - L_b) / 2 * 2^-AGC_SHIFT),
    except that block 0 applies the whole correction and block 1 none."""
    target, shift = word & 0xFF, (word >> 8) & 0xF
    gain = 0
    deltas = {}
    total = 0
    i_out, q_out, gains = [], [], []
    for n, (i_value, q_value) in enumerate(zip(i_in, q_in)):
        block, position = divmod(n, BLOCK)
        if position == 0:
            if block >= 2:
                gain = min(max(gain + deltas[block - 2], GAIN_MIN), GAIN_MAX)
            gains.append(gain)
            total = 0
        i_scaled, q_scaled = scale(int(i_value), gain), scale(int(q_value), gain)
        i_out.append(i_scaled)
        q_out.append(q_scaled)
        total += i_scaled * i_scaled + q_scaled * q_scaled
        if position == BLOCK - 1:
            # the log2 of a zero mean power is taken as 0
            level = log2_fixed(total) - 8 * 64 if total > 0 else 0
            error = (22 * 64 - 4 * target) - level
            if block == 0:
                deltas[block] = (error + 1) >> 1
            elif block == 1:
                deltas[block] = 0
            else:
                deltas[block] = (error + (1 << shift)) >> (shift + 1)
    return i_out, q_out, gains


def check_log2():
    values = list(range(1, 1 << 16)) + [int(v) for v in np.random.default_rng(5).integers(1, 1 << 32, 100000)]
    worst = max(abs(log2_fixed(v) / 64 - np.log2(v)) for v in values)
    assert worst <= 0.05, worst
    print(f"log2 approximation: worst error {worst:.4f}")
    return values


def schedule(rng, cycles, channels, hogs, idle=0.08):
    slots = []
    previous = -1
    for cycle in range(cycles):
        hog = next((c for c, first, last in hogs if first <= cycle < last), None)
        if hog is not None and cycle % 2 == 0:
            choice = hog
        elif rng.random() < idle:
            choice = -1
        else:
            options = [c for c in channels if c not in (previous, hog)]
            choice = int(rng.choice(options))
        slots.append(choice)
        previous = choice
    return slots


def waveform(rng, count, level_db, step_at=None, step_db=0.0, zeros=0):
    rms = 32768 * 10 ** (level_db / 20) / np.sqrt(2)
    noise = rng.normal(0, 1, (2, count))
    gain = np.full(count, rms)
    if step_at is not None:
        gain[step_at:] *= 10 ** (step_db / 20)
    data = np.clip(np.round(noise * gain), -32768, 32767).astype(int)
    data[:, :zeros] = 0
    return data


def build_run(slots, agc_words, enabled, restarts, disables, data, posts=None, bank1_words=None):
    """One stimulus line per cycle. A beat of the channel accepted in the previous cycle is
    discarded and raises a spacing event. A switch post (ch, ahead, bank) names the channel's
    beat that many accepted beats ahead, and bank 1 words (cycle: (ch, word, data)) are written
    in that cycle."""
    posts = posts or {}
    bank1_words = bank1_words or {}
    lines = []
    session = {ch: 0 for ch in range(64)}
    words = {ch: agc_words.get(ch, RST_AGC) for ch in range(64)}
    apply_until = {}
    enable = set(enabled)
    inputs = {build: {} for build in NUM_CH}
    counts = {build: [0, 0] for build in NUM_CH}
    spacing = {build: {} for build in NUM_CH}
    switches = {build: [] for build in NUM_CH}
    previous = {build: -1 for build in NUM_CH}
    beats = {build: {} for build in NUM_CH}
    due = {build: {} for build in NUM_CH}
    position = {ch: 0 for ch in range(64)}
    session_words = {}

    def line(ch=-1, sample=(0, 0), restart=-1, cfg=None, post=None):
        cfg_ch, cfg_word, cfg_data, cfg_bank = cfg if cfg else (0, CFGW_AGC, 0, 0)
        post_ch, post_last, post_bank = post if post else (0, 0, 0)
        enable_mask = sum(1 << c for c in enable)
        apply_mask = sum(1 << c for c, until in apply_until.items() if until >= cycle)
        lines.append(
            f"{int(ch >= 0)} {max(ch, 0)} {sample[0]} {sample[1]} {int(restart >= 0)} {max(restart, 0)} "
            f"{int(cfg is not None)} {cfg_ch} {cfg_word} {cfg_data:08x} {enable_mask:016x} {apply_mask:016x} "
            f"{cfg_bank} {int(post is not None)} {post_ch} {post_last} {post_bank}"
        )

    cycle = -1
    for ch, word in agc_words.items():
        line(cfg=(ch, CFGW_AGC, word, 0))
    for ch, word, value in bank1_words.get(-1, []):
        line(cfg=(ch, word, value, 1))
    pending = []
    for cycle, ch in enumerate(slots):
        restart = -1
        if cycle in restarts:
            restart, word = restarts[cycle]
            session[restart] += 1
            words[restart] = word
            apply_until[restart] = cycle + APPLY_CYCLES - 1
            pending.append((restart, word))
        if cycle in disables:
            enable.discard(disables[cycle])
        cfg = None
        if pending and restart < 0:
            cfg_ch, cfg_value = pending.pop(0)
            cfg = (cfg_ch, CFGW_AGC, cfg_value, 0)
        if cycle in bank1_words:
            assert cfg is None
            cfg = (*bank1_words[cycle], 1)
        post = None
        if cycle in posts:
            post_ch, ahead, post_bank = posts[cycle]
            target = beats["large"].get((post_ch, session[post_ch]), 0) + ahead
            post = (post_ch, (target - 1) % 512, post_bank)
            for build in NUM_CH:
                count = beats[build].get((post_ch, session[post_ch]), 0)
                assert beats["large"].get((post_ch, session[post_ch]), 0) == count
                due[build][(post_ch, session[post_ch])] = target
        sample = (0, 0)
        accepted_ch = {build: -1 for build in NUM_CH}
        if ch >= 0:
            sample = (int(data[ch][0][position[ch]]), int(data[ch][1][position[ch]]))
            position[ch] += 1
            for build, limit in NUM_CH.items():
                repeat = ch == previous[build]
                accepted = ch < limit and ch in enable and apply_until.get(ch, -1) < cycle and not repeat
                counts[build][0 if accepted else 1] += 1
                if repeat:
                    spacing[build][ch] = spacing[build].get(ch, 0) + 1
                if accepted:
                    accepted_ch[build] = ch
                    key = (ch, session[ch])
                    session_words[key] = words[ch]
                    inputs[build].setdefault(key, ([], []))
                    inputs[build][key][0].append(sample[0])
                    inputs[build][key][1].append(sample[1])
                    if due[build].get(key) == beats[build].get(key, 0):
                        switches[build].append((len(lines), ch))
                        del due[build][key]
                    beats[build][key] = beats[build].get(key, 0) + 1
        previous = accepted_ch
        line(ch, sample, restart, cfg, post)
    for _ in range(60):
        cycle += 1
        line()
    for build in NUM_CH:
        assert not due[build], f"switch beats not reached: {due[build]}"
    return lines, inputs, counts, session_words, spacing, switches


def write_run(out, index, lines, inputs, counts, session_words, spacing, switches):
    (out / f"stim_{index}.txt").write_text("\n".join(lines) + "\n")
    for build in NUM_CH:
        rows = []
        for (ch, session), (i_in, q_in) in sorted(inputs[build].items()):
            i_out, q_out, gains = agc(i_in, q_in, session_words[(ch, session)])
            rows += [f"{ch} {session} {a} {b}" for a, b in zip(i_out, q_out)]
            if build == "large":
                print(f"run {index} channel {ch} session {session}: {len(i_in)} samples, "
                      f"gains {gains[0]} .. {gains[-1]} (min {min(gains)}, max {max(gains)})")
        (out / f"expect_{index}_{build}.txt").write_text("\n".join(rows) + "\n")
        (out / f"counts_{index}_{build}.txt").write_text(f"{counts[build][0]} {counts[build][1]}\n")
        total = sum(spacing[build].values())
        (out / f"spacing_{index}_{build}.txt").write_text(
            f"{total}\n" + "".join(f"{ch} {n}\n" for ch, n in sorted(spacing[build].items())))
        (out / f"switches_{index}_{build}.txt").write_text(
            f"{len(switches[build])}\n" + "".join(f"{at} {ch}\n" for at, ch in switches[build]))
        print(f"run {index} {build}: {len(rows)} samples, {counts[build][0]} accepted, "
              f"{counts[build][1]} discarded, {total} spacing events, {len(switches[build])} switches")


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)

    values = check_log2()
    picks = [0, 1, 2, 3, 255, 256, 257, (1 << 32) - 1, 1 << 31] + values[:: len(values) // 3000]
    (out / "log2_vectors.txt").write_text("".join(f"{v:08x} {log2_fixed(v)}\n" for v in picks))
    (out / "exp2_vectors.txt").write_text(
        "".join(f"{g} {g >> 6} {MANTISSA[g & 63]}\n" for g in range(GAIN_MIN, GAIN_MAX + 1)))

    cycles = 30000
    samples = cycles
    data = {
        0: waveform(rng, samples, -20),
        1: waveform(rng, samples, -50, step_at=1800, step_db=30),
        3: waveform(rng, samples, -20),
        5: waveform(rng, samples, -90, zeros=1200),
        7: waveform(rng, samples, -3),
        9: waveform(rng, samples, -26),
        20: waveform(rng, samples, -20),
        63: waveform(rng, samples, -30),
    }
    agc_words = {5: 0x070, 7: 0x0FF}
    enabled = [0, 1, 5, 7, 9, 63]
    hogs = ((0, 2000, 6000), (9, 8000, 10000), (7, 13000, 15000))
    restarts = {9000: (9, 0x160), 14000: (7, 0x270)}
    disables = {18000: 63}
    slots = schedule(rng, cycles, list(data), hogs)
    run0 = build_run(slots, agc_words, enabled, restarts, disables, data)
    write_run(out, 0, *run0)

    # Channel 0 alone with gaps of 2 to 40 cycles, same samples
    count = len(run0[1]["large"][(0, 0)][0])
    alone = []
    for _ in range(count):
        alone += [0] + [-1] * int(rng.integers(1, 40))
    run1 = build_run(alone, {}, [0], {}, {}, data)
    write_run(out, 1, *run1)

    # Sparse channels, so updates post before the next block starts, restarted
    # over stale mailbox contents
    sparse = schedule(rng, 40000, [5, 7], (), idle=0.9)
    run2 = build_run(sparse, agc_words, [5, 7], {15000: (5, 0x170), 25000: (7, 0x0A0)}, {}, data)
    write_run(out, 2, *run2)

    # Channel 2 takes every even cycle and is restarted at a sweep of offsets
    # after the end of its fourth block, so one restart meets the channel's own
    # gain update. Channel 4 takes every odd cycle and settles from a low level
    # while idle channels restart on every fifth cycle, each at most once per
    # 256 cycles, so restarts also meet the updates of a channel left running.
    print("run 3: restart sweep against gain updates")
    sweep = 48
    restarts3 = {}
    first = 0
    for offset in range(sweep):
        cycle = first + 2 * (4 * BLOCK - 1) + 1 + offset
        restarts3[cycle] = (2, RST_AGC)
        first = cycle + APPLY_CYCLES + (cycle + APPLY_CYCLES) % 2
    cycles3 = first + 2 * 4 * BLOCK
    idle = [ch for ch in range(NUM_CH["small"], 64)]
    for cycle in range(5, cycles3, 5):
        if not any(c in restarts3 for c in (cycle - 1, cycle, cycle + 1)):
            restarts3[cycle] = (idle[(cycle // 5) % len(idle)], RST_AGC)
    data3 = {2: waveform(rng, cycles3, -20), 4: waveform(rng, cycles3, -45, step_at=cycles3 // 4, step_db=25)}
    slots3 = [2 if cycle % 2 == 0 else 4 for cycle in range(cycles3)]
    run3 = build_run(slots3, {}, [2, 4], restarts3, {}, data3)
    write_run(out, 3, *run3)

    # Runs of one channel in consecutive cycles, on enabled, disabled and, in the small build,
    # out-of-range channels, and across restarts
    print("run 4: input rule")
    cycles4 = 20000
    channels4 = [0, 3, 6, 9, 20, 63]
    data4 = {ch: waveform(rng, cycles4, -20) for ch in channels4}
    slots4 = []
    while len(slots4) < cycles4:
        if rng.random() < 0.08:
            slots4.append(-1)
        else:
            slots4 += [int(rng.choice(channels4))] * int(rng.choice([1, 1, 2, 3, 4, 5, 9]))
    slots4 = slots4[:cycles4]
    restarts4 = {}
    for cycle in range(400, cycles4 - 400, 997):
        if slots4[cycle] in (0, 3, 20) and slots4[cycle + 1] == slots4[cycle]:
            restarts4[cycle] = (slots4[cycle], RST_AGC)
    print(f"run 4: {len(restarts4)} restarts inside a run of one channel")
    run4 = build_run(slots4, {}, [0, 3, 6, 20, 63], restarts4, {}, data4)
    write_run(out, 4, *run4)

    # Switch posts of eight channels in eight consecutive cycles, each meeting a read of its own
    # channel and two meeting a bank 1 word of that channel too, then a second round back to bank 0
    print("run 5: switch posts")
    cycles5 = 6000
    channels5 = list(range(8))
    data5 = {ch: waveform(rng, cycles5, -20) for ch in channels5}
    slots5 = [cycle % 8 for cycle in range(cycles5)]
    bank1 = {-1: []}
    for ch in channels5:
        bank1[-1] += [(ch, CFGW_SPS, RST_SPS), (ch, CFGW_AGC, RST_AGC)]
    posts5 = {}
    for first, bank in ((1001, 1), (3001, 0)):
        for offset in range(8):
            cycle = first + offset
            posts5[cycle] = (slots5[cycle - 1], 20 + offset, bank)
    bank1[1002] = (1, CFGW_AGC, RST_AGC)
    bank1[1004] = (3, CFGW_AGC, RST_AGC)
    run5 = build_run(slots5, {}, channels5, {}, {}, data5, posts5, bank1)
    write_run(out, 5, *run5)
    (out / "runs.txt").write_text("6\n")


if __name__ == "__main__":
    main()
