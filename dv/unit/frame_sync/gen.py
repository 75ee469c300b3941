#!/usr/bin/env python3
"""Frame sync unit vectors: slot schedule, reference model and expected events."""
import sys
import numpy as np

OUT = sys.argv[1] if len(sys.argv) > 1 else "."
RNG = np.random.default_rng(20261)

A_REF = 512.0
SEARCH, VERIFY, LOCK = 0, 1, 2
CM_FREQ, CM_ACQ, CM_TRACK, CM_HOLD = 0, 1, 2, 3
UW_PATTERN = (0x7A687E0E << 32) | 0xD4F208B8
NUM_CYCLES = 40000
START = 60
MISS_LIMIT = 3
TH_SEARCH, TH_VERIFY = 0xA0, 0x80
STEP = 24
EDGE_CH = 6
ACQ_FROM = 70
EDGE_SEED = 606
# Held commits: notice cycle and second-bank frame length per channel. The
# decision of channel 1 comes 23 symbols before a unique word end, so the
# commit waits a frame, and the one of channel 5 exactly APPLY_MARGIN before.
COMMITS = {1: (13087, 200), 5: (9227, 160)}
APPLY_MARGIN = 24
# Channel 7 takes the empty slots of cycles 3 mod 4 and draws from its own
# generator, so the other channels see the same schedule without it. Its
# transmitter moves its framing at the unique word after the first hit, and a
# held commit is noticed just before that end, so the commit is armed, VERIFY
# misses, and the moved unique word is hit more than four symbols before the
# apply symbol.
REARM_CH = 7
REARM_SEED = 707
REARM_NOTICE = 12
REARM_MOVE = 40
MF_DELAY = 8

# Held commits near a search hit, each on its own channel of a third instance
# with a schedule of its own. Channels 0 and 1 commit a longer frame and are
# hit in the last four symbols before the apply symbol, after a decision in
# SEARCH and after an armed decision and a VERIFY miss. Channel 2 commits the
# same fields with MISS_LIMIT 1, decides in LOCK and loses lock at the unique
# word it was armed on. The unique word hit before the apply symbol must lock a
# frame of the old length later in every case. Channel 3 commits a longer frame
# that applies right after its VERIFY unique word, in the first hold stage of
# the carrier handover, so its refinement starts again at the next unique word.
# Channel 4 commits a frame beyond the refinement limits in Track, and two
# slips in a row after it must not restart the refinement.
HELD_SEED = 808
HELD_SYMBOLS = 1500
HELD_CASES = {
    0: dict(frame=256, new_frame=300, miss_limit=3, ends=[100, 356, 656, 956, 1256],
            decide=78, apply=102, states=[(100, VERIFY), (356, LOCK)]),
    1: dict(frame=256, new_frame=300, miss_limit=3, ends=[100, 611, 867, 1167, 1467],
            decide=346, apply=613,
            states=[(100, VERIFY), (356, SEARCH), (611, VERIFY), (867, LOCK)]),
    2: dict(frame=256, new_frame=256, miss_limit=1, ends=[100, 356, 652, 908, 1164, 1420],
            decide=602, apply=869,
            states=[(100, VERIFY), (356, LOCK), (612, SEARCH), (652, VERIFY), (908, LOCK)]),
    3: dict(frame=128, new_frame=160, miss_limit=3,
            ends=[100, 228, 388, 548, 708, 868, 1028, 1188, 1348],
            decide=150, apply=229, states=[(100, VERIFY), (228, LOCK)],
            handover=["verify", "apply", "restart", "first", "refine"]),
    4: dict(frame=128, new_frame=512, miss_limit=3,
            ends=[100, 228, 356, 484, 612, 740, 1252, 1764, 2276],
            decide=700, apply=741, states=[(100, VERIFY), (228, LOCK)],
            handover=["verify", "first", "refine"], slips=[1242, 1754], symbols=2300),
}

# One-symbol shifts of the framing in LOCK, each on its own channel of a fourth
# instance, all placed at the unique word that ends at 1892, late enough for
# the carrier loops to track. Channel 0 drops a symbol before that word, so
# the frame sync misses it and moves early. Channel 1 adds a symbol and moves
# late. Channel 2 sends no unique word there, so that frame is withheld and
# nothing moves. Channel 3 shifts early while a held commit waits for its
# apply symbol 2149, a frame later, so the move waits for the next miss at
# 2148. Channel 7 shifts two symbols early with a held commit applied at 1893,
# which no longer holds the move back at 1894. Channel 4 has
# MISS_LIMIT 1 and loses lock at the first miss instead. Channel 5 shifts early
# with a unique word of 16 symbols, too short to trust the hard decisions, so
# every missed frame is withheld and nothing moves, even the one after a word
# that a half-cycle carrier jump in its middle makes a miss while its hard
# decisions still hit. Channel 6 drops a symbol 20 symbols into the word. The
# word is still found, its last quarters look like a phase jump, and the jump
# is not confirmed because those quarters no longer correlate, so neither that
# frame nor the next is released and no slip is counted. It runs at the reset VERIFY_TH, at which the word is still found.
SHIFT_SEED = 909
SHIFT_SYMBOLS = 2800
SHIFT_AT = 7


def shift_ends(delta, missing=False):
    """Unique word ends of frames of 256 symbols, moved by delta from the shift on."""
    ends = [100 + 256 * k + (delta if k >= SHIFT_AT else 0) for k in range(11)]
    return [e for k, e in enumerate(ends) if not (missing and k == SHIFT_AT)]


SHIFT_CASES = {
    0: dict(ends=shift_ends(-1), moves=[(1894, -1)], miss_limit=3,
            states=[(100, VERIFY), (356, LOCK)]),
    1: dict(ends=shift_ends(1), moves=[(1894, 1)], miss_limit=3,
            states=[(100, VERIFY), (356, LOCK)]),
    2: dict(ends=shift_ends(0, missing=True), moves=[], miss_limit=3,
            states=[(100, VERIFY), (356, LOCK)]),
    3: dict(ends=shift_ends(-1), moves=[(2150, -1)], miss_limit=3,
            states=[(100, VERIFY), (356, LOCK)], decide=1880, apply=2149),
    4: dict(ends=shift_ends(-1), moves=[], miss_limit=1,
            states=[(100, VERIFY), (356, LOCK), (1892, SEARCH), (2147, VERIFY), (2403, LOCK)]),
    5: dict(ends=shift_ends(-1), moves=[], miss_limit=15, n=16, search_th=0xD0,
            slips=[(1629, 0.5)], states=[(100, VERIFY), (356, LOCK)]),
    6: dict(ends=shift_ends(0), drop=1881, moves=[(2150, -1)], miss_limit=3, verify_th=0x40,
            states=[(100, VERIFY), (356, LOCK)], unconfirmed=[1892]),
    7: dict(ends=shift_ends(-2), moves=[(1894, -2)], miss_limit=2,
            states=[(100, VERIFY), (356, LOCK)], decide=1854, apply=1893),
}
SHIFT_WITHHELD = {0: [1892], 1: [1892], 2: [1892], 3: [1892, 2148], 4: [],
                  5: [1636, 1892, 2148, 2404, 2660], 6: [2148], 7: [1892]}

