#!/usr/bin/env python3
"""Stimulus and expected outputs for the timing front unit testbench."""

import sys
from pathlib import Path

import numpy as np

ONE = 1 << 30
LOOP_DELAY = 16
SYMNUM_MOD = 1 << 16
RING_LATENCY = 21
FRONT_WRITE_STAGE = 2
MU_SHIFT = 14
SAMPLE_MIN, SAMPLE_MAX = -2048, 2047

CFGW_SPS = 2
CFG_WORDS = 11


def sps_word(sps):
    return int(round(sps * (1 << 26)))


def nominal_interval(sps):
    """T_nom = r / 2 in Q2.30, with k chosen by the thresholds 4, 8 and 16."""
    if sps >= 16 << 26:
        k = 3
    elif sps >= 8 << 26:
        k = 2
    elif sps >= 4 << 26:
        k = 1
    else:
        k = 0
    return (sps << (3 - k)) & 0xFFFFFFFF


def ring_value(base, amp, seed, symbol):
    """Correction that the testbench writes for a symbol (same hash in the testbench)."""
    h = (symbol * 2654435761 + seed) & 0xFFFFFFFF
    return base + ((h >> 8) % (2 * amp + 1)) - amp


def lagrange(x3, x2, x1, x0, mu):
    """Ideal cubic Lagrange interpolation, only used to bound the integer model."""
    c0 = -mu * (mu - 1) * (mu - 2) / 6
    c1 = (mu + 1) * (mu - 1) * (mu - 2) / 2
    c2 = -(mu + 1) * mu * (mu - 2) / 2
    c3 = (mu + 1) * mu * (mu - 1) / 6
    return c0 * x3 + c1 * x2 + c2 * x1 + c3 * x0


def fits(value, bits):
    return -(1 << (bits - 1)) <= value < (1 << (bits - 1))


def sixth(x):
    """x / 6 in units of 1/256, rounded: floor((43691 x + 512) / 2^10)."""
    return (43691 * x + 512) >> 10


def taps(x3, x2, x1, x0):
    """Linear, square and cubic taps in units of 1/8."""
    s3, s0 = sixth(x3), sixth(x0)
    w1 = (256 * x1 - 128 * x2 - 2 * s3 - s0 + 16) >> 5
    w2 = 4 * (x3 + x1 - 2 * x2)
    w3 = (128 * x2 - 128 * x1 - s3 + s0 + 16) >> 5
    assert fits(w1, 16) and fits(w2, 16) and fits(w3, 16)
    return w1, w2, w3


def interpolate(x3, x2, x1, x0, m):
    """Integer interpolator output for a 16-bit fraction m = mu * 2^16."""
    w1, w2, w3 = taps(x3, x2, x1, x0)
    m2 = (m * m) >> 16
    cube = (w3 * m) >> 14
    total = (x2 << 19) + (1 << 18) + w1 * m + w2 * m2 + ((cube * m2) >> 2)
    return min(max(total >> 19, SAMPLE_MIN), SAMPLE_MAX)


def run_session(samples, tnom, ring):
    """Reference timing front for one session; returns one entry per input sample."""
    tau = 0
    interval = tnom
    next_mid = False
    ontime_total = 0
    history = [(0, 0), (0, 0), (0, 0)]
    slots = []
    for x0 in samples:
        x3, x2, x1 = history
        lanes = []
        ontime_bits = 0
        symnum = None
        while tau < ONE:
            m = tau >> MU_SHIFT
            y = tuple(interpolate(x3[k], x2[k], x1[k], x0[k], m) for k in range(2))
            ideal = tuple(lagrange(x3[k], x2[k], x1[k], x0[k], tau / ONE) for k in range(2))
            if not next_mid:
                number = ontime_total % SYMNUM_MOD
                ontime_bits |= 1 << len(lanes)
                symnum = number
                if ontime_total >= LOOP_DELAY:
                    interval = ring((number - LOOP_DELAY) % SYMNUM_MOD)
                ontime_total += 1
            lanes.append((y, ideal))
            next_mid = not next_mid
            tau += interval
        tau -= ONE
        assert len(lanes) <= 2 and 0 <= tau < 4 * ONE
        if symnum is None:
            symnum = (ontime_total - 1) % SYMNUM_MOD
        while len(lanes) < 2:
            lanes.append(None)
        slots.append((len([l for l in lanes if l is not None]), ontime_bits, symnum, lanes))
        history = [x2, x1, x0]
    return slots


