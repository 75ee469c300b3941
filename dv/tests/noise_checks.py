# NOISE reads in phase tracking

import math

from dv.model import registers
from dv.model.receiver import A_REF, LOCK, MF_DELAY, PHASE_TRACK

STATUS = 0x40
NOISE = 0x48
NOISE_UNIT = A_REF ** 2 / 4096
NOISE_MAX = 0xFFFF
NOISE_LOG2 = 6 / 64
NOISE_UNITS = 2
STATE_MASK = 0x303
LOCK_TRACKING = 0x202

READ_EVERY = 2500
READS = 60
GAP = 8
# The RTL may lock up to two frames after the model, and tracks from the fourth word after its lock
SETTLE_WORDS = 6


def noise_bounds(noise):
    """Lowest and highest NOISE that the comparison with the model allows."""
    low = math.ceil(noise * 2.0 ** -NOISE_LOG2 - NOISE_UNITS)
    high = math.floor(noise * 2.0 ** NOISE_LOG2 + NOISE_UNITS)
    return max(low, 0), min(high, NOISE_MAX)


def tracking_words(session, cfg):
    """Found unique-word ends whose whole next frame the model spends in LOCK with phase
    tracking, each with the model's sigma2 in NOISE units, from SETTLE_WORDS after the lock."""
    locks = [event[1] for event in session.events if event[0] == "lock"]
    if len(locks) != 1 or any(event[0] in ("unlock", "verify_miss") for event in session.events
                              if event[1] > locks[0]):
        raise ValueError("the model must lock once and keep the lock")
    misses = {event[1] for event in session.events if event[0] in ("miss", "false_jump", "wait")}
    state, mode, sigma2 = session.trace["state"], session.trace["mode"], session.trace["sigma2"]
    words = []
    end = locks[0] + SETTLE_WORDS * cfg.frame_len
    while end + MF_DELAY + cfg.frame_len < len(sigma2):
        span = slice(end + MF_DELAY, end + MF_DELAY + cfg.frame_len)
        if end not in misses and (state[span] == LOCK).all() and (mode[span] == PHASE_TRACK).all():
            words.append((end, float(sigma2[end + MF_DELAY]) / NOISE_UNIT))
        end += cfg.frame_len
    return words


def checks(run):
    program = run["program"]
    stages = registers.BUILDS[run["build"]]["stages"]
    reads = []
    for number in sorted(run["scen"].channels):
        sessions = run["sessions"][number]
        enables = [c for c in program.controls if c.channel == number]
        if len(sessions) != 1 or len(enables) != 1:
            raise ValueError(f"ch {number} must run one session from one enable")
        session = sessions[0]
        beats = run["beats"][number]
        cfg = registers.decode_words(enables[0].words, program.coef_sets, stages)
        front_beat = session.trace["front_beat"]

        def cycle_of(symbol):
            return int(beats[session.start + int(front_beat[symbol])])

        # Read in mid-frame, when the front emits the symbol half a frame after the word end
        words = tracking_words(session, cfg)
        points = [(cycle_of(end + MF_DELAY + cfg.frame_len // 2), end, noise) for end, noise in words]
        if not points:
            raise ValueError(f"ch {number}: the model never tracks")
        due = points[0][0] + number * READ_EVERY // len(run["scen"].channels)
        taken = 0
        for cycle, end, noise in points:
            if cycle < due:
                continue
            reads.append((cycle, number, end, noise))
            while due <= cycle:
                due += READ_EVERY
            taken += 1
        if taken < READS:
            raise ValueError(f"ch {number}: only {taken} reads in tracking, {READS} needed")
        print(f"noise_checks: ch {number} UW_LEN {cfg.uw_len}: {taken} reads from cycle "
              f"{reads[-taken][0]} to {reads[-1][0]}", flush=True)

    # Read STATUS and NOISE of each point, in cycle order and spread on the bus
    lines = []
    now = 0
    for cycle, number, end, noise in sorted(reads):
        now = max(now, cycle)
        low, high = noise_bounds(noise)
        status = registers.CHANNEL_BASE + registers.CHANNEL_STRIDE * number + STATUS
        lines.append(f"{now} R {status:04x} {LOCK_TRACKING:08x} ok {STATE_MASK:08x}")
        lines.append(f"{now + GAP} R {status + NOISE - STATUS:04x} {low:08x}:{high:08x} ok")
        print(f"noise_checks: ch {number} cycle {now + GAP}: model sigma2 {noise:.2f} of the word "
              f"ending at symbol {end}, NOISE {low} to {high}", flush=True)
        now += 2 * GAP
    return lines
