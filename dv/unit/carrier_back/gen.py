#!/usr/bin/env python3
"""Carrier back unit vectors: interleaved symbol slots, mode posts and the loop model."""
import sys
import numpy as np

OUT = sys.argv[1] if len(sys.argv) > 1 else "."
RNG = np.random.default_rng(4242)
A_REF = 512.0
CM_FREQ, CM_ACQ, CM_TRACK, CM_HOLD = 0, 1, 2, 3
CLOOP = 0x1296_0993
# Channel 0 runs twice the proportional gain of its odd-slot neighbours, so a
# stage that reads a neighbour's gain shows up in its ring writes
CLOOP_WIDE = 0x1096_0893
ACQ = 0x0022_0A80
NUM_CYCLES = 16000
START = 40
RING_LATENCY = 10
LARGE = 1024
LIMIT = 32.0
ERROR_LIMIT = {2: 32.0, 4: 32.0, 8: 4.0}
NUM_CH = 8
# On-time output n carries symbol n - 8, and outputs from 352 on are marked as
# acquired. The 8PSK frequency loop starts 256 outputs after the mark.
OUTPUT_LEAD = 8
ACQUIRED_OUTPUT = 352
FLL_START = {2: 0, 4: 0, 8: 256}
# Smallest detector output that a step check resolves, 400 ring LSB at the
# reset FLL gain, with a margin
ERROR_VISIBLE = 0.1
# Frequency-mode outputs at and above A_ref on channels of their own, after the
# main stimulus: channel, M and the range of the output amplitude in A_ref. The
# BPSK and QPSK ranges contain the 8PSK one and go on up to where their detector
# outputs pass 4 as well. The 8PSK range ends low because the rounding error of
# the RTL's squares grows with the level and would exceed the step tolerance.
STRONG = {1: (8, 0.95, 1.22), 2: (2, 0.95, 1.85), 4: (4, 0.95, 1.85)}
STRONG_CYCLES = 700
STRONG_ESN0 = 25
STRONG_MIN_COUNT = 20
MOD_FIELD = {2: 0, 4: 1, 8: 2}
# Sessions that run from on-time output 0, marked as acquired from output 352
# on. Positions are on-time output numbers: posts as (posted at, takes effect
# at, mode, clear), MODE.MOD changes as (first output, M), outputs after which
# the next visit is forced two cycles later, and output ranges in which the
# detector must show (most outputs beyond ERROR_VISIBLE) to prove the gate.
QUIET_CYCLES = 20
LATE = {
    # 8PSK late start, then a loss of lock back to frequency mode
    1: dict(m=8, f0=0.012, esn0=25, start=0, last=1128,
            posts=[(628, 688, CM_HOLD, 0), (708, 748, CM_ACQ, 0), (828, 888, CM_FREQ, 1)],
            back=range(604, 612), edges=[607, 608], visible=[(352, 607), (608, 687), (888, 1015)]),
    2: dict(m=4, f0=0.010, esn0=20, start=150, last=700, visible=[(352, 607)]),
    4: dict(m=2, f0=0.010, esn0=15, start=300, last=700, visible=[(352, 607)]),
    # MODE.MOD changes inside the gate and after it
    5: dict(m=4, f0=0.012, esn0=25, start=600, last=700, mods=[(420, 8)],
            back=range(604, 612), edges=[607, 608], visible=[(352, 419), (421, 607)]),
    6: dict(m=8, f0=0.012, esn0=25, start=750, last=700, mods=[(420, 4)],
            visible=[(352, 419), (421, 607)]),
    7: dict(m=4, f0=0.010, esn0=20, start=450, last=890, mods=[(690, 8)], visible=[(691, 818)]),
}
# Two 8PSK sessions taken across the wrap of the symbol number, where symbols
# 344 to 599 come again at outputs 65888 to 66143
WRAP_OUTPUT = 65536 + ACQUIRED_OUTPUT
WRAP = {
    0: dict(m=8, f0=0.006, esn0=25, start=0, last=WRAP_OUTPUT + 380,
            posts=[(700, 800, CM_HOLD, 0), (65100, 65300, CM_FREQ, 1)],
            visible=[(352, 607), (WRAP_OUTPUT, WRAP_OUTPUT + 255)]),
    3: dict(m=8, f0=-0.005, esn0=25, start=0, last=WRAP_OUTPUT + 380,
            posts=[(800, 900, CM_HOLD, 0), (65200, 65400, CM_FREQ, 1)],
            visible=[(352, 607), (WRAP_OUTPUT, WRAP_OUTPUT + 255)]),
}