class Scenario:
    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.events = []
        self.slots = {}
        self.restarts = {}
        self.epoch = {}
        self.sessions = {}

    def session(self, cycle, ch, sps, base, amp, seed, stream):
        """Open a session: restart (unless first), config broadcast, ring parameters."""
        if ch in self.epoch:
            self.epoch[ch] ^= 1
            self.restarts.setdefault(ch, []).append(cycle)
            self.events.append((cycle, 1, ch, 0, 0, 0))
            cycle += 1
        else:
            self.epoch[ch] = 0
        self.events.append((cycle, 3, ch, base, amp, seed))
        for word in range(CFG_WORDS):
            data = sps if word == CFGW_SPS else int(self.rng.integers(0, 1 << 32))
            self.events.append((cycle + word, 2, ch, word, data, 0))
        info = {"sps": sps, "base": base, "amp": amp, "seed": seed, "stream": stream,
                "epoch": self.epoch[ch], "samples": []}
        self.sessions.setdefault(ch, []).append(info)
        return cycle + CFG_WORDS

    def slot(self, cycle, ch, stale=False):
        assert cycle not in self.slots
        assert self.slots.get(cycle - 1, (None,))[0] != ch
        epoch = self.epoch[ch] ^ (1 if stale else 0)
        session = self.sessions[ch][-1] if not stale else self.sessions[ch][-2]
        sample = session["stream"](len(session["samples"]) if not stale else 0)
        if not stale:
            session["samples"].append((cycle, sample))
        self.slots[cycle] = (ch, epoch, sample)
        self.events.append((cycle, 0, ch, epoch, sample[0], sample[1]))

    def epoch_at(self, ch, cycle, first_epoch):
        flips = sum(1 for t in self.restarts.get(ch, []) if t <= cycle)
        return first_epoch ^ (flips & 1)


def tone_stream(rng, amplitude, noise):
    freq_i, freq_q = rng.uniform(0.02, 0.2, 2)
    phase = rng.uniform(0, 2 * np.pi)
    k = np.arange(400000)
    i = amplitude * np.cos(2 * np.pi * freq_i * k + phase) + rng.normal(0, noise, k.size)
    q = amplitude * np.sin(2 * np.pi * freq_q * k) + rng.normal(0, noise, k.size)
    values = np.clip(np.round(np.stack([i, q], axis=1)), -2048, 2047).astype(int).tolist()

    def sample(k):
        return tuple(values[k])

    return sample


def full_scale_stream(rng):
    values = rng.integers(-2048, 2048, (400000, 2)).tolist()

    def sample(k):
        return tuple(values[k])

    return sample


