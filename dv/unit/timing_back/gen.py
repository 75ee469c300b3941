#!/usr/bin/env python3
"""Stimulus and expected ring writes for the timing back unit testbench."""

import sys
from pathlib import Path

import numpy as np

A_REF_SQ = 512.0 ** 2
SYMNUM_MOD = 1 << 16
WRITE_LATENCY = 6
RATE_LIMIT = 2.0 ** -4
LARGE = 1024
CFGW_SPS, CFGW_TLOOP, CFGW_ACQ = 2, 6, 8
CFG_WORDS = 11
RST_TLOOP = 0x1299_0A9A
RST_ACQ = 0x0022_0A80


def nominal_interval(sps):
    k = 3 if sps >= 16 << 26 else 2 if sps >= 8 << 26 else 1 if sps >= 4 << 26 else 0
    return (sps << (3 - k)) & 0xFFFFFFFF


def gain(field):
    return (field & 0xFF) * 2.0 ** -(((field >> 8) & 0x1F) + 8)


def symbol_stream(rng, count, start, skip_mid, bias=0.0):
    """Matched-filter outputs: on-time symbol j, then the mid after it unless skipped.
    The kind is 0 for a mid output and 1 or 3 for an on-time output without or
    with the acquired mark; the first 40 and a few later ones lack the mark.
    Bit 2 adds the level hold to a few marked outputs, and a few outputs are
    raised to around twice A_ref, some beyond it.
    A bias moves every mid towards the symbol before it in the first half of the
    stream and towards the symbol after it in the second half."""
    points = (rng.integers(0, 2, (count + 1, 2)) * 2 - 1) * 512.0
    out = []
    for k in range(count):
        j = (start + k) % SYMNUM_MOD
        on = points[k] * rng.uniform(0.8, 1.05) + rng.normal(0, 60, 2)
        if rng.random() < 0.02:
            on *= 2.2
        kind = 3 if k >= 40 and rng.random() >= 0.02 else 1
        if kind == 3 and rng.random() < 0.03:
            kind = 7
        out.append((kind, j, on))
        if rng.random() >= skip_mid:
            lean = bias if k < count // 2 else -bias
            mid = (0.5 + lean) * points[k] + (0.5 - lean) * points[k + 1] + rng.normal(0, 120, 2)
            if rng.random() < 0.02:
                mid *= 2.2
            out.append((0, j, mid))
    return [(o, j, tuple(int(np.clip(round(v), -2048, 2047)) for v in y)) for (o, j, y) in out]


class Scenario:
    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.events = []
        self.epoch = {}
        self.restarts = {}
        self.sessions = {}
        self.used = {}
        self.cfg_used = set()
        self.posts = {}

    def session(self, cycle, ch, sps, tloop, acq, outputs):
        if ch in self.epoch:
            self.epoch[ch] ^= 1
            self.restarts.setdefault(ch, []).append(cycle)
            self.events.append((cycle, 1, ch))
            cycle += 1
        else:
            self.epoch[ch] = 0
        for word in range(CFG_WORDS):
            data = {CFGW_SPS: sps, CFGW_TLOOP: tloop, CFGW_ACQ: acq}.get(
                word, int(self.rng.integers(0, 1 << 32)))
            assert cycle + word not in self.cfg_used
            self.cfg_used.add(cycle + word)
            self.events.append((cycle + word, 2, ch, word, data))
        self.sessions.setdefault(ch, []).append({
            "tnom": nominal_interval(sps), "tloop": tloop, "acq": acq, "epoch": self.epoch[ch],
            "outputs": outputs, "next": 0, "slots": []})
        return cycle + CFG_WORDS

    def slot(self, cycle, ch, stale=False):
        assert cycle not in self.used and self.used.get(cycle - 1) != ch
        s = self.sessions[ch][-1]
        if stale:
            ontime, symnum, y = 1, 0, (100, -100)
            epoch = self.epoch[ch] ^ 1
        else:
            if s["next"] >= len(s["outputs"]):
                return False
            ontime, symnum, y = s["outputs"][s["next"]]
            s["next"] += 1
            s["slots"].append(cycle)
            epoch = self.epoch[ch]
        self.used[cycle] = ch
        self.events.append((cycle, 0, ch, epoch, ontime, y[0], y[1], symnum))
        return True

    def post(self, cycle, ch, symnum, acq):
        self.posts.setdefault(ch, []).append((cycle, symnum % SYMNUM_MOD, acq))
        self.events.append((cycle, 4, ch, symnum % SYMNUM_MOD, acq))

    def epoch_at(self, ch, cycle, first):
        return first ^ (sum(1 for t in self.restarts.get(ch, []) if t <= cycle) & 1)


