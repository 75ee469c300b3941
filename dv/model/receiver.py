# Receiver transaction model

import cmath
import math
from dataclasses import dataclass, field

import numpy as np
from scipy.signal import lfilter

from . import handover
from .handover import HOLD_1, HOLD_2, HOLD_STAGES, PULL_IN, TRACK, WAIT
from .wavegen import GRAY

A_REF = 512.0
LOOP_DELAY = 16
MF_DELAY = 8
POST_DELAY = 24
# A commit is decided at the first on-time symbol that reaches the frame sync 17
# cycles or more after the write's access phase starts. A symbol reaches the frame
# sync this many cycles after the input beat that makes the timing front emit it.
COMMIT_DELAY = 17
COMMIT_MARGIN = 24
FRAME_SYNC_DELAY = {3: 48, 2: 43}
SWITCH_BEATS = 64
AGC_BLOCK = 256
GAIN_BLOCK = 32
SYMBOL_GAIN_LIMIT = 8.0
GAIN_HOLD_BLOCKS = 9
ACQUIRED_OUTPUT = (GAIN_HOLD_BLOCKS + 2) * GAIN_BLOCK
# The loops hold through a block whose gain came from a block power off by more
# than 6 dB, and skip updates from outputs beyond twice A_ref in a component
LEVEL_HOLD_STEP = 0.5
LARGE_LIMIT = 1024
TIMING_STEP_LIMIT = 1.0 / 32
TIMING_INTEGRATOR_LIMIT = 1.0 / 16

SEARCH, VERIFY, LOCK = 0, 1, 2
# A turn between unique-word quarters above atan(2^-s) is a jump
# Shortest unique word whose hard-decision metric tests a miss
TRUSTED_UW = 32
# Share of the last amplitude that the quarters after a counted jump keep
JUMP_SHARE = 0.75
JUMP_SHIFT = {2: 0, 4: 1, 8: 2}
FREQUENCY, HOLD, PHASE_ACQ, PHASE_TRACK = 0, 1, 2, 3

HALFBAND_HALVES = {
    "A": [-1068, 0, 9260, 16384],
    "B": [254, 0, -1766, 0, 9704, 16384],
    "C": [72, 0, -334, 0, 1020, 0, -2711, 0, 10145, 16384],
}
ANTI_ALIAS_HALF = [447, 0, -785, 0, 1527, 0, -3117, 0, 10306, 16012]
# Lowest ratio that takes the anti-alias filter, as a Q6.26 code (2.8 rounded)
ANTI_ALIAS_CODE = 187904819
SPS_FRAC = 26
STAGES = {"large": ("A", "B", "C"), "small": ("B", "C")}


def symmetric(half):
    return np.array(half + half[-2::-1], dtype=float) / 32768.0


def decimation_stages(sps, most=3):
    if sps < 4.0:
        return 0
    if sps < 8.0:
        return 1
    if sps < 16.0 or most < 3:
        return 2
    return 3


def round12(x):
    real = np.clip(np.floor(x.real + 0.5), -2048, 2047)
    imag = np.clip(np.floor(x.imag + 0.5), -2048, 2047)
    return real + 1j * imag


def large(y):
    return not (-LARGE_LIMIT <= y.real < LARGE_LIMIT and -LARGE_LIMIT <= y.imag < LARGE_LIMIT)


def saturated(y):
    return y.real in (-2048, 2047) or y.imag in (-2048, 2047)


def quantize_log(value):
    return math.floor(value * 64 + 0.5) / 64


def limit(value, bound):
    return min(max(value, -bound), bound)


def gain_factor(gain):
    # shift by the integer part and a 16-bit mantissa for the fraction
    whole = math.floor(gain)
    mantissa = math.floor(2.0 ** (15 + gain - whole) + 0.5)
    return 2.0 ** whole * mantissa / 32768.0


