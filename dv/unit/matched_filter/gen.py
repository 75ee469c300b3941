#!/usr/bin/env python3
"""Matched filter and symbol gain stimulus and expected outputs.

Writes stim.txt and expect.txt (one line per cycle, hex fields) into the
folder given as the first argument. The model filters each channel's own
sample history, applies the symbol gain in the fixed-point form below and runs
the block power loop, all per channel and sample by sample.

Fixed-point form of the gain, for a filter sum Y in 2^-15 input units and a
gain Gs in 1/64 units with e = floor(Gs / 64) and f = Gs mod 64:
  V = clamp(floor(Y * 2^(e - 7)), -2^19, 2^19 - 1)
  M = round(2^(f / 64) * 2^15)
  out = sat12(floor((V * M + 2^22) / 2^23))
Block power loop, per 32 on-time outputs with sum S of I^2 + Q^2:
  L = log2(S) in 1/64 units: leading one, 8 bits below it, plus the
      correction round(256 (log2(1 + m) - m)) at the middle m of each
      sixteenth of the octave, rounded to 1/64
  Gs(c + 2) = clamp(Gs(c + 1) + floor((23 * 64 - L) / 4), -512, 511)
Level hold: the on-time outputs of block c + 2 are held when the update from
block c (c >= 11) is above 32 or below -32 in 1/64 units.
"""

import math
import sys
from pathlib import Path

import numpy as np

NUM_CH = 64
TAPS = 33
UNIQUE = 17
LATENCY = 7
VALID_STAGES = (1, 4)
BLOCK = 32
CFGW_MODE = 1
SYMNUM_MOD = 1 << 16
RESTART_PLAN = {(5, 0): 120, (5, 1): 150, (0, 0): 200}

rng = np.random.default_rng(7331)


def rrc(rolloff, scale):
    """Root-raised-cosine taps at 2 samples per symbol, h[0] .. h[16]."""
    taps = []
    for n in range(UNIQUE):
        t = (n - 16) / 2.0
        if abs(t) < 1e-12:
            value = 1.0 - rolloff + 4 * rolloff / math.pi
        elif abs(abs(t) - 1 / (4 * rolloff)) < 1e-9:
            value = rolloff / math.sqrt(2) * ((1 + 2 / math.pi) * math.sin(math.pi / (4 * rolloff))
                                              + (1 - 2 / math.pi) * math.cos(math.pi / (4 * rolloff)))
        else:
            value = (math.sin(math.pi * t * (1 - rolloff)) + 4 * rolloff * t * math.cos(math.pi * t * (1 + rolloff))) / (
                math.pi * t * (1 - (4 * rolloff * t) ** 2))
        taps.append(value)
    taps = np.array(taps)
    return [int(round(v)) for v in taps / taps[-1] * scale]


def exp2_mantissa(frac):
    return int(math.floor(2 ** (frac / 64) * 32768 + 0.5))


def log2_64(value):
    if value == 0:
        return 0
    exponent = value.bit_length() - 1
    mant = ((value << 8) >> exponent) & 0xFF
    segment = mant >> 4
    middle = (segment + 0.5) / 16
    correction = int(math.floor(256 * (math.log2(1 + middle) - middle) + 0.5))
    return exponent * 64 + ((mant + correction + 2) >> 2)


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def apply_gain(total, gain):
    shift = gain >> 6
    mant = exp2_mantissa(gain & 63)
    right = 7 - shift
    value = sat(total >> right, 20)
    return sat((value * mant + (1 << 22)) >> 23, 12)


class Script:
    """One session of one channel: slots of shaped QPSK samples."""

    def __init__(self, slots, two_rate, amplitude, rrc_set, step=None):
        self.rrc_set = rrc_set
        pulse = np.array(rrc(0.2, 1.0) + rrc(0.2, 1.0)[-2::-1], dtype=float)
        pulse /= np.sqrt(np.sum(pulse ** 2))
        symbols = (rng.choice([-1, 1], 2 * slots) + 1j * rng.choice([-1, 1], 2 * slots))
        upsampled = np.zeros(4 * slots, dtype=complex)
        upsampled[::2] = symbols
        wave = np.convolve(upsampled, pulse)[: 4 * slots] * amplitude
        wave += (rng.normal(size=wave.size) + 1j * rng.normal(size=wave.size)) * amplitude * 0.05
        # a level step at a sample, with its gain
        if step is not None:
            wave[step[0]:] *= step[1]
        samples = [(sat(int(round(v.real)), 12), sat(int(round(v.imag)), 12)) for v in wave]
        self.slots = []
        ontime_next = True
        symnum = -1
        position = 0
        for _ in range(slots):
            roll = rng.random()
            count = 0 if roll < 0.08 else (2 if roll < 0.08 + two_rate else 1)
            ontime = 0
            lanes = []
            for lane in range(count):
                if ontime_next:
                    symnum += 1
                    ontime |= 1 << lane
                ontime_next = not ontime_next
                lanes.append(samples[position])
                position += 1
            self.slots.append((count, ontime, lanes, symnum % SYMNUM_MOD))