# Slips as (frame, position in the frame, turn in cycles, unique word that must
# count it as (frame, J, k)), a negative position lying in the frame before.
# Counted slips lie at least four unique words apart, so that none of them
# restarts the carrier refinement.
# The QPSK slip at the middle of the unique word takes |C|^2 below the found
# threshold, so that unique word is a miss and the next one counts the slip.
SLIP_PLAN = {
    3: [(5, -12, 0.125, (5, 0, 1)), (9, 32, -0.125, (9, 2, 7)), (13, 40, 0.125, (13, 3, 1)),
        (17, 70, -0.125, (18, 0, 7))],
    4: [(5, -12, 0.25, (5, 0, 1)), (9, 16, -0.25, (9, 1, 3)), (13, 32, 0.25, (14, 0, 1)),
        (18, 52, -0.25, (18, 3, 3)), (22, 70, 0.25, (23, 0, 1))],
}


# Carrier handover stages
HOLD1, HOLD2, WAIT, PULLIN, TRACK = "hold1", "hold2", "wait", "pullin", "track"
HOLD_STAGES = (HOLD1, HOLD2, WAIT)
# Largest FRAME_LEN with the refined handover per UW_LEN, for BPSK and QPSK and for 8PSK
REFINE_LIMITS = {
    16: (0, 200), 20: (0, 272), 24: (160, 360), 28: (208, 456), 32: (256, 560),
    36: (304, 664), 40: (352, 776), 44: (408, 904), 48: (464, 1024), 52: (520, 1160),
    56: (584, 1296), 60: (648, 1432), 64: (720, 1576),
}
LATE_SPAN = 96
# Amplitude and noise are written in sixteenths of their output steps
EST_FRAC = 16


def wrap(x):
    return (x + 0.5) % 1.0 - 0.5


def leading8(value):
    drop = max(int(value).bit_length() - 8, 0)
    return (int(value) >> drop) << drop


def quarter_estimate(p, n):
    d = sum(p[m] * np.conj(p[m - 1]) for m in range(1, 4))
    return np.angle(d) / (2 * np.pi * n / 4)


def tail_quarters(p, m):
    """Index J of the last quarter boundary with a jump beyond atan(2^-s)."""
    shift = {2: 0, 4: 1, 8: 2}[m]
    last = 0
    for b in range(1, 4):
        d = p[b] * np.conj(p[b - 1])
        if 2 ** shift * abs(d.imag) > d.real:
            last = b
    return last


class Stream:
    """Framed QPSK with offsets; the symbol source behind one channel session."""

    def __init__(self, n_uw, frame, esn0, freq, phase, start, mod=4, rng=None):
        self.n_uw, self.frame, self.mod = n_uw, frame, mod
        self.rng = RNG if rng is None else rng
        self.sigma = A_REF * np.sqrt(10 ** (-esn0 / 10) / 2)
        self.freq, self.phase, self.start = freq, phase, start
        self.uw = np.array([-1.0 if (UW_PATTERN >> i) & 1 else 1.0 for i in range(n_uw)])
        self.slips = []          # (symbol, cycles) phase jumps of the transmitter
        self.moved = None        # (first symbol, start) of a moved framing
        self.missing = set()     # frame indices sent without their unique word
        self.change = None       # (first symbol, frame length) of a new frame format
        self.ends = None         # unique word ends that replace the framing
        self.drop = None         # first symbol after one that is not sent
        self.holds = []          # (first, last) symbols that carry the level hold
        self.gains = []          # (first, last, gain) of a level step at the output
        self.ramps = []          # (first symbol, cycles per symbol) that the phase loop misses

    def hold(self, j):
        return any(a <= j <= b for a, b in self.holds)

    def gain(self, j):
        return next((g for a, b, g in self.gains if a <= j <= b), 1.0)

    def true_phase(self, j):
        extra = sum(c for s, c in self.slips if j >= s)
        extra += sum(f * (j - s) for s, f in self.ramps if j >= s)
        return self.phase + self.freq * j + extra, extra

    def symbol(self, j):
        if self.drop is not None and j >= self.drop:
            j += 1
        if self.ends is not None:
            pos = next((j - e + self.n_uw - 1 for e in self.ends if e - self.n_uw < j <= e), None)
            if pos is not None:
                s = self.uw[pos]
            else:
                s = np.exp(2j * np.pi * self.rng.integers(0, self.mod) / self.mod)
            noise = self.sigma * (self.rng.standard_normal() + 1j * self.rng.standard_normal())
            return s * A_REF, noise
        start, frame = self.start, self.frame
        if self.moved is not None and j >= self.moved[0]:
            start = self.moved[1]
        if self.change is not None and j >= self.change[0]:
            # The frame that starts at the change ends with the next unique word
            frame = self.change[1]
            start = self.change[0] + frame - self.n_uw
        pos = (j - start) % frame
        frame_idx = (j - start) // frame
        if pos < self.n_uw and frame_idx not in self.missing:
            s = self.uw[pos]
        else:
            s = np.exp(2j * np.pi * self.rng.integers(0, self.mod) / self.mod)
        noise = self.sigma * (self.rng.standard_normal() + 1j * self.rng.standard_normal())
        return s * A_REF, noise