# ingress and AGC
def ingress(samples, cfg, agc_switch=None):
    target = math.log2(2048.0 ** 2) - cfg.agc_target / 16.0
    step = 2.0 ** -cfg.agc_shift
    out = np.empty(len(samples), dtype=complex)
    gains = [0.0, 0.0]
    for block, start in enumerate(range(0, len(samples), AGC_BLOCK)):
        gain = gains[block]
        chunk = round12(samples[start:start + AGC_BLOCK] * (gain_factor(gain) / 16.0))
        out[start:start + AGC_BLOCK] = chunk
        if len(chunk) < AGC_BLOCK:
            break
        power = float(np.mean(chunk.real ** 2 + chunk.imag ** 2))
        level = math.log2(power) if power > 0 else 0.0

        # committed AGC fields act from the block whose last beat is the switch beat or later
        if agc_switch is not None and start + AGC_BLOCK - 1 >= agc_switch[0]:
            target = math.log2(2048.0 ** 2) - agc_switch[1] / 16.0
            step = 2.0 ** -agc_switch[2]

        # acquisition step: whole correction from block 0, none from block 1
        if block == 0:
            update = gains[block + 1] + (target - level) / 2
        elif block == 1:
            update = gains[block + 1]
        else:
            update = gains[block + 1] + (target - level) / 2 * step
        gains.append(min(max(quantize_log(update), -8.0), 16.0))
    return out, np.array(gains)


# decimator
def anti_alias_on(ratio):
    """Ratio after the halfbands against the code of 2.8, exact because the ratio
    is a register code divided by a power of two."""
    return ratio * 2 ** SPS_FRAC >= ANTI_ALIAS_CODE


def decimate(x, sps, most=3):
    k = decimation_stages(sps, most)
    for name in ("A", "B", "C")[3 - k:]:
        x = round12(lfilter(symmetric(HALFBAND_HALVES[name]), 1.0, x))[1::2]
    ratio = sps / 2 ** k
    if anti_alias_on(ratio):
        x = round12(lfilter(symmetric(ANTI_ALIAS_HALF), 1.0, x))
    return x, k, ratio


def decimated_time(n, k, ratio):
    """Input-sample time of decimated sample n, filter delays removed."""
    t = np.asarray(n, dtype=float)
    if anti_alias_on(ratio):
        t = t - 9
    for name in ("A", "B", "C")[3 - k:][::-1]:
        delay = (len(HALFBAND_HALVES[name]) * 2 - 2) / 2
        t = 2 * t + 1 - delay
    return t


# detectors
def gardner_error(mid, previous, current):
    return (mid.conjugate() * (previous - current)).real / (A_REF * A_REF)


POWER_LIMIT = 32.0
FLL_ERROR_LIMIT = {2: 32.0, 4: 32.0, 8: 4.0}
FLL_START = {2: 0, 4: 0, 8: 256}


def clamp_complex(value):
    return complex(min(max(value.real, -POWER_LIMIT), POWER_LIMIT),
                   min(max(value.imag, -POWER_LIMIT), POWER_LIMIT))


def half_power(y, order):
    # (y / A_ref)^(M/2) by successive squaring, each square held to the limit
    power = y / A_REF
    for _ in range(int(math.log2(order)) - 1):
        power = clamp_complex(power * power)
    return power


def fll_error(current, previous, order):
    cross = clamp_complex(half_power(current, order) * half_power(previous, order).conjugate())
    limit = FLL_ERROR_LIMIT[order]
    return min(max(2 * cross.real * cross.imag, -limit), limit)


def carrier_error(y, order):
    nearest = round(cmath.phase(y) * order / (2 * math.pi))
    return (y * cmath.exp(-2j * math.pi * nearest / order)).imag / A_REF


# demapper
def llr_tables(order):
    pts = np.exp(2j * np.pi * np.arange(order) / order)
    bits = np.array(GRAY[order])
    return pts, bits