def gain(field, boost=0):
    return (field & 0xFF) * 2.0 ** (boost - ((field >> 8) & 0x1F) - 8)


def clamp(z):
    return complex(min(max(z.real, -LIMIT), LIMIT), min(max(z.imag, -LIMIT), LIMIT))


def half_power(y, order):
    u = y / A_REF
    for _ in range({2: 0, 4: 1, 8: 2}[order]):
        u = clamp(u * u)
    return u


def freq_error(y, prev, order):
    """Delay-and-multiply output before its own hold, with each square and r held."""
    r = clamp(half_power(y, order) * np.conj(half_power(prev, order)))
    return 2 * r.real * r.imag


class Loop:
    """Carrier back from the specification, in floating point."""

    def __init__(self, mod_m, cloop=CLOOP):
        self.m = mod_m
        self.cloop = cloop
        self.integ, self.mode, self.prev = 0.0, CM_FREQ, 0j
        self.error = 0.0
        self.posts = []
        self.out = []

    def detect(self, y):
        if self.mode == CM_FREQ:
            # u = (y / A_ref)^(M/2) by squarings, each square and r held to +-32,
            # e to +-4 for 8PSK and +-32 otherwise
            limit = ERROR_LIMIT[self.m]
            return min(max(freq_error(y, self.prev, self.m), -limit), limit)
        pts = np.exp(2j * np.pi * np.arange(self.m) / self.m)
        d = pts[np.argmax((y * np.conj(pts)).real)]
        return (y * np.conj(d)).imag / A_REF

    def step(self, j, y, acquired=True, held=False):
        """One on-time output. j is its symbol counted from the session start
        without the wrap, so the output number is j + 8."""
        for p in [p for p in self.posts if (j - p[0]) % 65536 < 32768]:
            self.mode = p[1]
            if p[2]:
                self.integ = 0.0
            self.posts.remove(p)
        e = self.detect(y)
        self.error = e
        boost = (ACQ >> 20) & 7
        if self.mode == CM_HOLD or (held and self.mode != CM_FREQ):
            f = self.integ
        elif self.mode == CM_FREQ:
            f = self.integ
            # The 8PSK loop also holds up to output 607
            late = FLL_START[self.m] and j + OUTPUT_LEAD < ACQUIRED_OUTPUT + FLL_START[self.m]
            if acquired and not late and not held:
                self.integ += gain(ACQ) * e
        else:
            b = boost if self.mode == CM_ACQ else 0
            f = self.integ + gain(self.cloop & 0xFFFF, b) * e
            self.integ += gain(self.cloop >> 16, 2 * b) * e
        self.prev = y
        self.out.append((j, f, self.mode))