STEP_BLOCK = 9
TRACK_BLOCK = 11


class Channel:
    """Model state of one channel in the current session."""

    def __init__(self):
        self.history = []
        self.ontime_outputs = 0
        self.gains = [0, 0]
        self.holds = {}
        self.block_power = 0

    def visit(self, coefs, count, ontime, lanes):
        if count == 0:
            return None
        self.history.extend(lanes)
        target = len(self.history) - 1
        if count == 2 and ontime & 1:
            target -= 1
        window = [self.history[target - k] if target - k >= 0 else (0, 0) for k in range(TAPS)]
        taps = coefs + coefs[-2::-1]
        total_i = sum(h * x[0] for h, x in zip(taps, window))
        total_q = sum(h * x[1] for h, x in zip(taps, window))
        is_ontime = ontime != 0
        block = (self.ontime_outputs - (0 if is_ontime else 1)) // BLOCK
        gain = self.gains[max(block, 0)]
        out = (apply_gain(total_i, gain), apply_gain(total_q, gain))
        ideal = [min(2047, max(-2048, math.floor(t * 2 ** (gain / 64) / 32768 + 0.5))) for t in (total_i, total_q)]
        assert all(abs(a - b) <= 1 for a, b in zip(out, ideal)), "fixed-point gain strays from 2^Gs"
        acquired = is_ontime and block >= TRACK_BLOCK
        held = is_ontime and self.holds.get(block, False)
        if is_ontime:
            self.block_power += out[0] ** 2 + out[1] ** 2
            if self.ontime_outputs % BLOCK == BLOCK - 1:
                # Blocks 0 to 8 and 10 leave the gain, block 9 applies the
                # whole correction and later blocks a quarter of it
                error = 23 * 64 - log2_64(self.block_power)
                if block == STEP_BLOCK:
                    delta = (error + 1) >> 1
                elif block >= TRACK_BLOCK:
                    delta = (error + 2) >> 2
                    self.holds[block + 2] = abs(delta) > 32
                else:
                    delta = 0
                self.gains.append(max(-512, min(511, self.gains[-1] + delta)))
                self.block_power = 0
            self.ontime_outputs += 1
        return out, is_ontime, acquired, held