def demap(y, amplitude, sigma2, order, llr_shift):
    pts, bits = llr_tables(order)
    metric = (y * np.conj(pts)).real
    scale = 2 * amplitude / sigma2
    out = [0, 0, 0]
    for b in range(bits.shape[1]):
        value = scale * (metric[bits[:, b] == 0].max() - metric[bits[:, b] == 1].max())
        value /= 2.0 ** (llr_shift - 2)
        rounded = math.floor(abs(value) + 0.5)
        out[b] = int(math.copysign(min(rounded, 31), value)) if rounded else 0
    return out


def magnitude_approx(z):
    a, b = abs(z.real), abs(z.imag)
    return max(a, b) + min(a, b) / 2


@dataclass
class SessionResult:
    outputs: list = field(default_factory=list)
    lock_symbol: int = None
    lock_beat: int = None
    stop_beat: int = None
    stop_commit: object = None
    restart_beat: int = None
    agc_rerun: object = None
    commits_applied: list = field(default_factory=list)
    events: list = field(default_factory=list)
    trace: dict = field(default_factory=dict)


def run_session(samples, beat_cycles, cfg, commits=(), log=None):
    """Process one session of a channel's accepted samples.

    samples are the complex 16-bit inputs of the session, beat_cycles their
    input cycles, commits a list of (access cycle, config) written during the session.
    A commit that changes the AGC fields is decided before its switch beat, so the
    session is run again with the ingress switching there.
    """
    result = _run_session(samples, beat_cycles, cfg, commits, None)
    if result.agc_rerun is not None:
        result = _run_session(samples, beat_cycles, cfg, commits, result.agc_rerun)
    return result