def strong_case():
    """Slots of the strong channels, which stay in frequency mode, and their
    expected ring writes."""
    rng = np.random.default_rng(5151)
    loops = {ch: Loop(m) for ch, (m, _, _) in STRONG.items()}
    # The 8PSK channel starts at on-time output 608, as if its earlier outputs
    # had been left out, so its frequency loop runs from the first output
    sym = {ch: 0 for ch in STRONG}
    for ch, (m, _, _) in STRONG.items():
        if FLL_START[m]:
            sym[ch] = ACQUIRED_OUTPUT + FLL_START[m] - OUTPUT_LEAD
    phase = {ch: rng.random() for ch in STRONG}
    prev = {ch: 0j for ch in STRONG}
    between = {ch: 0 for ch in STRONG}
    beyond = {ch: 0 for ch in STRONG}
    rows, expect = [], []
    last = None
    sigma = A_REF * np.sqrt(10 ** (-STRONG_ESN0 / 10) / 2)
    for _ in range(STRONG_CYCLES):
        r = [0] * 18
        ch = int(rng.choice(list(STRONG)))
        if ch == last or rng.random() < 0.07:
            ch = None
        if ch is not None:
            m, low, high = STRONG[ch]
            j = sym[ch]
            ontime = int(rng.random() > 0.1)

            # Turn the carrier by 1/(4M) cycle, so that the M-th power turns by
            # a quarter cycle and |e_j| comes close to its bound. The turn goes
            # against the integrator's sign to keep it well inside +-1/2.
            if ontime:
                phase[ch] += (-1.0 if loops[ch].integ > 0 else 1.0) / (4 * m)
            amplitude = rng.uniform(low, high)
            point = rng.integers(0, m)
            y = amplitude * A_REF * np.exp(2j * np.pi * (point / m + phase[ch]))
            y += sigma * (rng.standard_normal() + 1j * rng.standard_normal())
            # Keep every output below twice A_ref
            yi = int(np.clip(np.round(y.real), -LARGE, LARGE - 1))
            yq = int(np.clip(np.round(y.imag), -LARGE, LARGE - 1))
            acquired = j >= 30
            r[0:7] = [1, ch, 0, ontime + 2 * int(ontime and acquired), yi, yq, j & 0xFFFF]

            # Count the detector outputs between the 8PSK hold and the wide one
            if ontime:
                y = complex(yi, yq)
                if acquired:
                    e = abs(freq_error(y, prev[ch], m))
                    between[ch] += int(4.0 < e < 32.0)
                    beyond[ch] += int(e >= 32.0)
                loops[ch].step(j, y, acquired)
                expect.append((ch, 0, j & 15, loops[ch].out[-1][1], CM_FREQ))
                prev[ch] = y
                sym[ch] += 1
        last = ch
        rows.append(r)

    for ch, (m, _, _) in STRONG.items():
        print("  strong ch %d, M %d: %d detector outputs between 4 and 32 in magnitude, %d beyond,"
              " final F %.5f" % (ch, m, between[ch], beyond[ch], loops[ch].out[-1][1]))
        if between[ch] < STRONG_MIN_COUNT:
            sys.exit("carrier_back gen: too few detector outputs between 4 and 32 on ch %d" % ch)
    return rows, expect


def late_pick(rng):
    """Random visits, half of them back to the channel of two cycles before."""

    def pick(last, ready):
        if not ready or rng.random() < 0.07:
            return None, 0
        if last[0] in ready and rng.random() < 0.5:
            return last[0], int(rng.random() > 0.1)
        return ready[rng.integers(len(ready))], int(rng.random() > 0.1)

    return pick


def wrap_pick(rng):
    """The two channels in turn, with a few idle cycles between them."""

    def pick(last, ready):
        if rng.random() < 0.03:
            return None, 0
        ch = [c for c in ready if c != last[1]]
        return (ch[0], 1) if ch else (None, 0)

    return pick