def main():
    out_dir = Path(sys.argv[1])
    coef_sets = [rrc(0.2, 11000), rrc(0.35, 9000), [int(v) for v in rng.integers(-3000, 3000, UNIQUE)], rrc(0.2, 30000)]
    cycles = []

    def new_cycle():
        cycles.append({"slot": None, "coef": None, "cfg": None, "restart": None})
        return len(cycles) - 1

    # Load the coefficient sets and each channel's set
    print("gen: loading coefficients and channel sets")
    for _ in range(2):
        new_cycle()
    identity = Script(420, 0.3, 160.0, 0)
    sessions = {
        0: [Script(380, 0.2, 300.0, 1), Script(200, 0.2, 400.0, 0)],
        5: [Script(260, 0.2, 900.0, 3), Script(300, 0.2, 60.0, 2), Script(200, 0.2, 200.0, 1)],
        12: [Script(380, 0.2, 6.0, 0)],
        63: [Script(900, 0.2, 1500.0, 3)],
        7: [Script(1100, 0.3, 250.0, 0, step=(1000, 6.0))],
        3: [identity, identity],
    }
    for set_index, coefs in enumerate(coef_sets):
        for tap, value in enumerate(coefs):
            cycles[new_cycle()]["coef"] = (set_index, tap, value)
    for ch, scripts in sessions.items():
        cycles[new_cycle()]["cfg"] = (ch, CFGW_MODE, 0x3301 | (scripts[0].rrc_set << 4))
    for _ in range(4):
        new_cycle()

    restarts = []
    pending_restart = {}
    slot_at = {}

    def issue(ch, session, index):
        slot_at[new_cycle()] = (ch, session, index)

    print("gen: scheduling channel 3 alone on every second slot")
    for index in range(len(identity.slots)):
        issue(3, 0, index)
        new_cycle()
    for _ in range(14):
        new_cycle()
    restarts.append((new_cycle(), 3))
    cycles[new_cycle()]["cfg"] = (3, CFGW_MODE, 0x3301)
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
        if not candidates or rng.random() < 0.05:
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
    session_count = {ch: 0 for ch in sessions}
    for cycle, ch in restarts:
        session_count[ch] += 1
        if ch != 3:
            new_set = sessions[ch][session_count[ch]].rrc_set
            cycles[cycle + 2]["cfg"] = (ch, CFGW_MODE, 0x3301 | (new_set << 4))
    print(f"gen: {len(cycles)} cycles, restarts at {restarts}")

    epoch_now = [0] * NUM_CH
    epoch_at = []
    for entry in cycles:
        if entry["restart"] is not None:
            epoch_now[entry["restart"]] ^= 1
        epoch_at.append(list(epoch_now))

    # Run the model in cycle order
    chans = [Channel() for _ in range(NUM_CH)]
    rrc_set = [0] * NUM_CH
    expect = [None] * (len(cycles) + LATENCY + 1)
    def model_slot(cycle, entry):
        ch, session, index = slot_at[cycle]
        count, ontime, lanes, symnum = sessions[ch][session].slots[index]
        slot_epoch = session & 1
        entry["slot"] = (ch, slot_epoch, count, ontime, lanes, symnum)
        last = len(cycles) - 1
        if any(slot_epoch != epoch_at[min(cycle + stage, last)][ch] for stage in VALID_STAGES):
            expect[cycle + LATENCY] = ("bubble",)
            return
        result = chans[ch].visit(coef_sets[rrc_set[ch]], count, ontime, lanes)
        if result is None:
            return
        (out_i, out_q), is_ontime, acquired, held = result
        tag = session + 1 if ch == 3 else 0
        expect[cycle + LATENCY] = ("v", ch, slot_epoch, int(is_ontime), out_i, out_q,
                                   (symnum - 8) % SYMNUM_MOD, tag, index + 1 if tag else 0,
                                   int(acquired), int(held))

    for cycle, entry in enumerate(cycles):
        if entry["restart"] is not None:
            chans[entry["restart"]] = Channel()
        if cycle in slot_at:
            model_slot(cycle, entry)
        if entry["cfg"]:
            rrc_set[entry["cfg"][0]] = (entry["cfg"][2] >> 4) & 3

    for ch in sorted(sessions):
        print(f"gen: channel {ch} gains per block {chans[ch].gains[:16]}")

    print("gen: writing vectors")
    with open(out_dir / "stim.txt", "w") as stim:
        for cycle, entry in enumerate(cycles):
            fields = []
            if entry["slot"]:
                ch, epoch, count, ontime, lanes, symnum = entry["slot"]
                lanes = lanes + [(0, 0)] * (2 - len(lanes))
                fields += [1, ch, epoch, count, ontime]
                for sample in lanes:
                    fields += [sample[0] & 0xFFF, sample[1] & 0xFFF]
                fields.append(symnum)
            else:
                fields += [0] * 10
            if entry["coef"]:
                set_index, tap, value = entry["coef"]
                fields += [1, set_index, tap, value & 0xFFFF]
            else:
                fields += [0] * 4
            if entry["cfg"]:
                ch, word, data = entry["cfg"]
                fields += [1, ch, word, data]
            else:
                fields += [0] * 4
            fields += [1, entry["restart"]] if entry["restart"] is not None else [0, 0]
            fields.append(sum(bit << ch for ch, bit in enumerate(epoch_at[cycle])))
            stim.write(" ".join(f"{v:x}" for v in fields) + "\n")

    with open(out_dir / "expect.txt", "w") as exp:
        for cycle in range(len(cycles)):
            item = expect[cycle]
            if item is None:
                exp.write("0" + " 0" * 10 + "\n")
            elif item[0] == "bubble":
                exp.write("0" + " 0" * 10 + "\n")
            else:
                _, ch, epoch, is_ontime, out_i, out_q, symnum, tag, pair, acquired, held = item
                fields = [1, ch, epoch, is_ontime, out_i & 0xFFF, out_q & 0xFFF, symnum, tag, pair,
                          acquired, held]
                exp.write(" ".join(f"{v:x}" for v in fields) + "\n")
    print(f"gen: {sum(1 for e in expect if e and e[0] == 'v')} expected outputs, {sum(1 for e in expect if e and e[0] == 'bubble')} bubbles")
    marked = sum(1 for e in expect if e and e[0] == 'v' and e[9])
    print(f"gen: {marked} outputs marked as acquired")
    if marked == 0:
        sys.exit("gen: no channel reaches the acquired mark")
    held = sum(1 for e in expect if e and e[0] == 'v' and e[10])
    print(f"gen: {held} outputs carry the level hold")
    if held == 0:
        sys.exit("gen: no channel reaches the level hold")


if __name__ == "__main__":
    main()