def _run_session(samples, beat_cycles, cfg, commits, agc_switch):
    result = SessionResult()
    commits = list(commits)
    fs_delay = FRAME_SYNC_DELAY[cfg.stages]

    # vectorized front end
    ingress_out, agc_gains = ingress(samples, cfg, agc_switch)
    xd, k, ratio = decimate(ingress_out, cfg.sps, cfg.stages)
    result.trace["agc_gains"] = agc_gains
    result.trace["stages"] = k
    result.trace["ratio"] = ratio

    t_nom = ratio / 2
    taps = cfg.taps
    nmax = int(len(xd) / ratio * 1.02) + 64
    zbuf = np.zeros(2 * nmax + 80, dtype=complex)
    zcount = 32
    ring_t = [t_nom] * nmax
    ring_f = [0.0] * nmax

    # per on-time traces, indexed by on-time count q = j + 8
    y_on = np.zeros(nmax, dtype=complex)
    hard = np.zeros(nmax, dtype=complex)
    front_time = np.zeros(nmax)
    front_theta = np.zeros(nmax)
    front_beat = np.zeros(nmax, dtype=np.int64)
    front_freq = np.zeros(nmax)
    front_offset = np.zeros(nmax)
    state_trace = np.zeros(nmax, dtype=np.int8)
    err_c = np.zeros(nmax)
    acquired_trace = np.zeros(nmax, dtype=np.int8)
    held_trace = np.zeros(nmax, dtype=np.int8)
    level_trace = np.zeros(nmax, dtype=bool)
    mode_trace = np.zeros(nmax, dtype=np.int8)
    stage_trace = np.full(nmax, -1, dtype=np.int8)
    err_t = np.full(nmax, np.nan)
    mid_trace = np.full(nmax, np.nan, dtype=complex)
    carrier_trace = np.zeros(nmax)
    noise_trace = np.full(nmax, np.nan)

    # front state
    tau = 0.0
    period = t_nom
    ontime = True
    front_sym = 0
    theta = 0.0
    f_off = 0.0
    f_loop = 0.0
    freq = 0.0
    posts = {}
    x0 = x1 = x2 = x3 = 0j

    # back state
    gs = [0.0, 0.0]
    level_hold = {}
    gain = 1.0
    next_gain = 1.0
    power_acc = 0.0
    count = 0
    timing_int = 0.0
    timing_track = False
    carrier_int = 0.0
    carrier_mode = FREQUENCY
    back_events = {}
    prev_on = None
    mid_label = None
    mid_value = 0j
    mid_large = False
    a_ref2 = A_REF * A_REF

    # frame sync state
    fs_state = SEARCH
    expected = None
    misses = 0
    in_lock_found = False
    refined = False
    stage = None
    level_flag = False
    level_watch = None
    word_one = None
    refine_first = None
    history = []
    shift_test = None
    amplitude = None
    sigma2 = None
    rot_until = None
    rot = 1 + 0j
    release_start = release_end = None
    slip_pending = False
    pending = None

    order = cfg.mod_order
    uw = cfg.uw_symbols()
    search_threshold = cfg.search_th * 1.5 * cfg.uw_len / 256

    def gains_now():
        mult_t = 1 if timing_track else 2 ** cfg.t_boost
        mult_c = 1 if carrier_mode == PHASE_TRACK else 2 ** cfg.c_boost
        return (cfg.kp_t * mult_t, cfg.ki_t * mult_t * mult_t,
                cfg.kp_c * mult_c, cfg.ki_c * mult_c * mult_c)

    kp_t, ki_t, kp_c, ki_c = gains_now()
    k_fll = cfg.fll_gain
    scale_pow = 2 ** k

    for n in range(len(xd)):
        beat = (n + 1) * scale_pow - 1
        cycle = beat_cycles[beat]

        # a session that a committed SPS ends stops at the switch beat
        if result.restart_beat is not None and beat >= result.restart_beat:
            break

        # commits written to the channel, in SEARCH a restart, else pending
        if commits and cycle + fs_delay >= commits[0][0] and pending is None:
            commit_cycle, new_cfg = commits.pop(0)
            if fs_state == SEARCH:
                result.stop_beat = beat
                result.stop_commit = (commit_cycle, new_cfg)
                break
            pending = {"access": commit_cycle, "cfg": new_cfg, "apply": None}

        x3, x2, x1, x0 = x2, x1, x0, xd[n]
        visit = []

        # timing and carrier front
        while tau < 1.0:
            mu = tau
            c0 = -mu * (mu - 1) * (mu - 2) / 6
            c1 = (mu + 1) * (mu - 1) * (mu - 2) / 2
            c2 = -(mu + 1) * mu * (mu - 2) / 2
            c3 = (mu + 1) * mu * (mu - 1) / 6
            y = c0 * x3 + c1 * x2 + c2 * x1 + c3 * x0
            if ontime:
                # Ring values and a posted step apply from the advance after this sample
                if front_sym >= LOOP_DELAY:
                    period = ring_t[front_sym - LOOP_DELAY]
                    f_loop = ring_f[front_sym - LOOP_DELAY]
                post = posts.pop(front_sym, None)
                if post is not None:
                    theta += post[0]
                    f_off = 0.0 if post[2] else f_off + post[1]
                freq = f_off + f_loop
                if front_sym < nmax:
                    front_time[front_sym] = n - 2 + mu
                    front_theta[front_sym] = theta
                    front_beat[front_sym] = beat
                    front_freq[front_sym] = freq
                    front_offset[front_sym] = f_off
                visit.append((True, front_sym, zcount))
                ontime = False
            else:
                visit.append((False, front_sym, zcount))
                front_sym += 1
                ontime = True
            zbuf[zcount] = y * cmath.exp(-2j * math.pi * (theta - math.floor(theta)))
            zcount += 1
            theta += freq / 2
            tau += period
        tau -= 1.0

        if not visit:
            continue

        # matched filter, one output per visit
        target = None
        for entry in visit:
            if entry[0]:
                target = entry
        if target is None:
            if len(visit) != 1:
                continue
            target = visit[0]
        is_on, label, index = target
        j = label - MF_DELAY
        if pending is not None and pending["apply"] is not None and j >= pending["apply"]:
            taps = pending["cfg"].taps
        mf = complex(np.dot(taps, zbuf[index - 32:index + 1]))

        # Switch in a block's gain at its first on-time output. A mid output
        # carries the number of the on-time output before it, so it keeps that
        # output's block and gain.
        if is_on:
            gain = next_gain
        yg = complex(round12(np.array([mf * gain]))[0])

        if not is_on:
            mid_label = j
            mid_value = yg
            mid_large = large(yg)
            continue

        # symbol gain in blocks of on-time outputs
        q = count
        count += 1
        level_off = level_hold.get(q // GAIN_BLOCK, False)
        power_acc += yg.real * yg.real + yg.imag * yg.imag
        if count % GAIN_BLOCK == 0:
            block = q // GAIN_BLOCK
            mean_power = max(power_acc / GAIN_BLOCK, 1e-12)
            correction = (math.log2(a_ref2) - math.log2(mean_power)) / 4

            # wait for the AGC step, then take the whole correction once
            if block < GAIN_HOLD_BLOCKS or block == GAIN_HOLD_BLOCKS + 1:
                correction = 0.0
            elif block == GAIN_HOLD_BLOCKS:
                correction *= 2
            gs.append(limit(quantize_log(gs[block + 1] + correction), SYMBOL_GAIN_LIMIT))
            level_hold[block + 2] = block >= GAIN_HOLD_BLOCKS + 2 and abs(quantize_log(correction)) > LEVEL_HOLD_STEP
            power_acc = 0.0
            next_gain = 2.0 ** gs[block + 1]
        if q >= nmax:
            break
        acquired = q >= ACQUIRED_OUTPUT
        if mid_label == j - 1:
            mid_trace[q] = mid_value

        # mode changes posted for this symbol
        for action in back_events.pop(j, ()):
            if action == "hold":
                carrier_mode = HOLD
            elif action == "frequency":
                carrier_mode = FREQUENCY
            elif action == "phase_acq":
                carrier_mode = PHASE_ACQ
            elif action == "track":
                carrier_mode = PHASE_TRACK
            elif action == "timing_track":
                timing_track = True
            elif action == "restart":
                carrier_mode = FREQUENCY
                carrier_int = 0.0
                timing_track = False
            elif action == "config":
                new_cfg = pending["cfg"]
                result.commits_applied.append((pending["access"], j, beat))

                # a committed SPS starts a new session at the switch beat, AGC fields switch there
                if new_cfg.sps != cfg.sps:
                    result.restart_beat = beat + SWITCH_BEATS
                    result.stop_beat = result.restart_beat
                    result.stop_commit = (pending["access"], new_cfg)
                elif (new_cfg.agc_target, new_cfg.agc_shift) != (cfg.agc_target, cfg.agc_shift) \
                        and agc_switch is None:
                    result.agc_rerun = (beat + SWITCH_BEATS, new_cfg.agc_target, new_cfg.agc_shift)
                cfg = new_cfg
                taps = cfg.taps
                order = cfg.mod_order
                uw = cfg.uw_symbols()
                search_threshold = cfg.search_th * 1.5 * cfg.uw_len / 256
                k_fll = cfg.fll_gain
                pending = None

                # the three words of a refinement share their fields
                if fs_state == LOCK and stage in (HOLD_1, HOLD_2):
                    stage = WAIT
                    result.events.append(("wait", j, beat))
            kp_t, ki_t, kp_c, ki_c = gains_now()

        # loop holds of this output
        carrier_held = level_off or large(yg)
        timing_held = carrier_held or mid_large

        # timing back
        if prev_on is not None and mid_label == j - 1 and acquired and not timing_held:
            e_t = gardner_error(mid_value, prev_on, yg)
            v = limit(kp_t * e_t + timing_int, TIMING_STEP_LIMIT)
            timing_int = limit(timing_int + ki_t * e_t, TIMING_INTEGRATOR_LIMIT)
            err_t[q] = e_t
        else:
            v = limit(timing_int, TIMING_STEP_LIMIT)
        if j >= 0:
            ring_t[j] = t_nom * (1 + v)

        # carrier back
        if carrier_mode == FREQUENCY:
            fll_on = q >= ACQUIRED_OUTPUT + FLL_START[order]
            e_c = fll_error(yg, prev_on, order) if prev_on is not None and fll_on and not carrier_held else 0.0
            f_value = carrier_int
            carrier_int += k_fll * e_c
        elif carrier_mode == HOLD or carrier_held:
            e_c = 0.0
            f_value = carrier_int
        else:
            e_c = carrier_error(yg, order)
            f_value = carrier_int + kp_c * e_c
            carrier_int += ki_c * e_c
        if j >= 0:
            ring_f[j] = f_value
        err_c[q] = e_c
        carrier_trace[q] = carrier_int
        acquired_trace[q] = acquired
        held_trace[q] = carrier_held + 2 * timing_held
        level_trace[q] = level_off or saturated(yg)
        mode_trace[q] = carrier_mode
        prev_on = yg

        y_on[q] = yg
        hard[q] = (1 if yg.real >= 0 else -1) + 1j * (1 if yg.imag >= 0 else -1)
        state_trace[q] = fs_state

        # apply symbol of a pending commit, from the state in which symbol j meets the frame sync
        if pending is not None and pending["apply"] is None \
                and cycle + fs_delay >= pending["access"] + COMMIT_DELAY:
            if fs_state == SEARCH:
                apply = j + COMMIT_MARGIN
            elif expected - j >= COMMIT_MARGIN:
                apply = expected + 1
            else:
                apply = expected + cfg.frame_len + 1
            pending["apply"] = apply
            back_events.setdefault(apply, []).insert(0, "config")
            result.events.append(("commit", j, beat, apply))

        # frame sync
        nuw = cfg.uw_len

        # level hold after a refinement window sets the level flag
        if level_watch is not None and j <= level_watch and level_off:
            level_flag = True

        # hard-decision metric of the unique word ending at on-time output index end
        def hard_hit(end):
            if end + 1 < nuw:
                return False
            quarters = (hard[end - nuw + 1:end + 1] * uw).reshape(4, nuw // 4).sum(axis=1)
            return sum(magnitude_approx(complex(p)) for p in quarters) >= search_threshold

        # Test the neighbours of a unique word missed at E in LOCK, each with the fields
        # in force at its own end, and move the frame timing at E + 2 to the one that
        # alone hits, unless a held commit waits for an apply symbol after E + 2
        if shift_test is not None:
            if fs_state != LOCK:
                shift_test = None
            elif j == shift_test["end"] + 1:
                shift_test["hits"][1] = hard_hit(q)
            elif j == shift_test["end"] + 2:
                shift_test["hits"][2] = hard_hit(q)
                offsets = [offset for offset, hit in shift_test["hits"].items() if hit]
                held = pending is not None and pending["apply"] is not None and pending["apply"] > j
                if len(offsets) == 1 and not held:
                    expected += offsets[0]
                    result.events.append(("move", j, beat, offsets[0]))
                shift_test = None

        if fs_state == SEARCH:
            if hard_hit(q) and acquired:
                fs_state = VERIFY
                expected = j + cfg.frame_len
                back_events.setdefault(j + POST_DELAY, []).append("hold")
                result.events.append(("hit", j, beat))
        elif j == expected:
            window = y_on[q - nuw + 1:q + 1]
            pm = (window * uw).reshape(4, nuw // 4).sum(axis=1)
            total = pm.sum()
            energy = float(np.sum(window.real ** 2 + window.imag ** 2))
            found = abs(total) ** 2 >= cfg.verify_th * energy * nuw / 256
            post_symbol = j + POST_DELAY
            release = False

            # The refined handover takes the whole correlation in its hold stages and
            # while the level flag asks for a restart word
            whole = fs_state == VERIFY or stage in HOLD_STAGES or (refined and stage == PULL_IN and level_flag)

            # locate a phase jump between quarters, in LOCK only
            jump = 0
            if not whole:
                shift = JUMP_SHIFT[order]
                for m in range(1, 4):
                    turn = pm[m] * np.conj(pm[m - 1])
                    if 2 ** shift * abs(turn.imag) > turn.real:
                        jump = m
            partial = pm[jump:].sum()

            # A jump whose later quarters keep less than three quarters of the amplitude of
            # the last found word looks like a timing slip inside the word and is not counted
            word_amplitude = abs(partial) / (nuw * (4 - jump) // 4)
            false_jump = found and jump > 0 and amplitude is not None and word_amplitude < JUMP_SHARE * amplitude
            if found and not false_jump:
                amplitude = word_amplitude
                sigma2 = max(energy / nuw - amplitude ** 2, amplitude ** 2 / 1024)

            # the words whose windows the level flag watches
            def watch_window(clear):
                nonlocal level_flag, level_watch
                if clear:
                    level_flag = False
                if np.any(level_trace[q - nuw + 1:q + 1]):
                    level_flag = True
                level_watch = j + handover.LEVEL_WATCH

            # the VERIFY word and a restart word choose the handover and step like VERIFY
            def first_word(kind):
                nonlocal stage, word_one, history, refined, level_flag, level_watch
                df = handover.quarter_estimate(pm, nuw)
                ph = cmath.phase(total) / (2 * math.pi) + df * (nuw - 1) / 2
                posts[post_symbol] = (ph + df * POST_DELAY, df, False)
                history = []
                refined = handover.refined(order, nuw, cfg.frame_len)
                if refined:
                    # the carrier has been held since the search hit before a VERIFY word
                    if kind != "lock":
                        back_events.setdefault(post_symbol, []).append("hold")
                    stage = HOLD_1
                    word_one = (j, nuw)
                    watch_window(True)
                else:
                    back_events.setdefault(post_symbol, []).append("phase_acq")
                    stage = PULL_IN
                    level_flag = False
                    level_watch = None
                result.events.append((kind, j, beat, df, ph, refined))

            if found and fs_state == LOCK and not in_lock_found:
                back_events.setdefault(post_symbol, []).append("timing_track")
                in_lock_found = True

            if fs_state == VERIFY:
                if found:
                    fs_state = LOCK
                    misses = 0
                    in_lock_found = False
                    first_word("lock")
                    if result.lock_symbol is None:
                        result.lock_symbol = j
                        result.lock_beat = beat
                else:
                    fs_state = SEARCH
                    back_events.setdefault(post_symbol, []).append("frequency")
                    result.events.append(("verify_miss", j, beat))
            elif found:
                misses = 0
                if stage == HOLD_1:
                    # first refinement word, kept for the second
                    df2 = handover.quarter_estimate(pm, nuw)
                    ph2 = cmath.phase(total) / (2 * math.pi)
                    distance = j - word_one[0] + (word_one[1] - nuw) // 2
                    refine_first = (df2, ph2, distance)
                    watch_window(False)
                    stage = HOLD_2
                elif stage == HOLD_2:
                    watch_window(False)
                    if level_flag:
                        stage = WAIT
                        result.events.append(("wait", j, beat))
                    else:
                        df3 = handover.quarter_estimate(pm, nuw)
                        ph3 = cmath.phase(total) / (2 * math.pi)
                        phase, frequency, turns = handover.refinement(refine_first, df3, ph3, nuw, POST_DELAY)
                        posts[post_symbol] = (phase, frequency, False)
                        back_events.setdefault(post_symbol, []).append("phase_acq")
                        stage = PULL_IN
                        result.events.append(("refine", j, beat, frequency, turns, refine_first, df3, ph3))
                elif stage == WAIT or (stage == PULL_IN and refined and level_flag):
                    first_word("restart_word")
                elif false_jump:
                    # no step, no slip, the last word's estimates, and the frame withheld
                    if stage == PULL_IN:
                        back_events.setdefault(post_symbol, []).append("track")
                        stage = TRACK
                    result.events.append(("false_jump", j, beat, jump))
                else:
                    ph = cmath.phase(partial) / (2 * math.pi)
                    slip = round(ph * order)
                    step = ph if order == 8 else slip / order
                    if step != 0:
                        posts[post_symbol] = (step, 0.0, False)
                        rot_until = post_symbol - 1
                        rot = cmath.exp(-2j * math.pi * step)
                    if slip % order:
                        result.events.append(("slip", j, beat, slip))
                    slipped = slip % order != 0

                    # A sign of a wrong turn in Track waits for a restart word, and the
                    # frame after it is not released, so its slip flag is lost
                    estimate = handover.quarter_estimate(pm, nuw)
                    signs = refined and stage == TRACK and handover.refined(order, nuw, cfg.frame_len)
                    if signs and handover.wrong_turn(history, slipped, estimate, cfg.frame_len):
                        back_events.setdefault(post_symbol, []).append("hold")
                        stage = WAIT
                        result.events.append(("wait", j, beat))
                    else:
                        if slipped:
                            slip_pending = True
                        if stage == PULL_IN:
                            back_events.setdefault(post_symbol, []).append("track")
                            stage = TRACK
                        history.append((slipped, estimate))
                        release = True
            else:
                misses += 1
                result.events.append(("miss", j, beat))
                if misses >= cfg.miss_limit:
                    fs_state = SEARCH
                    stage = None
                    level_watch = None
                    posts[post_symbol] = (0.0, 0.0, True)
                    back_events.setdefault(post_symbol, []).append("restart")
                    result.events.append(("unlock", j, beat))
                else:
                    # A miss of a word of 32 symbols or more that the hard metric confirms
                    # keeps its frame, else its neighbours are tested. Shorter words are
                    # never trusted.
                    confirmed = nuw >= TRUSTED_UW and hard_hit(q)
                    if nuw >= TRUSTED_UW and not confirmed:
                        shift_test = {"end": j, "hits": {-2: hard_hit(q - 2), -1: hard_hit(q - 1)}}
                    if stage in HOLD_STAGES:
                        if stage != WAIT:
                            result.events.append(("wait", j, beat))
                        stage = WAIT
                    elif refined and stage == PULL_IN and level_flag:
                        back_events.setdefault(post_symbol, []).append("hold")
                        stage = WAIT
                        result.events.append(("wait", j, beat))
                    else:
                        release = confirmed

            # the frame after a unique word that ends just before the apply symbol follows the new fields
            if pending is not None and pending["apply"] == j + 1:
                next_len = pending["cfg"].frame_len
                next_uw = pending["cfg"].uw_len
            else:
                next_len = cfg.frame_len
                next_uw = cfg.uw_len

            if fs_state == LOCK:
                expected = j + next_len
                if release:
                    release_start = j + 1
                    release_end = j + next_len - next_uw
            else:
                expected = None
                release_start = release_end = None

        if sigma2 is not None:
            noise_trace[q] = sigma2
        if fs_state == LOCK:
            stage_trace[q] = stage

        # demapper
        if release_start is not None and release_start <= j <= release_end:
            ys = yg * rot if rot_until is not None and j <= rot_until else yg
            llr = demap(ys, amplitude, sigma2, order, cfg.llr_shift)
            sof = j == release_start
            slip_flag = sof and slip_pending
            if slip_flag:
                slip_pending = False
            result.outputs.append((int(cycle), j, llr[0], llr[1], llr[2], cfg.mod_code, int(sof),
                                   int(slip_flag), beat, ys))

    used = min(count, nmax)
    result.trace.update({
        "y": y_on[:used],
        "front_time": front_time[:used],
        "front_theta": front_theta[:used],
        "front_beat": front_beat[:used],
        "front_freq": front_freq[:used],
        "front_offset": front_offset[:used],
        "state": state_trace[:used],
        "err_c": err_c[:used],
        "acquired": acquired_trace[:used],
        "held": held_trace[:used],
        "mode": mode_trace[:used],
        "stage": stage_trace[:used],
        "err_t": err_t[:used],
        "mid": mid_trace[:used],
        "carrier_int": carrier_trace[:used],
        "sigma2": noise_trace[:used],
    })
    return result