def session_case(name, plan, pick, epoch, session, rng):
    """Restart the channels of a plan and run them from on-time output 0. Returns
    the slot rows and the expected ring writes."""
    rows = [[0] * 18 for _ in range(QUIET_CYCLES)]
    expect = []

    # Restart each channel, write its configuration row and wait out the restart
    for ch in plan:
        r = [0] * 18
        r[7:9] = [1, ch]
        rows.append(r)
        epoch[ch] ^= 1
        session[ch] += 1
    for ch, p in plan.items():
        for word, data in ((1, 0x3300 | MOD_FIELD[p["m"]]), (7, CLOOP), (8, ACQ)):
            r = [0] * 18
            r[9:13] = [1, ch, word, data]
            rows.append(r)
    rows += [[0] * 18 for _ in range(QUIET_CYCLES)]

    loops = {ch: Loop(p["m"]) for ch, p in plan.items()}
    out = {ch: 0 for ch in plan}
    phase = {ch: rng.random() for ch in plan}
    posts = {ch: list(p.get("posts", [])) for ch, p in plan.items()}
    mods = {ch: list(p.get("mods", [])) for ch, p in plan.items()}
    errors = {ch: {} for ch in plan}
    visits = {ch: {} for ch in plan}
    slot_at = {}
    hold_next = set()
    blocked = {ch: 0 for ch in plan}
    forced = {}
    cfg_queue = []
    last = [None, None]
    cycle = 0
    while any(out[ch] <= p["last"] for ch, p in plan.items()):
        r = [0] * 18

        # Write a new MODE.MOD while the channel stays away. Its first on-time
        # output carries the level hold, because the RTL crosses it with the
        # power stored under the old M, as Known issues lists.
        for ch in plan:
            if mods[ch] and out[ch] >= mods[ch][0][0] and blocked[ch] <= cycle:
                _, m = mods[ch].pop(0)
                cfg_queue += [(ch, 1, 0x3300 | MOD_FIELD[m]), (ch, 7, CLOOP), (ch, 8, ACQ)]
                blocked[ch] = cycle + len(cfg_queue) + 3
                loops[ch].m = m
                hold_next.add(ch)
        if cfg_queue:
            r[9:13] = [1, *cfg_queue.pop(0)]

        # Post one mode change a cycle
        for ch in plan:
            if posts[ch] and out[ch] >= posts[ch][0][0]:
                _, at, mode, clear = posts[ch].pop(0)
                r[13:18] = [1, ch, (at - OUTPUT_LEAD) & 0xFFFF, mode, clear]
                loops[ch].posts.append(((at - OUTPUT_LEAD) & 0xFFFF, mode, clear))
                break

        # Choose the slot
        ready = [ch for ch, p in plan.items() if cycle >= p["start"] and out[ch] <= p["last"]
                 and blocked[ch] <= cycle and ch != last[1]]
        if forced.get(cycle) in ready:
            ch, ontime = forced[cycle], 1
        else:
            ch, ontime = pick(last, ready)

        if ch is not None:
            p = plan[ch]
            loop = loops[ch]
            q = out[ch]
            j = q - OUTPUT_LEAD
            m = loop.m
            point = rng.integers(0, m)
            y = A_REF * np.exp(2j * np.pi * (point / m + phase[ch] + p["f0"] * j))
            sigma = A_REF * np.sqrt(10 ** (-p["esn0"] / 10) / 2)
            y += sigma * (rng.standard_normal() + 1j * rng.standard_normal())
            yi = int(np.clip(np.round(y.real), -LARGE, LARGE - 1))
            yq = int(np.clip(np.round(y.imag), -LARGE, LARGE - 1))
            if m == 4 and abs(yi) == abs(yq):
                yq += 1 if yq >= 0 else -1
            if m == 2 and yi == 0:
                yi = 1
            acquired = ontime and q >= ACQUIRED_OUTPUT
            hold = ontime and ch in hold_next
            flags = ontime + 2 * int(acquired) + 4 * int(hold)
            r[0:7] = [1, ch, epoch[ch], flags, yi, yq, j & 0xFFFF]
            if ontime:
                hold_next.discard(ch)
                loop.step(j, complex(yi, yq), acquired, hold)
                expect.append((ch, session[ch], j & 15, loop.out[-1][1], loop.out[-1][2]))
                if acquired and not hold:
                    errors[ch][q] = loop.error
                visits[ch][q] = cycle
                slot_at[cycle] = (ch, q, m)
                if q in p.get("back", ()):
                    forced[cycle + 2] = ch
                out[ch] += 1
        last = [last[1], ch]
        rows.append(r)
        cycle += 1

    # Check that the stimulus can show the gate
    for ch, p in plan.items():
        for q in p.get("edges", []):
            if abs(errors[ch].get(q, 0.0)) < ERROR_VISIBLE:
                sys.exit("carrier_back gen: %s ch %d output %d detector output %.3f too small"
                         % (name, ch, q, errors[ch].get(q, 0.0)))
        for first, final in p.get("visible", []):
            shown = sum(abs(errors[ch].get(q, 0.0)) >= ERROR_VISIBLE
                        for q in range(first, final + 1))
            print("  %s ch %d sess %d: outputs %d to %d, %d detector outputs beyond %.1f"
                  % (name, ch, session[ch], first, final, shown, ERROR_VISIBLE))
            if shown < (final - first + 1) // 2:
                sys.exit("carrier_back gen: %s ch %d shows too few detector outputs" % (name, ch))
        back = sum(visits[ch].get(q + 1, -9) - visits[ch][q] == 2 for q in visits[ch])
        print("  %s ch %d sess %d: %d on-time outputs, %d of them two cycles after the one before,"
              " final F %.5f" % (name, ch, session[ch], out[ch], back, loops[ch].out[-1][1]))
        if "back" in p and any(visits[ch][q + 1] - visits[ch][q] != 2 for q in p["back"]):
            sys.exit("carrier_back gen: %s ch %d missed a forced visit" % (name, ch))

    # Count gated 8PSK outputs that follow an open channel's by two cycles
    crossed = 0
    for cyc, (ch, q, m) in slot_at.items():
        before = slot_at.get(cyc - 2)
        if (m == 8 and ACQUIRED_OUTPUT <= q < ACQUIRED_OUTPUT + FLL_START[8] and before
                and before[0] != ch and before[1] >= ACQUIRED_OUTPUT + FLL_START[8]):
            crossed += 1
    print("  %s: %d cycles, %d gated 8PSK outputs two cycles after an open channel's"
          % (name, cycle, crossed))
    return rows, expect, crossed