def large(y):
    return any(not -LARGE <= v < LARGE for v in y)


def model(sc, ch):
    """Reference Gardner detector and PI filter, one write per landed on-time output."""
    sessions = sc.sessions[ch]
    restarts = sc.restarts.get(ch, [])
    timeline = [(t, 0, None, None) for t in restarts]
    timeline += [(t, 1, (symnum, acq), None) for (t, symnum, acq) in sc.posts.get(ch, [])
                 if t not in restarts]
    for number, s in enumerate(sessions):
        timeline += [(c, 2, number, out) for c, out in zip(s["slots"], s["outputs"])]
    writes = []
    mailbox = None
    state = None
    for cycle, kind, data, output in sorted(timeline, key=lambda e: (e[0], e[1])):
        if kind == 0:
            mailbox = None
            continue
        if kind == 1:
            mailbox = data
            continue
        s = sessions[data]
        if state is None or state["session"] != data:
            state = {"session": data, "prev": None, "mid": None, "integ": 0.0,
                     "tracking": False, "updates": 0}
        ontime, symnum, y = output
        if not ontime:
            state["mid"] = y
            continue
        if mailbox is not None and ((symnum - mailbox[0]) % SYMNUM_MOD) < SYMNUM_MOD // 2:
            state["tracking"] = not mailbox[1]
            mailbox = None
        tn = s["tnom"] / 2.0 ** 30
        boost = (s["acq"] >> 16) & 7
        gp = gain(s["tloop"]) * (1 if state["tracking"] else 2.0 ** boost)
        gi = gain(s["tloop"] >> 16) * (1 if state["tracking"] else 2.0 ** (2 * boost))
        prev, mid = state["prev"], state["mid"]
        if prev is not None and mid is not None and ontime == 3 and not large(y) and not large(mid):
            e = (mid[0] * (prev[0] - y[0]) + mid[1] * (prev[1] - y[1])) / A_REF_SQ
            v = state["integ"] + tn * gp * e
            # the integrator is kept in units of T, so its rate limit scales with T_nom
            state["integ"] = min(max(state["integ"] + tn * gi * e, -tn * RATE_LIMIT), tn * RATE_LIMIT)
            state["updates"] += 1
        else:
            v = state["integ"]
        state["prev"] = y
        state["mid"] = None
        landed = sc.epoch_at(ch, cycle + WRITE_LATENCY, sessions[0]["epoch"]) == s["epoch"]
        if landed:
            t_out = tn + min(max(v, -tn / 32), tn / 32)
            writes.append((cycle + WRITE_LATENCY, symnum % 16, t_out * 2.0 ** 30, state["updates"]))
    return writes


def count_holds(sc):
    outputs = [o for sessions in sc.sessions.values() for s in sessions for o in s["outputs"]]
    held = sum(1 for kind, _j, _y in outputs if kind == 7)
    big = sum(1 for kind, _j, y in outputs if large(y))
    return held, big


