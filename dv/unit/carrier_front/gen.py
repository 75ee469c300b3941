#!/usr/bin/env python3
"""Carrier front stimulus and expected outputs.

Writes stim.txt and expect.txt (one line per cycle, hex fields) into the
folder given as the first argument. The expected samples come from a
sample-by-sample model of the carrier NCO written from the interface
specification and an ideal complex rotation.
"""

import sys
from pathlib import Path

import numpy as np

NUM_CH = 64
SAMP_W = 12
PHASE_W = 16
FREQ_W = 24
THETA_W = FREQ_W + 1
SYMNUM_MOD = 1 << 16
LATENCY = 8
WRITE_STAGE = 2
RING_WRITE_DELAY = 4
LOOP_DELAY = 16
RESTART_PLAN = {(5, 0): 90, (5, 1): 60, (0, 0): 150}

rng = np.random.default_rng(20261220)


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Script:
    """One session of one channel: slots, loop frequencies and steps."""

    def __init__(self, slots, two_rate):
        self.slots = []
        self.loop_freq = []
        self.steps = {}
        ontime_next = True
        symnum = -1
        for index in range(slots):
            roll = rng.random()
            if roll < 0.1:
                count = 0
            elif roll < 0.1 + two_rate:
                count = 2
            else:
                count = 1
            ontime = 0
            samples = []
            for lane in range(count):
                if ontime_next:
                    symnum += 1
                    ontime |= 1 << lane
                ontime_next = not ontime_next
                if rng.random() < 0.05:
                    corner = rng.choice([-2048, 2047])
                    samples.append((int(corner), int(rng.choice([-2048, 2047]))))
                else:
                    samples.append(tuple(int(v) for v in rng.integers(-2048, 2048, 2)))
            self.slots.append((count, ontime, samples, symnum % SYMNUM_MOD))
            if rng.random() < 0.04:
                ahead = int(rng.integers(-3, 12))
                phase = int(rng.integers(0, 1 << PHASE_W))
                freq = int(rng.integers(-(1 << 17), 1 << 17))
                clear = int(rng.random() < 0.15)
                self.steps[index] = ((max(symnum, 0) + ahead) % SYMNUM_MOD, phase, freq, clear)
        self.loop_freq = [int(v) for v in rng.integers(-(1 << 19), 1 << 19, symnum + 2)]


