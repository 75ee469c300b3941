# NOISE reads in phase tracking

from dv.model import noise_reads, registers
from dv.model.receiver import LOCK, MF_DELAY, PHASE_TRACK

STATUS = 0x40
STATE_MASK = 0x303
LOCK_TRACKING = 0x202

READ_EVERY = 2500
READS = 60
GAP = 8
# The RTL may lock up to two frames after the model, and tracks from the fourth word after its lock
SETTLE_WORDS = 6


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
            words.append((end, float(sigma2[end + MF_DELAY]) / noise_reads.NOISE_UNIT))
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
            reads.append((cycle, number, end, cfg.uw_len, noise))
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
    for cycle, number, end, uw_len, noise in sorted(reads):
        now = max(now, cycle)
        low, high = noise_reads.bounds(noise)
        status = registers.CHANNEL_BASE + registers.CHANNEL_STRIDE * number + STATUS
        lines.append(f"{now} R {status:04x} {LOCK_TRACKING:08x} ok {STATE_MASK:08x}")
        lines.append(noise_reads.read_line(run, now + GAP, number, 0, end, uw_len, noise))
        print(f"noise_checks: ch {number} cycle {now + GAP}: model sigma2 {noise:.2f} of the word "
              f"ending at symbol {end}, NOISE {low} to {high}", flush=True)
        now += 2 * GAP
    return lines