def build(out):
    sc = Scenario(77)
    rng = sc.rng

    # Channel 0 on every even cycle, with gear changes
    t = sc.session(0, 0, int(2.0 * 2 ** 26), RST_TLOOP, RST_ACQ,
                   symbol_stream(rng, 20000, SYMNUM_MOD - 8, 0.1))
    configs = {
        1: (int(3.3 * 2 ** 26), RST_TLOOP, RST_ACQ, 0.0),
        2: (int(7.7 * 2 ** 26), 0x1480_0C90, 0x0003_0000, 0.2),
        3: (int(12.0 * 2 ** 26), 0x00FF_00FF, 0x0007_0000, 0.1),
        4: (int(31.0 * 2 ** 26), 0x1001_0F40, 0x0000_0000, 0.5),
    }
    for ch, (sps, tloop, acq, skip) in configs.items():
        t = sc.session(t, ch, sps, tloop, acq, symbol_stream(rng, 8000, rng.integers(0, SYMNUM_MOD), skip))
    start = t + 2
    start += start % 2
    stop = start + 44000
    restart_at = start + 20001
    resume_at = None
    gear_plan = [(start + 6000, 2600, 0), (start + 16000, 7900, 1), (start + 16002, 8200, 0),
                 (start + 30000, 14000, 1)]
    for (c, symnum, acq) in gear_plan:
        sc.post(c, 0, SYMNUM_MOD - 8 + symnum, acq)
    sc.post(start + 9000, 2, 0, 0)
    sc.post(restart_at - 3, 2, 0, 0)
    sc.post(restart_at, 2, 0, 0)
    sc.post(start + 5001, 3, 0, 1)

    for c in range(start, stop):
        if c == restart_at:
            resume_at = sc.session(c, 2, int(5.5 * 2 ** 26), 0x1290_0A80, 0x0002_0000,
                                   symbol_stream(rng, 6000, 0, 0.1)) + 6
            continue
        if c % 2 == 0:
            sc.slot(c, 0)
        elif restart_at < c < restart_at + 8:
            sc.slot(c, 2, stale=True)
        elif rng.random() < 0.9:
            # A ring write in the restart cycle itself would race the testbench's
            # epoch flip, so no slot of channel 2 lands its write there
            pool = [ch for ch in (1, 2, 3, 4)
                    if not (ch == 2 and restart_at <= c and (resume_at is None or c < resume_at))
                    and not (ch == 2 and c == restart_at - WRITE_LATENCY)]
            sc.slot(c, int(rng.choice(pool)))

    # Channel 5 at T_nom 1.85 drives its integrator into the limit and back out
    limit_rng = np.random.default_rng(78)
    t = sc.session(stop, 5, int(3.7 * 2 ** 26), 0x1290_0A80, 0x0002_0000,
                   symbol_stream(limit_rng, 4000, 100, 0.0, bias=0.2))
    limit_start = t + 2 + t % 2
    limit_stop = limit_start + 16000
    print(f"gen: channel 5 drives the integrator limit from cycle {limit_start}")
    for c in range(limit_start, limit_stop, 2):
        sc.slot(c, 5)
    last_cycle = limit_stop + 20

    out.mkdir(parents=True, exist_ok=True)
    with open(out / "stim.txt", "w") as f:
        f.write(f"{last_cycle}\n")
        for ev in sorted(sc.events, key=lambda e: (e[0], -e[1])):
            ev = list(ev) + [0] * (8 - len(ev))
            f.write(" ".join(str(int(v)) for v in ev) + "\n")
    total = 0
    with open(out / "expected.txt", "w") as f:
        for ch in sorted(sc.sessions):
            for cycle, idx, value, updates in model(sc, ch):
                f.write(f"{ch} {cycle} {idx} {value:.6f} {updates}\n")
                total += 1
    print(f"gen: {len(sc.events)} events over {last_cycle} cycles, {total} expected ring writes")
    held, big = count_holds(sc)
    print(f"gen: {held} on-time outputs carry the level hold, {big} outputs are beyond twice A_ref")
    if held == 0 or big == 0:
        sys.exit("gen: no level hold or large output in the stimulus")


if __name__ == "__main__":
    build(Path(sys.argv[1]))