def build(out):
    sc = Scenario(2024)
    rng = sc.rng
    ppm_inputs = 140000

    # Exactly 2.0 samples per symbol, 200 ppm fast and slow, each on every second cycle
    sps2 = sps_word(2.0)
    tnom2 = nominal_interval(sps2)
    t = 0
    t = max(t, sc.session(0, 0, sps2, int(round(tnom2 * (1 - 200e-6))), 1500, 11,
                          tone_stream(rng, 900, 60)))
    t = max(t, sc.session(t, 1, sps2, int(round(tnom2 * (1 + 200e-6))), 1500, 12,
                          tone_stream(rng, 900, 60)))
    start = t + 4
    for k in range(ppm_inputs):
        sc.slot(start + 2 * k, 0)
        sc.slot(start + 2 * k + 1, 1)
    t = start + 2 * ppm_inputs + 10

    # One channel alone, then the same stream among others
    alone_inputs = 6000
    alone_sps = sps_word(3.1)
    alone_base = int(round(nominal_interval(alone_sps) * (1 + 1.3e-3)))
    alone_stream = tone_stream(rng, 700, 80)
    t = sc.session(t, 2, alone_sps, alone_base, 90000, 21, alone_stream)
    t += 4
    for k in range(alone_inputs):
        sc.slot(t + 2 * k, 2)
    t += 2 * alone_inputs + 10

    mix = {
        3: (sps_word(5.7), 1.8e-3, 40000, tone_stream(rng, 1200, 30)),
        4: (sps_word(4.0), -0.9e-3, 20000, tone_stream(rng, 1000, 40)),
        6: (sps_word(31.9), 0.5e-3, 60000, full_scale_stream(rng)),
        7: (sps_word(16.0), -1.5e-3, 30000, tone_stream(rng, 1500, 100)),
    }
    session_start = t
    for ch, (sps, ppm, amp, stream) in mix.items():
        base = int(round(nominal_interval(sps) * (1 + ppm)))
        t = max(t, sc.session(session_start + 12 * (ch - 3), ch, sps, base, amp, 30 + ch, stream))
    t = max(t, sc.session(session_start + 60, 5, alone_sps, alone_base, 90000, 21, alone_stream))
    t += 4

    mix_cycles = 40000
    restart_at = t + mix_cycles // 2
    resume_at = None
    odd_pool = [3, 5, 6, 7]
    for c in range(t, t + mix_cycles):
        if c == restart_at:
            resume_at = sc.session(c, 3, sps_word(9.37), int(round(nominal_interval(sps_word(9.37)) * (1 - 2.2e-3))),
                                   50000, 77, tone_stream(rng, 800, 50)) + 8
            continue
        if restart_at < c < restart_at + 8 and (c - restart_at) % 2 == 1:
            sc.slot(c, 3, stale=True)
            continue
        if c % 2 == 0:
            if rng.random() < 0.9:
                sc.slot(c, 4)
        else:
            pool = [ch for ch in odd_pool
                    if not (ch == 3 and resume_at is None and restart_at <= c)
                    and not (ch == 3 and resume_at is not None and c < resume_at)
                    and not (ch == 5 and len(sc.sessions[5][-1]["samples"]) >= alone_inputs)]
            if pool and rng.random() < 0.95:
                sc.slot(c, int(rng.choice(pool)))
    t += mix_cycles + 10
    last_cycle = t + 60

    # Reference outputs for every session, with the in-flight cut at a restart
    expected = {}
    totals = {"slots": 0, "double": 0, "empty": 0, "deviation": 0.0}
    for ch, sessions in sc.sessions.items():
        lines = []
        for s in sessions:
            live = [(c, smp) for (c, smp) in s["samples"]
                    if sc.epoch_at(ch, c + FRONT_WRITE_STAGE, sessions[0]["epoch"]) == s["epoch"]]
            tnom = nominal_interval(s["sps"])

            def ring(symbol, s=s):
                return ring_value(s["base"], s["amp"], s["seed"], symbol)

            slots = run_session([smp for (_, smp) in live], tnom, ring)
            for (cycle, _), (count, ontime, symnum, lanes) in zip(live, slots):
                vals = []
                for lane in lanes:
                    if lane is None:
                        vals += [0, 0]
                        continue
                    y, ideal = lane
                    vals += list(y)
                    for got, want in zip(y, ideal):
                        deviation = abs(got - min(max(want, SAMPLE_MIN), SAMPLE_MAX))
                        totals["deviation"] = max(totals["deviation"], deviation)
                lines.append((cycle, count, ontime, symnum, vals))
                totals["slots"] += 1
                totals["double"] += count == 2
                totals["empty"] += count == 0
        expected[ch] = lines

    cfg_cycles = [e[0] for e in sc.events if e[1] == 2]
    assert len(cfg_cycles) == len(set(cfg_cycles)), "two config words in one cycle"

    out.mkdir(parents=True, exist_ok=True)
    with open(out / "stim.txt", "w") as f:
        f.write(f"{last_cycle}\n")
        for ev in sorted(sc.events, key=lambda e: (e[0], -e[1])):
            f.write(" ".join(str(int(v)) for v in ev) + "\n")
    with open(out / "expected.txt", "w") as f:
        for ch, lines in sorted(expected.items()):
            for cycle, count, ontime, symnum, vals in lines:
                f.write(f"{ch} {cycle} {count} {ontime} {symnum} " + " ".join(map(str, vals)) + "\n")
    print(f"gen: {len(sc.events)} events over {last_cycle} cycles, {totals['slots']} expected slots, "
          f"{totals['double']} with two outputs, {totals['empty']} with none")
    print(f"gen: integer interpolator within {totals['deviation']:.3f} LSB of the ideal Lagrange output")
    assert totals["deviation"] < 1.0, "integer interpolator more than one LSB from the ideal output"

    for ch, sessions in sorted(sc.sessions.items()):
        print(f"gen: channel {ch}: {len(sessions)} session(s), {len(expected[ch])} slots")


if __name__ == "__main__":
    build(Path(sys.argv[1]))