class Channel:
    """Model state of one channel in the current session."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.theta = 0
        self.f_off = 0
        self.f_loop = 0
        self.ontime_count = 0
        self.box = None


def rotate(sample, theta):
    angle = 2.0 * np.pi * theta / (1 << THETA_W)
    value = complex(*sample) * np.exp(-1j * angle)
    out = []
    for part in (value.real, value.imag):
        out.append(int(min(max(np.floor(part + 0.5), -2048), 2047)))
    return tuple(out)


def main():
    out_dir = Path(sys.argv[1])
    cycles = []

    def new_cycle():
        cycles.append({"slot": None, "ring": None, "step": None, "restart": None})
        return len(cycles) - 1

    # Schedule: channel 3 alone, restart, then mixed traffic with channel 3
    # replayed, channel 7 on every second slot, and restarts of channels 0 and 5
    identity = Script(260, 0.3)
    sessions = {ch: [Script(200, 0.2)] for ch in (0, 5, 12, 33, 63)}
    sessions[7] = [Script(300, 0.3)]
    sessions[5] += [Script(120, 0.2), Script(100, 0.2)]
    sessions[0].append(Script(100, 0.2))
    sessions[3] = [identity, identity]
    restarts = []
    pending_restart = {}
    slot_at = {}

    def issue(ch, session, index):
        slot_at[new_cycle()] = (ch, session, index)

    print("gen: scheduling channel 3 alone on every second slot")
    for index in range(len(identity.slots)):
        issue(3, 0, index)
        new_cycle()
    for _ in range(12):
        new_cycle()
    restarts.append((new_cycle(), 3))
    for _ in range(20):
        new_cycle()

    print("gen: scheduling mixed traffic")
    session_of = {ch: 0 for ch in sessions}
    session_of[3] = 1
    cursor = {ch: 0 for ch in sessions}
    hold_until = {ch: 0 for ch in sessions}
    previous = None
    while any(cursor[ch] < len(sessions[ch][session_of[ch]].slots) for ch in sessions):
        cycle_no = len(cycles)
        candidates = [
            ch for ch in sessions
            if ch != previous and cycle_no >= hold_until[ch]
            and cursor[ch] < len(sessions[ch][session_of[ch]].slots)
        ]
        if not candidates or rng.random() < 0.08:
            new_cycle()
            previous = None
            continue
        ch = 7 if 7 in candidates else int(rng.choice(candidates))
        issue(ch, session_of[ch], cursor[ch])
        cursor[ch] += 1
        previous = ch
        script = sessions[ch][session_of[ch]]
        plan = RESTART_PLAN.get((ch, session_of[ch]))
        if plan and ch not in pending_restart and cursor[ch] >= plan and script.slots[cursor[ch] - 1][1]:
            # Restart two cycles after an on-time slot, so that it is caught
            # between its first and its last write stage
            pending_restart[ch] = len(cycles) + 1
        if ch in pending_restart and len(cycles) > pending_restart[ch] + 3:
            # Old-epoch slots arrive up to three cycles after the restart
            restart = pending_restart.pop(ch)
            restarts.append((restart, ch))
            session_of[ch] += 1
            cursor[ch] = 0
            hold_until[ch] = restart + 18
    for _ in range(LATENCY + 4):
        new_cycle()
    for cycle, ch in restarts:
        cycles[cycle]["restart"] = ch

    print(f"gen: {len(cycles)} cycles, restarts at {restarts}")

    # Walk the cycles in order and run the model
    chans = [Channel() for _ in range(NUM_CH)]
    epoch_now = [0] * NUM_CH
    epoch_at = []
    ring_writes = {}
    expect = [None] * (len(cycles) + LATENCY + 1)
    pair_index = {}

    for cycle in range(len(cycles)):
        entry = cycles[cycle]
        if cycle in slot_at:
            ch, session, index = slot_at[cycle]
            script = sessions[ch][session]
            if index in script.steps:
                entry["step"] = (ch,) + script.steps[index]
        if entry["restart"] is not None:
            epoch_now[entry["restart"]] ^= 1
        epoch_at.append(list(epoch_now))

    # Run the model in cycle order; posts land before the slot of the same
    # cycle looks, and a restart wins over a post
    for cycle in range(len(cycles)):
        entry = cycles[cycle]
        if entry["step"]:
            chans[entry["step"][0]].box = entry["step"][1:]
        if entry["restart"] is not None:
            chans[entry["restart"]].reset()
        if cycle not in slot_at:
            continue
        ch, session, index = slot_at[cycle]
        script = sessions[ch][session]
        count, ontime, samples, symnum = script.slots[index]
        state = chans[ch]
        slot_epoch = session & 1
        entry["slot"] = (ch, slot_epoch, count, ontime, samples, symnum)
        if slot_epoch != epoch_at[min(cycle + WRITE_STAGE, len(cycles) - 1)][ch]:
            expect[cycle + LATENCY] = ("bubble",)
            continue
        outs = []
        for lane in range(count):
            if (ontime >> lane) & 1:
                number = state.ontime_count
                if state.box is not None:
                    step_sym, phase, freq, clear = state.box
                    if (number - step_sym) % SYMNUM_MOD < SYMNUM_MOD // 2:
                        state.theta = (state.theta + (phase << (THETA_W - PHASE_W))) % (1 << THETA_W)
                        state.f_off = 0 if clear else wrap(state.f_off + freq, FREQ_W)
                        state.box = None
                if number >= LOOP_DELAY:
                    state.f_loop = script.loop_freq[number - LOOP_DELAY]
                state.ontime_count += 1
                ring_writes.setdefault(cycle + RING_WRITE_DELAY, []).append(
                    (ch, number % 16, script.loop_freq[number]))
            outs.append(rotate(samples[lane], state.theta))
            state.theta = (state.theta + state.f_off + state.f_loop) % (1 << THETA_W)
        tag = 0
        pair = 0
        if ch == 3:
            tag = session + 1
            pair = pair_index.setdefault(index, len(pair_index) + 1)
        expect[cycle + LATENCY] = ("v", ch, slot_epoch, count, ontime, symnum, outs, tag, pair)

    for cycle, writes in ring_writes.items():
        assert len(writes) == 1 and cycle < len(cycles)
        cycles[cycle]["ring"] = writes[0]

    print("gen: writing vectors")
    with open(out_dir / "stim.txt", "w") as stim:
        for cycle, entry in enumerate(cycles):
            fields = []
            if entry["slot"]:
                ch, epoch, count, ontime, samples, symnum = entry["slot"]
                lanes = samples + [(0, 0)] * (2 - len(samples))
                fields += [1, ch, epoch, count, ontime]
                for sample in lanes:
                    fields += [sample[0] & 0xFFF, sample[1] & 0xFFF]
                fields.append(symnum)
            else:
                fields += [0] * 10
            if entry["ring"]:
                ch, idx, data = entry["ring"]
                fields += [1, ch, idx, data & 0xFFFFFF]
            else:
                fields += [0] * 4
            if entry["step"]:
                ch, step_sym, phase, freq, clear = entry["step"]
                fields += [1, ch, step_sym, phase, freq & 0xFFFFFF, clear]
            else:
                fields += [0] * 6
            if entry["restart"] is not None:
                fields += [1, entry["restart"]]
            else:
                fields += [0, 0]
            epoch_vec = sum(bit << ch for ch, bit in enumerate(epoch_at[cycle]))
            fields.append(epoch_vec)
            stim.write(" ".join(f"{v:x}" for v in fields) + "\n")

    with open(out_dir / "expect.txt", "w") as exp:
        for cycle in range(len(cycles)):
            item = expect[cycle]
            if item is None:
                exp.write("0" + " 0" * 11 + "\n")
            elif item[0] == "bubble":
                exp.write("0" + " 0" * 11 + "\n")
            else:
                _, ch, epoch, count, ontime, symnum, outs, tag, pair = item
                lanes = outs + [(0, 0)] * (2 - len(outs))
                fields = [1, ch, epoch, count, ontime, symnum]
                for sample in lanes:
                    fields += [sample[0] & 0xFFF, sample[1] & 0xFFF]
                fields += [tag, pair]
                exp.write(" ".join(f"{v:x}" for v in fields) + "\n")
    print(f"gen: {sum(1 for e in expect if e and e[0] == 'v')} expected outputs, {sum(1 for e in expect if e and e[0] == 'bubble')} bubbles")


if __name__ == "__main__":
    main()