def main():
    chans = {0: (4, 0.011, 14), 3: (4, -0.007, 12), 5: (4, 0.015, 14), 6: (2, 0.004, 15),
             7: (8, 0.002, 20)}
    # Channel 5 carries one constellation point throughout. With random data the
    # frequency detector's rounding errors average out, so only a plain carrier
    # shows a rounding offset of the wrong sign as a bias.
    plain = {5}
    # Mode posts: (session, posted once the channel reaches this symbol, ch, symbol, mode, clear).
    # Channel 0 posts a hold while a loss-of-lock post is still pending, as a hit right
    # after a loss of lock does.
    posts = [(0, 1200, 0, 1400, CM_ACQ, 0), (0, 2400, 0, 2600, CM_TRACK, 0),
             (0, 3800, 0, 4000, CM_FREQ, 1), (0, 4600, 0, 4800, CM_FREQ, 1),
             (0, 4610, 0, 4830, CM_HOLD, 0), (0, 5600, 0, 5800, CM_ACQ, 0),
             (0, 500, 3, 700, CM_ACQ, 0), (1, 200, 3, 300, CM_HOLD, 0), (1, 450, 3, 550, CM_ACQ, 0),
             (0, 300, 6, 600, CM_HOLD, 0), (0, 650, 6, 750, CM_FREQ, 0), (0, 800, 6, 900, CM_ACQ, 0),
             (0, 300, 7, 500, CM_HOLD, 0), (0, 700, 7, 900, CM_ACQ, 0)]
    posted = []
    restart_ch, restart_cycle = 3, 8001

    cloops = {0: CLOOP_WIDE, 3: CLOOP, 5: CLOOP, 6: CLOOP, 7: CLOOP}
    loops = {ch: Loop(m, cloops[ch]) for ch, (m, _, _) in chans.items()}
    second = Loop(4, cloops[restart_ch])
    sym = {ch: 0 for ch in chans}
    epoch = {ch: 0 for ch in range(NUM_CH)}
    session = {ch: 0 for ch in range(NUM_CH)}
    phase = {ch: RNG.random() for ch in chans}
    cfg = []
    for ch, (m, _, _) in chans.items():
        cfg += [(ch, 1, 0x3300 | MOD_FIELD[m]), (ch, 7, cloops[ch]), (ch, 8, ACQ)]
    for ch, (m, _, _) in STRONG.items():
        cfg += [(ch, 1, 0x3300 | MOD_FIELD[m]), (ch, 7, CLOOP), (ch, 8, ACQ)]

    rows, expect = [], []
    held_count = large_count = 0
    last = None
    in_second = False
    for cyc in range(NUM_CYCLES):
        r = [0] * 18
        if cyc < len(cfg):
            r[9:13] = [1, *cfg[cyc]]
        k = cyc - restart_cycle - 2
        if 0 <= k < 3:
            r[9:13] = [1, restart_ch, [1, 7, 8][k], [0x3301, cloops[restart_ch], ACQ][k]]
        if cyc == restart_cycle:
            r[7:9] = [1, restart_ch]
            epoch[restart_ch] ^= 1
            session[restart_ch] += 1
        post = None
        for p in posts:
            sess_p, trigger, ch, s, mode, clear = p
            cur = 1 if (ch == restart_ch and in_second) else 0
            if p not in posted and sess_p == cur and sym[ch] >= trigger and cyc > len(cfg):
                post = p
                posted.append(p)
                r[13:18] = [1, ch, s, mode, clear]
                print("  cycle %d: ch %d post mode %d clear %d for symbol %d (at symbol %d)"
                      % (cyc, ch, mode, clear, s, sym[ch]))
                break
        if cyc >= START:
            ch = 0 if cyc % 2 == 0 else int(RNG.choice([3, 5, 6, 7]))
            if ch == restart_ch and restart_cycle - 1 <= cyc < restart_cycle + 17:
                ch = None
            if RNG.random() < 0.07:
                ch = None
            if ch is not None and ch != last:
                m, f0, esn0 = chans[ch]
                ontime = int(RNG.random() > 0.1)
                loop = loops[ch]
                sess = 0
                if ch == restart_ch and cyc > restart_cycle:
                    if not in_second:
                        in_second, sym[ch] = True, 0
                    loop, sess = second, 1
                j = sym[ch]
                point = 0 if ch in plain else RNG.integers(0, m)
                s = np.exp(2j * np.pi * (point / m + phase[ch] + f0 * j))
                sigma = A_REF * np.sqrt(10 ** (-esn0 / 10) / 2)
                y = s * A_REF + sigma * (RNG.standard_normal() + 1j * RNG.standard_normal())
                # A few outputs of channel 3 near twice A_ref, some beyond it.
                # They are kept off the channels whose frequency-mode bias is
                # held, because their detector outputs are far noisier.
                if ch == 3 and RNG.random() < 0.04:
                    y *= 2.2
                yi = int(np.clip(np.round(y.real), -2048, 2047))
                yq = int(np.clip(np.round(y.imag), -2048, 2047))
                # Move a symbol off an exact decision boundary, because the
                # nearest point of a tie is left open
                if m == 4 and abs(yi) == abs(yq):
                    yq += 1 if yq >= 0 else -1
                if m == 2 and yi == 0:
                    yi = 1
                # The first 30 symbols of a session and a few later ones lack
                # the acquired mark, which bit 1 of the on-time field carries
                acquired = j >= 30 and RNG.random() >= 0.03
                # Bit 2 carries the level hold on a few marked outputs
                hold = ontime and acquired and RNG.random() < 0.03
                large = not (-LARGE <= yi < LARGE and -LARGE <= yq < LARGE)
                held_count += int(ontime and hold)
                large_count += int(ontime and large)
                r[0:7] = [1, ch, epoch[ch], ontime + 2 * int(ontime and acquired) + 4 * int(hold),
                          yi, yq, j & 0xFFFF]
                if ontime:
                    loop.step(j, complex(yi, yq), acquired, hold or large)
                    live = not (ch == restart_ch and sess == 0 and
                                cyc + RING_LATENCY >= restart_cycle)
                    if live:
                        expect.append((ch, sess, j & 15, loop.out[-1][1], loop.out[-1][2]))
                    sym[ch] += 1
            last = ch
        rows.append(r)
        # Posts reach the loop model when the mailbox would hold them
        if post is not None:
            _, _, ch, s, mode, clear = post
            loop = second if (ch == restart_ch and in_second) else loops[ch]
            loop.posts.append((s, mode, clear))

    if len(posted) != len(posts):
        sys.exit("carrier_back gen: %d posts never made" % (len(posts) - len(posted)))

    # Append the strong channels once the other channels are idle
    strong_rows, strong_expect = strong_case()
    rows += strong_rows
    expect += strong_expect

    # Restart channels for the late start of the 8PSK frequency loop, then two
    # for the wrap of the symbol number
    rng = np.random.default_rng(6262)
    late_rows, late_expect, crossed = session_case("late", LATE, late_pick(rng), epoch, session,
                                                   rng)
    if crossed == 0:
        sys.exit("carrier_back gen: no gated 8PSK output follows an open channel's")
    wrap_rows, wrap_expect, _ = session_case("wrap", WRAP, wrap_pick(rng), epoch, session, rng)
    rows += late_rows + wrap_rows
    expect += late_expect + wrap_expect
    with open(f"{OUT}/slots.txt", "w") as f:
        for r in rows:
            f.write(" ".join(str(v) for v in r) + "\n")
    with open(f"{OUT}/expect.txt", "w") as f:
        for ch, sess, idx, freq, mode in expect:
            f.write(f"{ch} {sess} {idx} {int(np.round(freq * 2 ** 24))} {mode}\n")
    print("carrier_back gen: cycles %d, ring writes expected %d" % (len(rows), len(expect)))
    print("carrier_back gen: %d on-time outputs held, %d beyond twice A_ref" % (held_count, large_count))
    if held_count == 0 or large_count == 0:
        sys.exit("carrier_back gen: no level hold or large output in the stimulus")
    for ch, loop in loops.items():
        print("  ch %d final F %.5f (true %.5f)" % (ch, loop.out[-1][1], chans[ch][1]))


if __name__ == "__main__":
    main()