class Model:
    """Frame sync from the specification, with the carrier front emulated."""

    def __init__(self, stream, ch, sess, th_search=TH_SEARCH):
        self.st, self.ch, self.sess = stream, ch, sess
        self.th_search, self.peak = th_search, 0
        self.th_verify = TH_VERIFY
        self.n, self.frame, self.m = stream.n_uw, stream.frame, stream.mod
        self.state, self.end, self.miss, self.tracked = SEARCH, 0, 0, False
        self.hist = []
        self.p = np.zeros(4, complex)
        self.w = 0.0
        self.desc = (0, False, False, 0)
        self.est = (0, 0)
        self.events = []
        self.pending = []
        self.theta, self.f_off, self.tracking, self.ambiguity = 0.0, 0.0, False, 0.0
        self.samples = []
        self.tails = []
        self.apply, self.armed, self.new_frame = None, False, None
        self.miss_limit = MISS_LIMIT
        self.shift_test = None
        self.moves = []
        self.withheld = []
        self.unconfirmed = []
        # Carrier handover
        self.stage, self.refined, self.flag, self.window = None, False, False, False
        self.late_armed, self.slips_before, self.centre, self.first = False, [], 0, None
        self.drifts = []
        self.handover = []

    def hard_hit(self, back=0):
        """Search hit of the n hard decisions that end back symbols ago."""
        n, q = self.n, self.n // 4
        if len(self.hist) < n + back:
            return False
        h = self.hist[len(self.hist) - n - back:len(self.hist) - back]
        u = self.st.uw
        lam2 = 0
        for m in range(4):
            pm = sum(u[i] * h[i] for i in range(m * q, (m + 1) * q))
            a, b = abs(pm.real), abs(pm.imag)
            lam2 += int(2 * max(a, b) + min(a, b))
        return lam2 * 256 >= 3 * n * self.th_search

    def front(self, j):
        true, extra = self.st.true_phase(j)
        for s, kind, vals in [p for p in self.pending if p[0] == j]:
            if kind == "step":
                ph, fr, clear = vals
                self.theta += ph
                self.ambiguity += ph
                self.f_off = 0.0 if clear else self.f_off + fr
            elif kind == "mode":
                # Hold freezes a frequency loop that this front does not emulate
                phase_mode = vals[0] in (CM_ACQ, CM_TRACK)
                if phase_mode and not self.tracking:
                    self.ambiguity = np.round((self.theta - (true - extra)) * self.m) / self.m
                elif not phase_mode and self.tracking:
                    self.theta = true - extra + self.ambiguity
                self.tracking = phase_mode
        self.pending = [p for p in self.pending if p[0] != j]
        # An ideal phase loop follows the transmitter up to the posted ambiguity
        rot = true - extra + self.ambiguity if self.tracking else self.theta
        sig, noise = self.st.symbol(j)
        y = (sig * np.exp(2j * np.pi * (true - rot)) + noise) * self.st.gain(j)
        yi = int(np.clip(np.round(y.real), -2048, 2047))
        yq = int(np.clip(np.round(y.imag), -2048, 2047))
        self.theta += self.f_off
        return yi, yq

    def post(self, j, kind, **kw):
        self.events.append((j, kind, kw))

    def decide(self, j):
        """Choose the apply symbol of a held commit at decision symbol j."""
        if self.state == SEARCH:
            a = j + APPLY_MARGIN
        elif self.end - j >= APPLY_MARGIN:
            a = self.end + 1
        else:
            a = self.end + self.frame + 1
        self.apply, self.armed = a, self.state != SEARCH
        self.gap = self.end - j if self.state != SEARCH else None
        # The channel is in bank 0 until its first commit, so the post names bank 1
        self.post(j, "apost", sym=(a + MF_DELAY) & 0xFFFF, bank=1)
        return a

    def restart_word(self, j, c, word_level, carrier_phase_mode):
        """Handle a unique word like the VERIFY unique word and choose the handover."""
        n, s = self.n, j + STEP
        df = quarter_estimate(self.p, n)
        ph = np.angle(c) / (2 * np.pi) + df * (n - 1) / 2
        self.post(j, "cstep", sym=s, phase=wrap(ph + STEP * df), freq=df, clear=0)
        self.pending.append((s, "step", (ph + STEP * df, df, False)))
        limit = REFINE_LIMITS.get(n, (0, 0))[1 if self.m == 8 else 0]
        self.refined, self.slips_before, self.drifts = self.frame <= limit, [], []
        if self.refined:
            self.stage, self.flag, self.late_armed = HOLD1, word_level, True
            self.centre = j - n // 2
            if carrier_phase_mode:
                self.post(j, "cmode", sym=s, mode=CM_HOLD, clear=0)
                self.pending.append((s, "mode", (CM_HOLD,)))
            self.handover.append((j, "restart"))
        else:
            self.post(j, "cmode", sym=s, mode=CM_ACQ, clear=0)
            self.pending.append((s, "mode", (CM_ACQ,)))
            self.stage = PULLIN
            self.handover.append((j, "direct"))

    def step(self, j, yi, yq, acquired=True, hold=False):
        n, q = self.n, self.n // 4
        # A held commit decided by now keeps the frame timing where it is
        commit_held = self.apply is not None and self.armed
        if self.apply is not None and j == self.apply:
            # The frame from the apply symbol on has the committed length, and
            # a refinement in progress starts again
            self.frame = self.new_frame
            if self.state == LOCK and self.stage in (HOLD1, HOLD2):
                self.stage = WAIT
                self.handover.append((j, "apply"))
            if self.armed and self.state == LOCK:
                self.end = j - 1 + self.frame
            self.post(j, "applied")
            self.apply, self.armed = None, False
        y = complex(yi, yq)
        self.hist.append(complex(1 if yi >= 0 else -1, 1 if yq >= 0 else -1))
        u = self.st.uw
        saturated = yi in (-2048, 2047) or yq in (-2048, 2047)
        if self.state != SEARCH:
            off = j - (self.end - n + 1)
            if 0 <= off < n:
                if off == 0:
                    self.p[:] = 0
                    self.w = 0.0
                self.p[off // q] += u[off] * y
                self.w += yi * yi + yq * yq
                self.window |= hold or saturated
        if self.late_armed and hold and 1 <= j - self.desc[0] <= LATE_SPAN:
            self.flag = True
        old_state = self.state

        # Move the frame timing when exactly one offset of -2 to +2 from a
        # missed end hits, deciding two symbols after the end
        if self.shift_test is not None:
            self.shift_test.append(self.hard_hit())
            if len(self.shift_test) == 4:
                hits = self.shift_test
                self.shift_test = None
                if self.state == LOCK and not commit_held and sum(hits) == 1:
                    shift = (-2, -1, 1, 2)[hits.index(True)]
                    self.end += shift
                    self.moves.append((j, shift))
        if self.state == SEARCH:
            if len(self.hist) >= n:
                h = self.hist[-n:]
                lam2 = 0
                for m in range(4):
                    pm = sum(u[i] * h[i] for i in range(m * q, (m + 1) * q))
                    a, b = abs(pm.real), abs(pm.imag)
                    lam2 += int(2 * max(a, b) + min(a, b))
                self.peak = max(self.peak, lam2)
                if lam2 * 256 >= 3 * n * self.th_search and acquired:
                    self.window = False
                    self.state, self.end = VERIFY, j + self.frame
                    self.post(j, "cmode", sym=j + STEP, mode=CM_HOLD, clear=0)
                    self.pending.append((j + STEP, "mode", (CM_HOLD,)))
        elif j == self.end:
            c = self.p.sum()
            found = abs(c) ** 2 >= self.th_verify * self.w * n / 256
            s = j + STEP
            word_level, self.window, self.late_armed = self.window, False, False
            whole = self.stage in HOLD_STAGES or (self.stage == PULLIN and self.refined and self.flag)
            last = tail_quarters(self.p, self.m) if self.state == LOCK and not whole else 0
            c_tail = self.p[last:].sum()
            # A jump in LOCK counts only while the quarters after it keep three
            # quarters of the last amplitude
            confirmed = True
            if found:
                a = abs(c_tail) / ((4 - last) * q)
                sig2 = max(self.w / n - a * a, a * a / 1024)
                confirmed = self.state != LOCK or last == 0 or 4 * a >= 3 * self.est[0]
                if confirmed:
                    self.est = (a, sig2)
                else:
                    self.unconfirmed.append(j)
            if self.state == VERIFY:
                if found:
                    self.restart_word(j, c, word_level, False)
                    if self.refined:
                        self.handover[-1] = (j, "verify")
                    self.state, self.end, self.miss, self.tracked = LOCK, j + self.frame, 0, False
                    self.desc = (j, False, False, 0)
                else:
                    self.post(j, "cmode", sym=s, mode=CM_FREQ, clear=0)
                    self.pending.append((s, "mode", (CM_FREQ,)))
                    self.state = SEARCH
                    self.armed = False
            else:
                if found:
                    self.miss = 0
                    self.end = j + self.frame
                    if not self.tracked:
                        self.post(j, "tgear", sym=s, acq=0)
                        self.tracked = True
                    self.lock_found(j, c, c_tail, last, word_level, confirmed)
                else:
                    self.miss += 1
                    if self.miss >= self.miss_limit:
                        self.post(j, "cstep", sym=s, phase=0.0, freq=0.0, clear=1)
                        self.post(j, "cmode", sym=s, mode=CM_FREQ, clear=1)
                        self.post(j, "tgear", sym=s, acq=1)
                        self.pending += [(s, "step", (0.0, 0.0, True)), (s, "mode", (CM_FREQ,))]
                        self.state, self.miss = SEARCH, 0
                        self.desc = (j, False, False, 0)
                        self.armed = False
                    else:
                        # Release only a frame whose hard decisions still hit here,
                        # and trust them only on words of 32 symbols or more
                        centre = self.hard_hit() and n >= 32
                        self.end = j + self.frame
                        held = self.stage in HOLD_STAGES
                        if held:
                            self.stage = WAIT
                            self.handover.append((j, "miss"))
                        elif self.stage == PULLIN and self.refined and self.flag:
                            held = True
                            self.post(j, "cmode", sym=s, mode=CM_HOLD, clear=0)
                            self.pending.append((s, "mode", (CM_HOLD,)))
                            self.stage = WAIT
                            self.handover.append((j, "flagmiss"))
                        self.desc = (j, centre and not held, False, 0)
                        if not centre:
                            self.withheld.append(j)
                            if n >= 32:
                                self.shift_test = [self.hard_hit(2), self.hard_hit(1)]
        if self.state != old_state:
            self.post(j, "state", value=self.state)
        e, rel, slip, rot = self.desc
        off = j - e
        if rel and 1 <= off <= self.frame - n:
            a, sig2 = self.est
            self.post(j, "rel", i=yi, q=yq, sof=int(off == 1), slip=int(off == 1 and slip),
                      rot=rot if off < STEP else 0.0, amp=a * 16, noise=sig2 / 64)


def lock_found(self, j, c, c_tail, last, word_level, confirmed=True):
    """Act on a unique word found in LOCK by the stage of the carrier handover."""
    n, s = self.n, j + STEP
    if self.stage == HOLD1:
        self.first = (quarter_estimate(self.p, n), np.angle(c) / (2 * np.pi), j - n // 2 - self.centre)
        self.stage, self.flag, self.late_armed = HOLD2, self.flag or word_level, True
        self.handover.append((j, "first"))
        self.desc = (j, False, False, 0)
        return
    if self.stage == HOLD2 and (self.flag or word_level):
        self.stage = WAIT
        self.handover.append((j, "flag"))
        self.desc = (j, False, False, 0)
        return
    if self.stage == WAIT or (self.stage == PULLIN and self.refined and self.flag):
        self.restart_word(j, c, word_level, self.stage == PULLIN)
        self.desc = (j, False, False, 0)
        return
    if self.stage == HOLD2:
        df2, ph2, span = self.first
        fc = (df2 + quarter_estimate(self.p, n)) / 3
        turns = np.floor(span * fc - ph2 + 0.5)
        dfr = (ph2 + turns) / leading8(span)
        ph3 = np.angle(c) / (2 * np.pi)
        phase = ph3 + dfr * ((n - 1) / 2 + STEP)
        self.post(j, "cstep", sym=s, phase=wrap(phase), freq=dfr, clear=0)
        self.post(j, "cmode", sym=s, mode=CM_ACQ, clear=0)
        self.pending += [(s, "step", (phase, dfr, False)), (s, "mode", (CM_ACQ,))]
        self.stage, self.late_armed = PULLIN, True
        self.handover.append((j, "refine", int(turns), dfr))
        self.desc = (j, False, False, 0)
        return
    # A jump that is not confirmed posts no step and counts no slip
    ph = np.angle(c_tail) / (2 * np.pi) if confirmed else 0.0
    k = int(np.round(ph * self.m)) % self.m
    if confirmed:
        self.tails.append((j, last, k))
    rot = 0.0
    if confirmed and (self.m == 8 or k != 0):
        rot = ph if self.m == 8 else wrap(k / self.m)
        self.post(j, "cstep", sym=s, phase=rot, freq=0.0, clear=0)
        self.pending.append((s, "step", (rot, 0.0, False)))
    released = True
    dq = quarter_estimate(self.p, n)
    drift = (abs(dq) > 0.75 / leading8(self.frame), dq < 0)
    drift_thrice = drift[0] and len(self.drifts) >= 2 and all(
        d == (True, drift[1]) for d in self.drifts[-2:])
    self.drifts.append(drift)
    if self.stage == PULLIN:
        self.post(j, "cmode", sym=s, mode=CM_TRACK, clear=0)
        self.pending.append((s, "mode", (CM_TRACK,)))
        self.stage = TRACK
    elif self.refined and self.frame <= REFINE_LIMITS.get(n, (0, 0))[1 if self.m == 8 else 0] and (
            (k != 0 and any(self.slips_before[-3:])) or drift_thrice):
        self.post(j, "cmode", sym=s, mode=CM_HOLD, clear=0)
        self.pending.append((s, "mode", (CM_HOLD,)))
        self.stage, released = WAIT, False
        self.handover.append((j, "wait"))
    self.slips_before.append(k != 0)
    self.desc = (j, released and confirmed, k != 0, rot)


Model.lock_found = lock_found


def frame_word(n, frame):
    return (n << 16) | frame


def edge_stream():
    """Noiseless QPSK turned by a quarter cycle, so every quarter correlation of
    the unique word lies on the imaginary axis."""
    return Stream(16, 128, 200, 0.0, 0.25, 3, rng=np.random.default_rng(EDGE_SEED))


def edge_threshold(symbols):
    """SEARCH_TH one step above the peak metric of the edge channel."""
    probe = Model(edge_stream(), EDGE_CH, 0, th_search=255)
    for j in range(symbols):
        probe.step(j, *probe.front(j))
    if probe.events:
        sys.exit("frame_sync gen: the edge channel hits at the largest SEARCH_TH")
    th = (16 * probe.peak) // 3 + 1
    if th > 255:
        sys.exit("frame_sync gen: edge threshold %d does not fit SEARCH_TH" % th)
    return probe.peak, th


def rearm_plan(model, j, cyc, state_before, notice_at):
    """Move the framing after the first hit and notice the commit near the end."""
    stream, n = model.st, model.n
    if stream.moved is None and state_before == SEARCH and model.state == VERIFY:
        end = model.end
        stream.moved = (end - n + 1, end + REARM_MOVE - n + 1)
    if (REARM_CH not in notice_at and stream.moved is not None and model.state == VERIFY
            and j == model.end - REARM_NOTICE):
        notice_at[REARM_CH] = cyc + 1


def check_rearm(model, apply):
    """Require the armed commit, the VERIFY miss, the hit before A - 4 and the lock."""
    states = [(j, kw["value"]) for j, kind, kw in model.events if kind == "state"]
    end = apply - 1 - model.frame
    hits = [j for j, value in states if value == VERIFY and end < j < apply - 4]
    print("  ch %d states %s, apply at %d, gap %s at the decision" % (
        REARM_CH, states, apply, model.gap))
    if model.gap is None or model.gap >= APPLY_MARGIN or (end, SEARCH) not in states:
        sys.exit("frame_sync gen: ch %d commit not armed before a VERIFY miss" % REARM_CH)
    if len(hits) != 1 or (hits[0] + model.frame, LOCK) not in states:
        sys.exit("frame_sync gen: ch %d has no hit before A - 4 that locks" % REARM_CH)


KINDS = {"rel": 0, "cstep": 1, "cmode": 2, "tgear": 3, "state": 4, "apost": 5, "applied": 6}


def write_slots(path, rows):
    with open(path, "w") as f:
        for r in rows:
            r.setdefault("cb", 0)
            f.write("{valid} {ch} {epoch} {ontime} {i} {q} {sym} {rst} {rch} {cv} {cch} {cw} {cd} "
                    "{cb} {bank} {apply} {nv} {nch}\n".format(**r))


def write_expect(path, models, keep):
    """Write the kept events of every model, returning counts by kind and by mode."""
    counts = {}
    modes = {}
    with open(path, "w") as f:
        for model in models:
            for j, kind, kw in model.events:
                if not keep(model, j, kind):
                    continue
                counts[kind] = counts.get(kind, 0) + 1
                if kind == "rel":
                    vals = [kw["i"], kw["q"], kw["sof"], kw["slip"],
                            int(np.round(kw["rot"] * 1024)) % 1024,
                            int(np.round(kw["amp"] * EST_FRAC)),
                            int(np.round(kw["noise"] * EST_FRAC))]
                elif kind == "cstep":
                    vals = [kw["sym"] & 0xFFFF, int(np.round(kw["phase"] * 65536)) % 65536,
                            int(np.round(kw["freq"] * 2 ** 24)), kw["clear"], 0, 0, 0]
                elif kind == "cmode":
                    vals = [kw["sym"] & 0xFFFF, kw["mode"], kw["clear"], 0, 0, 0, 0]
                    modes[kw["mode"]] = modes.get(kw["mode"], 0) + 1
                elif kind == "tgear":
                    vals = [kw["sym"] & 0xFFFF, kw["acq"], 0, 0, 0, 0, 0]
                elif kind == "apost":
                    vals = [kw["sym"], kw["bank"], 0, 0, 0, 0, 0]
                elif kind == "applied":
                    vals = [0, 0, 0, 0, 0, 0, 0]
                else:
                    vals = [kw["value"], 0, 0, 0, 0, 0, 0]
                f.write(f"{KINDS[kind]} {model.ch} {model.sess} " + " ".join(map(str, vals)) + "\n")
    return counts, modes


def blank_row():
    return dict(valid=0, ch=0, epoch=0, ontime=0, i=0, q=0, sym=0, rst=0, rch=0,
                cv=0, cch=0, cw=0, cd=0, cb=0, bank=0, apply=0, nv=0, nch=0)


def held_cases(out):
    """Write the slots and events of the held-commit instance."""
    held_rng = np.random.default_rng(HELD_SEED)
    models = {}
    cfg = []
    for ch, case in HELD_CASES.items():
        stream = Stream(32, case["frame"], 16, 0.0008 * (ch + 1), 0.1 + 0.2 * ch, 0,
                        rng=np.random.default_rng(HELD_SEED + 1 + ch))
        stream.ends = case["ends"]
        stream.slips = [(j, 0.25) for j in case.get("slips", [])]
        model = Model(stream, ch, 0)
        model.new_frame = case["new_frame"]
        model.miss_limit = case["miss_limit"]
        models[ch] = model
        mode = (case["miss_limit"] << 12) | 0x301
        for bank, frame in ((0, case["frame"]), (1, case["new_frame"])):
            cfg += [(ch, 1, mode, bank), (ch, 3, frame_word(32, frame), bank),
                    (ch, 4, 0xD4F208B8, bank), (ch, 5, 0x7A687E0E, bank),
                    (ch, 10, (TH_VERIFY << 8) | TH_SEARCH, bank)]

    rows = []
    symnum = {ch: 0 for ch in HELD_CASES}
    notice_at, apply_at = {}, {}
    last_ch = None
    cyc = 0
    limits = {ch: case.get("symbols", HELD_SYMBOLS) for ch, case in HELD_CASES.items()}
    while any(symnum[ch] < limits[ch] for ch in HELD_CASES) or len(rows) < START:
        row = blank_row()
        if cyc < len(cfg):
            c = cfg[cyc]
            row.update(cv=1, cch=c[0], cw=c[1], cd=c[2], cb=c[3])
        noticed = [ch for ch, at in notice_at.items() if cyc == at]
        if len(noticed) > 1:
            sys.exit("frame_sync gen: two held commit notices in cycle %d" % cyc)
        for ch in noticed:
            row.update(nv=1, nch=ch)
        ch = int(held_rng.integers(0, len(HELD_CASES) + 1)) if cyc >= START else None
        if ch not in HELD_CASES or ch == last_ch or symnum[ch] >= limits[ch]:
            ch = None
        if ch is not None:
            row.update(valid=1, ch=ch)
            if held_rng.random() < 0.12:
                row.update(i=int(held_rng.integers(-900, 900)), q=int(held_rng.integers(-900, 900)),
                           sym=symnum[ch] & 0xFFFF)
            else:
                model, j = models[ch], symnum[ch]
                if ch in notice_at and cyc > notice_at[ch] and ch not in apply_at:
                    apply_at[ch] = model.decide(j)
                    if j != HELD_CASES[ch]["decide"]:
                        sys.exit("frame_sync gen: held ch %d decided at %d" % (ch, j))
                yi, yq = model.front(j)
                acquired = j >= ACQ_FROM
                model.step(j, yi, yq, acquired)
                row.update(ontime=1 + 2 * int(acquired), i=yi, q=yq, sym=j & 0xFFFF)
                if ch in apply_at:
                    row.update(bank=int(j >= apply_at[ch]), apply=int(j == apply_at[ch]))
                if j == HELD_CASES[ch]["decide"] - 1:
                    notice_at[ch] = cyc + 1
                symnum[ch] += 1
        last_ch = ch
        rows.append(row)
        cyc += 1
    rows += [blank_row() for _ in range(60)]

    write_slots(f"{out}/held_slots.txt", rows)
    counts, _ = write_expect(f"{out}/held_expect.txt", models.values(), lambda model, j, kind: True)
    print("frame_sync gen: held commit instance, cycles %d, expected %s" % (len(rows), counts))

    # Require each case to take exactly the path of its review example
    for ch, case in HELD_CASES.items():
        model = models[ch]
        states = [(j, kw["value"]) for j, kind, kw in model.events if kind == "state"]
        print("  held ch %d states %s, decided at %d, apply at %s, gap %s" % (
            ch, states, case["decide"], apply_at.get(ch), model.gap))
        if apply_at.get(ch) != case["apply"] or states != case["states"]:
            sys.exit("frame_sync gen: held ch %d does not follow its planned path" % ch)
        steps = [h[1] for h in model.handover]
        if "handover" in case and steps[:len(case["handover"])] != case["handover"]:
            sys.exit("frame_sync gen: held ch %d took handover steps %s" % (ch, steps))
        counted = [j for j, last, k in model.tails if k]
        if "slips" in case and (counted != [e for e in case["ends"] if any(
                e - 32 < j <= e for j in case["slips"])] or "wait" in steps):
            sys.exit("frame_sync gen: held ch %d counted slips at %s, steps %s" % (ch, counted, steps))


# Carrier handover cases, each on its own channel of a fourth instance: a
# missed first refinement word and two slips two unique words apart in Track,
# the level hold in the second refinement word, a hold just after it,
# saturated outputs in the VERIFY unique word, a hold between the words that
# must not count and a frequency ramp that the phase loop misses, the direct
# handover outside the range, 8PSK with a long frame inside its range, and a
# phase jump inside the VERIFY unique word that leaves a whole turn to resolve.
# Each case lists the handover steps that its channel must take first.
HANDOVER_SEED = 909
HANDOVER_CASES = {
    0: dict(n=32, frame=128, mod=4, freq=0.003, symbols=3300,
            plan=["verify", "miss", "restart", "first", "refine", "wait", "restart", "first",
                  "refine"]),
    1: dict(n=32, frame=128, mod=4, freq=-0.004, symbols=2200,
            plan=["verify", "first", "flag", "restart", "first", "refine"]),
    2: dict(n=32, frame=128, mod=4, freq=0.002, symbols=2200,
            plan=["verify", "first", "refine", "restart", "first", "refine", "flagmiss", "restart",
                  "first", "refine"]),
    3: dict(n=32, frame=128, mod=4, freq=0.0035, symbols=2200,
            plan=["verify", "first", "flag", "restart", "first", "flag", "restart", "first",
                  "refine"]),
    4: dict(n=32, frame=256, mod=4, freq=-0.003, symbols=3200,
            plan=["verify", "first", "refine", "wait", "restart", "first"]),
    5: dict(n=32, frame=512, mod=4, freq=0.001, symbols=3600, plan=["direct"]),
    6: dict(n=32, frame=512, mod=8, freq=-0.0015, symbols=3600, plan=["verify", "first", "refine"]),
    7: dict(n=32, frame=128, mod=4, freq=0.001, symbols=2200, plan=["verify", "first", "refine"],
            turns=-1),
}
HANDOVER_START = 20


def handover_cases(out):
    """Write the slots and events of the handover instance."""
    rng = np.random.default_rng(HANDOVER_SEED)
    models, cfg = {}, []
    for ch, case in HANDOVER_CASES.items():
        stream = Stream(case["n"], case["frame"], 16, case["freq"], 0.1 + 0.11 * ch, HANDOVER_START,
                        mod=case["mod"], rng=np.random.default_rng(HANDOVER_SEED + 1 + ch))
        models[ch] = Model(stream, ch, 0)
        mode = 0x3300 | {2: 0, 4: 1, 8: 2}[case["mod"]]
        cfg += [(ch, 1, mode), (ch, 3, frame_word(case["n"], case["frame"])), (ch, 4, 0xD4F208B8),
                (ch, 5, 0x7A687E0E), (ch, 10, (TH_VERIFY << 8) | TH_SEARCH)]
    # Plan each case on the unique word ends of the framing, the first one
    # that a hit after ACQ_FROM can verify being frame 1 or later
    frames = {ch: HANDOVER_START + case["n"] - 1 + case["frame"] * np.arange(40)
              for ch, case in HANDOVER_CASES.items()}
    models[0].st.missing = {3}
    models[0].st.slips = [(frames[0][8] - 10, 0.25), (frames[0][10] - 10, 0.25)]
    models[1].st.holds = [(frames[1][4] - 5, frames[1][4] - 3)]
    models[2].st.holds = [(frames[2][4] + 60, frames[2][4] + 61), (frames[2][7] + 60, frames[2][7] + 60)]
    models[2].st.missing = {8}
    models[3].st.gains = [(frames[3][2] - 8, frames[3][2] - 2, 5.0)]
    models[3].st.holds = [(frames[3][5] - 20, frames[3][5] - 20)]
    models[4].st.holds = [(frames[4][2] + 130, frames[4][2] + 140)]
    models[4].st.ramps = [(frames[4][5] + 10, 1 / 256)]
    models[7].st.slips = [(frames[7][2] - 7, 0.25)]

    rows = []
    symnum = {ch: 0 for ch in HANDOVER_CASES}
    last_ch, cyc = None, 0
    while any(symnum[ch] < case["symbols"] for ch, case in HANDOVER_CASES.items()):
        row = blank_row()
        if cyc < len(cfg):
            c = cfg[cyc]
            row.update(cv=1, cch=c[0], cw=c[1], cd=c[2])
        ch = int(rng.integers(0, 9)) if cyc >= START else None
        if ch not in HANDOVER_CASES or ch == last_ch or symnum[ch] >= HANDOVER_CASES[ch]["symbols"]:
            ch = None
        if ch is not None:
            model, j = models[ch], symnum[ch]
            yi, yq = model.front(j)
            acquired = j >= ACQ_FROM
            hold = model.st.hold(j)
            model.step(j, yi, yq, acquired, hold)
            row.update(valid=1, ch=ch, ontime=1 + 2 * int(acquired) + 4 * int(hold), i=yi, q=yq,
                       sym=j & 0xFFFF)
            symnum[ch] += 1
        last_ch = ch
        rows.append(row)
        cyc += 1
    rows += [blank_row() for _ in range(60)]

    write_slots(f"{out}/handover_slots.txt", rows)
    counts, modes = write_expect(f"{out}/handover_expect.txt", models.values(),
                                 lambda model, j, kind: True)
    print("frame_sync gen: handover instance, cycles %d, expected %s" % (len(rows), counts))
    print("  mode posts by mode %s" % dict(sorted(modes.items())))

    # Require each case to take the handover steps it was planned for
    for ch, case in HANDOVER_CASES.items():
        model = models[ch]
        steps = [h[1] for h in model.handover]
        print("  handover ch %d: %s" % (ch, model.handover))
        if steps[:len(case["plan"])] != case["plan"]:
            sys.exit("frame_sync gen: handover ch %d took %s, planned %s" % (ch, steps, case["plan"]))
        turns = [h[2] for h in model.handover if h[1] == "refine"]
        if "turns" in case and turns[0] != case["turns"]:
            sys.exit("frame_sync gen: handover ch %d turned %d, planned %d" % (ch, turns[0], case["turns"]))
    return len(rows)


def shift_cases(out):
    """Write the slots and events of the framing shift instance."""
    shift_rng = np.random.default_rng(SHIFT_SEED)
    models = {}
    cfg = []
    for ch, case in SHIFT_CASES.items():
        n, th = case.get("n", 32), case.get("search_th", TH_SEARCH)
        th_verify = case.get("verify_th", TH_VERIFY)
        stream = Stream(n, 256, 16, 0.0005 * (ch + 1), 0.15 + 0.2 * ch, 0,
                        rng=np.random.default_rng(SHIFT_SEED + 1 + ch))
        stream.ends = case["ends"]
        stream.drop = case.get("drop")
        stream.slips = case.get("slips", [])
        model = Model(stream, ch, 0, th_search=th)
        model.th_verify = th_verify
        model.new_frame = 256
        model.miss_limit = case["miss_limit"]
        models[ch] = model
        mode = (case["miss_limit"] << 12) | 0x301
        for bank in (0, 1):
            cfg += [(ch, 1, mode, bank), (ch, 3, frame_word(n, 256), bank),
                    (ch, 4, 0xD4F208B8, bank), (ch, 5, 0x7A687E0E, bank),
                    (ch, 10, (th_verify << 8) | th, bank)]

    rows = []
    symnum = {ch: 0 for ch in SHIFT_CASES}
    notice_at, apply_at = {}, {}
    last_ch = None
    cyc = 0
    while min(symnum.values()) < SHIFT_SYMBOLS or len(rows) < START:
        row = blank_row()
        if cyc < len(cfg):
            c = cfg[cyc]
            row.update(cv=1, cch=c[0], cw=c[1], cd=c[2], cb=c[3])
        noticed = [ch for ch, at in notice_at.items() if cyc == at]
        for ch in noticed:
            row.update(nv=1, nch=ch)
        ch = int(shift_rng.integers(0, len(SHIFT_CASES) + 1)) if cyc >= START else None
        if ch not in SHIFT_CASES or ch == last_ch or symnum[ch] >= SHIFT_SYMBOLS:
            ch = None
        if ch is not None:
            row.update(valid=1, ch=ch)
            if shift_rng.random() < 0.12:
                row.update(i=int(shift_rng.integers(-900, 900)), q=int(shift_rng.integers(-900, 900)),
                           sym=symnum[ch] & 0xFFFF)
            else:
                model, j, case = models[ch], symnum[ch], SHIFT_CASES[ch]
                if ch in notice_at and cyc > notice_at[ch] and ch not in apply_at:
                    apply_at[ch] = model.decide(j)
                    if j != case["decide"]:
                        sys.exit("frame_sync gen: shift ch %d decided at %d" % (ch, j))
                yi, yq = model.front(j)
                acquired = j >= ACQ_FROM
                model.step(j, yi, yq, acquired)
                row.update(ontime=1 + 2 * int(acquired), i=yi, q=yq, sym=j & 0xFFFF)
                if ch in apply_at:
                    row.update(bank=int(j >= apply_at[ch]), apply=int(j == apply_at[ch]))
                if "decide" in case and j == case["decide"] - 1:
                    notice_at[ch] = cyc + 1
                symnum[ch] += 1
        last_ch = ch
        rows.append(row)
        cyc += 1
    rows += [blank_row() for _ in range(60)]

    write_slots(f"{out}/shift_slots.txt", rows)
    counts, _ = write_expect(f"{out}/shift_expect.txt", models.values(), lambda model, j, kind: True)
    print("frame_sync gen: framing shift instance, cycles %d, expected %s" % (len(rows), counts))

    # Require each case to take exactly its planned path
    for ch, case in SHIFT_CASES.items():
        model = models[ch]
        states = [(j, kw["value"]) for j, kind, kw in model.events if kind == "state"]
        starts = [j - 1 for j, kind, kw in model.events if kind == "rel" and kw["sof"]]
        slips = [t for t in model.tails if t[2] != 0]
        print("  shift ch %d states %s, moves %s, frame starts %s, withheld after %s, "
              "unconfirmed %s, slips %s" % (ch, states, model.moves, starts, model.withheld,
                                            model.unconfirmed, slips))
        if model.unconfirmed != case.get("unconfirmed", []) or slips:
            sys.exit("frame_sync gen: shift ch %d confirms the wrong jumps" % ch)
        if states != case["states"] or model.moves != case["moves"]:
            sys.exit("frame_sync gen: shift ch %d does not follow its planned path" % ch)
        if model.withheld != SHIFT_WITHHELD[ch]:
            sys.exit("frame_sync gen: shift ch %d withholds after %s, planned %s" % (
                ch, model.withheld, SHIFT_WITHHELD[ch]))
    for ch in (3, 7):
        if apply_at.get(ch) != SHIFT_CASES[ch]["apply"]:
            sys.exit("frame_sync gen: shift ch %d applies at %s" % (ch, apply_at.get(ch)))


def main():
    chans = {
        0: dict(n=64, frame=256, esn0=12, freq=0.004, phase=0.31, start=37),
        1: dict(n=32, frame=160, esn0=14, freq=-0.002, phase=-0.12, start=5),
        2: dict(n=48, frame=200, esn0=13, freq=0.001, phase=0.45, start=90),
        5: dict(n=64, frame=128, esn0=15, freq=-0.003, phase=0.05, start=11),
        3: dict(n=64, frame=128, esn0=16, freq=0.001, phase=0.1, start=20, mod=8),
        4: dict(n=64, frame=128, esn0=12, freq=-0.0015, phase=-0.2, start=9),
    }
    restart_ch, restart_cycle = 2, 14001
    second = dict(n=64, frame=256, esn0=12, freq=0.0025, phase=-0.2, start=60)

    streams = {ch: Stream(p["n"], p["frame"], p["esn0"], p["freq"], p["phase"], p["start"],
                          mod=p.get("mod", 4))
               for ch, p in chans.items()}
    # Channel 0 loses three unique words in a row, then slips; channel 1 slips twice
    streams[0].missing = {22, 23, 24}
    streams[0].slips = [(9 * 256 + 120, 0.25), (36 * 256 + 100, -0.25)]
    streams[1].slips = [(14 * 160 + 90, -0.25), (25 * 160 + 40, 0.5)]
    streams[5].slips = [(20 * 128 + 70, 0.25)]
    # Channel 5 sends its second frame without a unique word, so VERIFY misses once
    streams[5].missing = {1}
    # Channels 3 (8PSK) and 4 (QPSK) slip before, inside and after a unique word
    for ch, planned in SLIP_PLAN.items():
        p = chans[ch]
        streams[ch].slips = [(p["start"] + f * p["frame"] + pos, turn) for f, pos, turn, _ in planned]
    second_stream = Stream(second["n"], second["frame"], second["esn0"], second["freq"],
                           second["phase"], second["start"])

    models = {ch: Model(streams[ch], ch, 0) for ch in chans}
    apply_at = {}
    for ch, (_, frame) in COMMITS.items():
        models[ch].new_frame = frame

    # Set the edge channel's SEARCH_TH just above its peak metric, so it must
    # stay in SEARCH. It takes the odd slots that the schedule leaves empty.
    edge_peak, edge_th = edge_threshold(NUM_CYCLES // 2)
    edge_rng = np.random.default_rng(EDGE_SEED + 1)
    models[EDGE_CH] = Model(edge_stream(), EDGE_CH, 0, th_search=edge_th)
    chans[EDGE_CH] = dict(n=16, frame=128)
    print("frame_sync gen: channel %d peak metric %d, SEARCH_TH %d" % (EDGE_CH, edge_peak, edge_th))

    # Add the channel whose held commit is armed and then disarmed by a VERIFY miss
    rearm_rng = np.random.default_rng(REARM_SEED + 1)
    chans[REARM_CH] = dict(n=32, frame=128, esn0=16, freq=0.001, phase=0.1, start=5)
    p = chans[REARM_CH]
    streams[REARM_CH] = Stream(p["n"], p["frame"], p["esn0"], p["freq"], p["phase"], p["start"],
                               rng=np.random.default_rng(REARM_SEED))
    models[REARM_CH] = Model(streams[REARM_CH], REARM_CH, 0)
    models[REARM_CH].new_frame = p["frame"]
    notice_at = {ch: at for ch, (at, _) in COMMITS.items()}
    second_model = Model(second_stream, restart_ch, 1)
    symnum = {ch: 0 for ch in chans}
    epoch = {ch: 0 for ch in chans}
    fed = {ch: [] for ch in chans}
    fed_second = []

    cfg = []
    for k, ch in enumerate(chans):
        p = chans[ch]
        mode = 0x3300 | {2: 0, 4: 1, 8: 2}[p.get("mod", 4)]
        cfg += [(ch, 1, mode), (ch, 3, frame_word(p["n"], p["frame"])), (ch, 4, 0xD4F208B8),
                (ch, 5, 0x7A687E0E), (ch, 10, (TH_VERIFY << 8) | models[ch].th_search)]
    # The second bank of a commit channel differs in its frame length only, and
    # not at all for the channel that moves its framing
    held_frames = {ch: frame for ch, (_, frame) in COMMITS.items()}
    held_frames[REARM_CH] = chans[REARM_CH]["frame"]
    for ch, frame in held_frames.items():
        p = chans[ch]
        cfg += [(ch, 1, 0x3301, 1), (ch, 3, frame_word(p["n"], frame), 1),
                (ch, 4, 0xD4F208B8, 1), (ch, 5, 0x7A687E0E, 1),
                (ch, 10, (TH_VERIFY << 8) | models[ch].th_search, 1)]
    cfg = [c if len(c) == 4 else c + (0,) for c in cfg]
    second_cfg = [(restart_ch, 1, 0x3301), (restart_ch, 3, frame_word(second["n"], second["frame"])),
                  (restart_ch, 4, 0xD4F208B8), (restart_ch, 5, 0x7A687E0E),
                  (restart_ch, 10, (TH_VERIFY << 8) | TH_SEARCH)]

    rows = []
    others = [1, 2, 5, 3, 4]
    last_ch = None
    in_second = False
    for cyc in range(NUM_CYCLES):
        row = dict(valid=0, ch=0, epoch=0, ontime=0, i=0, q=0, sym=0, rst=0, rch=0,
                   cv=0, cch=0, cw=0, cd=0, bank=0, apply=0, nv=0, nch=0)
        if cyc < len(cfg):
            row.update(cv=1, cch=cfg[cyc][0], cw=cfg[cyc][1], cd=cfg[cyc][2], cb=cfg[cyc][3])
        noticed = [ch for ch, at in notice_at.items() if cyc == at]
        if len(noticed) > 1:
            sys.exit("frame_sync gen: two held commit notices in cycle %d" % cyc)
        for ch in noticed:
            row.update(nv=1, nch=ch)
        if cyc == restart_cycle:
            row.update(rst=1, rch=restart_ch)
            epoch[restart_ch] ^= 1
        k = cyc - restart_cycle - 2
        if 0 <= k < len(second_cfg):
            row.update(cv=1, cch=second_cfg[k][0], cw=second_cfg[k][1], cd=second_cfg[k][2])
        if cyc >= START:
            if cyc % 2 == 0:
                ch = 0
            else:
                ch = int(RNG.choice(others)) if RNG.random() > 0.08 else None
                if ch is None and cyc % 4 == 1:
                    ch = EDGE_CH
                elif ch is None and cyc % 4 == 3:
                    ch = REARM_CH
                if ch == restart_ch and restart_cycle - 1 <= cyc < restart_cycle + 17:
                    ch = None
            if ch is not None and ch != last_ch:
                row.update(valid=1, ch=ch, epoch=epoch[ch])
                draw = {EDGE_CH: edge_rng, REARM_CH: rearm_rng}.get(ch, RNG)
                if draw.random() < 0.12:
                    row.update(ontime=0, i=int(draw.integers(-900, 900)),
                               q=int(draw.integers(-900, 900)), sym=symnum[ch] & 0xFFFF)
                else:
                    if ch == restart_ch and cyc > restart_cycle:
                        if not in_second:
                            in_second, symnum[ch] = True, 0
                        model = second_model
                        fed_second.append((symnum[ch], cyc))
                    else:
                        model = models[ch]
                        fed[ch].append((symnum[ch], cyc))
                    j = symnum[ch]
                    # The notice is seen from the cycle after it, by the next on-time symbol
                    if ch in notice_at and cyc > notice_at[ch] and ch not in apply_at:
                        apply_at[ch] = model.decide(j)
                        if ch in COMMITS:
                            streams[ch].change = (apply_at[ch], COMMITS[ch][1])
                    yi, yq = model.front(j)
                    # Symbols before ACQ_FROM lack the acquired mark, so no
                    # search hit can come from them
                    acquired = j >= ACQ_FROM
                    state_before = model.state
                    model.step(j, yi, yq, acquired)
                    if ch == REARM_CH:
                        rearm_plan(model, j, cyc, state_before, notice_at)
                    row.update(ontime=1 + 2 * int(acquired), i=yi, q=yq, sym=j & 0xFFFF)
                    if ch in apply_at:
                        row.update(bank=int(j >= apply_at[ch]), apply=int(j == apply_at[ch]))
                    symnum[ch] += 1
            last_ch = ch
        rows.append(row)

    # Events of symbols still in flight at the restart are lost with their epoch
    sym_cycle = {ch: dict(fed[ch]) for ch in chans}

    def keep(ch, sess, j, kind):
        if ch != restart_ch or sess != 0:
            return True
        limit = 11 if kind == "state" else 16
        return sym_cycle[ch][j] + limit <= restart_cycle

    write_slots(f"{OUT}/slots.txt", rows)
    counts, modes = write_expect(f"{OUT}/expect.txt", list(models.values()) + [second_model],
                                 lambda model, j, kind: keep(model.ch, model.sess, j, kind))

    # The same channel 0 symbols alone, on every third cycle
    with open(f"{OUT}/alone.txt", "w") as f:
        k = 0
        ch0 = [r for r in rows if r["valid"] and r["ch"] == 0]
        for cyc in range(3 * len(ch0) + START + 40):
            r = dict(valid=0, ch=0, epoch=0, ontime=0, i=0, q=0, sym=0, rst=0, rch=0,
                     cv=0, cch=0, cw=0, cd=0, cb=0, bank=0, apply=0, nv=0, nch=0)
            if cyc < 5:
                c = cfg[cyc]
                r.update(cv=1, cch=c[0], cw=c[1], cd=c[2])
            if cyc >= START and (cyc - START) % 3 == 0 and k < len(ch0):
                r.update({key: ch0[k][key] for key in ("valid", "ch", "epoch", "ontime", "i", "q", "sym")})
                k += 1
            f.write("{valid} {ch} {epoch} {ontime} {i} {q} {sym} {rst} {rch} {cv} {cch} {cw} {cd} "
                    "{cb} {bank} {apply} {nv} {nch}\n".format(**r))

    print("frame_sync gen: cycles %d, expected %s" % (NUM_CYCLES, counts))
    print("  mode posts by mode %s" % dict(sorted(modes.items())))
    verify_misses = sum(1 for m in list(models.values()) + [second_model]
                        for j, k, kw in m.events if k == "cmode" and kw["mode"] == CM_FREQ
                        and not kw["clear"])
    if modes.get(CM_HOLD, 0) < 5 or verify_misses < 1:
        sys.exit("frame_sync gen: schedule lacks hold posts or a VERIFY miss")
    for ch, model in models.items():
        st = [kw["value"] for _, k, kw in model.events if k == "state"]
        print("  ch %d states %s, handover %s" % (ch, st, [h[:2] for h in model.handover]))
    st = [kw["value"] for _, k, kw in second_model.events if k == "state"]
    print("  ch %d session 1 states %s" % (restart_ch, st))
    if len(apply_at) != len(notice_at) or counts.get("applied", 0) != len(notice_at):
        sys.exit("frame_sync gen: a held commit was not decided and applied")
    check_rearm(models[REARM_CH], apply_at[REARM_CH])
    for ch in notice_at:
        print("  ch %d commit applied at symbol %d, gap %s at the decision" %
              (ch, apply_at[ch], models[ch].gap))

    # Check that every planned slip is counted once, at the planned unique word
    for ch, planned in SLIP_PLAN.items():
        model, p = models[ch], chans[ch]
        flags = sum(kw["slip"] for _, k, kw in model.events if k == "rel")
        ends = {j: (last, k) for j, last, k in model.tails}
        print("  ch %d slips flagged %d, unique words with a jump %s" % (
            ch, flags, [(j, last, k) for j, last, k in model.tails if last or k]))
        for f, pos, turn, (uw_frame, last, k) in planned:
            end = p["start"] + uw_frame * p["frame"] + p["n"] - 1
            if ends.get(end) != (last, k):
                sys.exit("frame_sync gen: ch %d slip at frame %d position %d gave %s at symbol %d, "
                         "planned %s" % (ch, f, pos, ends.get(end), end, (last, k)))
        if flags != len(planned):
            sys.exit("frame_sync gen: ch %d flags %d slips, planned %d" % (ch, flags, len(planned)))

    held_cases(OUT)
    handover_cases(OUT)
    shift_cases(OUT)


if __name__ == "__main__":
    main()
