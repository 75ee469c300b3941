# Status registers of a running channel

import numpy as np

from dv.model import registers
from dv.model.gen import AGC_READ_TOLERANCE, agc_steps
from dv.model.receiver import A_REF, AGC_BLOCK

STATUS = 0x40
FREQ = 0x44
NOISE = 0x48
AGC_GAIN = 0x4C

GAP = 8
AGC_EVERY = 3000
# AGC reads start this long after a session start and end this long before its end
AGC_FIRST = 2000
# Reads that must see every status register at 0, from the end of the restart's hold
ZERO_FROM = 24
ZERO_READS = 4
ZERO_EVERY = 100
# Symbol of the on-time output at the front, after the unique word end, where the
# NOISE and FREQ reads are placed, and the cycles that a symbol takes to reach the back
MID_FRAME = 256
BACK_LAG = 100
FREQ_AVERAGE = 32
FREQ_UNIT = 2.0 ** -24
MF_DELAY = 8
# The RTL may lock up to two frames after the model, so the LOCK reads skip as many words
SETTLE_WORDS = 3
LOOP_DELAY = 16
STATE_MASK = 0x303
LOCK_TRACKING = 0x202
SEARCH_FREQUENCY = 0x000


class Lines:
    def __init__(self):
        self.items = []

    def read(self, cycle, addr, expected, mask=None):
        self.items.append((cycle, f"R {addr:04x} {expected} ok" + (f" {mask:08x}" if mask else "")))

    def lines(self):
        """Lines in cycle order, spread so that no two share a cycle."""
        out = []
        now = 0
        for cycle, text in sorted(self.items, key=lambda item: item[0]):
            now = max(now, cycle)
            out.append(f"{now} {text}")
            now += GAP
        return out


def signed_range(low, high):
    return f"{low & 0xFFFFFFFF:08x}:{high & 0xFFFFFFFF:08x}"


def found_words(session, cfg):
    """Unique-word ends found in LOCK, as (symbol, NOISE of the model)."""
    locks = [event[1] for event in session.events if event[0] == "lock"]
    misses = {event[1] for event in session.events if event[0] in ("miss", "unlock")}
    if not locks:
        return []
    y = session.trace["y"]
    uw = cfg.uw_symbols()
    nuw = cfg.uw_len
    words = []
    end = locks[0]
    while end + MF_DELAY < len(y):
        if end not in misses:
            window = y[end + MF_DELAY - nuw + 1:end + MF_DELAY + 1]
            total = np.sum(window * uw)
            energy = float(np.sum(np.abs(window) ** 2))
            amplitude = abs(total) / nuw
            sigma2 = max(energy / nuw - amplitude ** 2, amplitude ** 2 / 1024)
            words.append((end, sigma2 / (A_REF ** 2 / 4096)))
        end += cfg.frame_len
    return words


def checks(run):
    number = 0
    if list(run["scen"].channels) != [number]:
        raise ValueError("the scenario must have channel 0 only")
    beats = run["beats"][number]
    sessions = run["sessions"][number]
    restarts = [c for c in run["program"].controls if c.channel == number and c.kind == "restart"]
    if len(sessions) != 2 or len(restarts) != 1 or any(s.lock_symbol is None for s in sessions):
        raise ValueError("the scenario must give two sessions split by one restart, each locked")
    if any(event[0] == "unlock" for s in sessions for event in s.events):
        raise ValueError("the model loses lock, so the reads in LOCK are not placed")
    restart = restarts[0].access
    cfg = registers.decode_words(restarts[0].words, run["program"].coef_sets,
                                 registers.BUILDS[run["build"]]["stages"])
    out = Lines()

    def ch_addr(offset):
        return registers.CHANNEL_BASE + registers.CHANNEL_STRIDE * number + offset

    def cycle_of(session, beat):
        return int(beats[session.start + beat])

    # Read AGC_GAIN through both sessions against the model's gain
    agc_reads = 0
    for index, session in enumerate(sessions):
        first = cycle_of(session, 0) + AGC_FIRST
        last = (restart if index == 0 else run["scen"].cycles) - AGC_FIRST
        for cycle in range(first, last, AGC_EVERY):
            steps = agc_steps(session, beats, cycle)
            out.read(cycle, ch_addr(AGC_GAIN), signed_range(min(steps) - AGC_READ_TOLERANCE,
                                                            max(steps) + AGC_READ_TOLERANCE))
            agc_reads += 1

    # Log NOISE and FREQ in mid-frame, in LOCK with phase tracking, beside the model
    probes = 0
    for index, session in enumerate(sessions):
        front_beat = session.trace["front_beat"]
        freq = session.trace["front_freq"] - session.trace["front_offset"]
        ending = restart if index == 0 else run["scen"].cycles
        for end, noise in found_words(session, cfg)[SETTLE_WORDS:]:
            front = end + MF_DELAY + MID_FRAME
            if front + LOOP_DELAY + FREQ_AVERAGE >= len(front_beat):
                break
            cycle = cycle_of(session, int(front_beat[front]))
            if cycle > ending - 1000:
                break
            symbol = front - MF_DELAY - BACK_LAG // 8
            near = freq[symbol + LOOP_DELAY - FREQ_AVERAGE:symbol + LOOP_DELAY + FREQ_AVERAGE]
            out.read(cycle, ch_addr(STATUS), f"{LOCK_TRACKING:08x}", mask=STATE_MASK)
            out.read(cycle, ch_addr(NOISE), "-")
            out.read(cycle, ch_addr(FREQ), "-")
            print(f"status_checks: session {index} cycle {cycle}: model NOISE {noise:.1f} from the "
                  f"word ending at symbol {end}, model FREQ about {np.mean(near) / FREQ_UNIT:.0f}",
                  flush=True)
            probes += 1

    # Read every status register as 0 from the restart to the new session's first update
    for step in range(ZERO_READS):
        cycle = restart + ZERO_FROM + step * ZERO_EVERY
        out.read(cycle, ch_addr(STATUS), f"{SEARCH_FREQUENCY:08x}", mask=STATE_MASK | 0x8)
        out.read(cycle, ch_addr(FREQ), "00000000")
        out.read(cycle, ch_addr(NOISE), "00000000")
        out.read(cycle, ch_addr(AGC_GAIN), "00000000")
    if restart + ZERO_FROM + ZERO_READS * ZERO_EVERY >= cycle_of(sessions[1], AGC_BLOCK):
        raise ValueError("the zero reads run into the new session's first AGC update")

    print(f"status_checks: {agc_reads} AGC_GAIN reads, {probes} NOISE and FREQ probes, "
          f"{ZERO_READS} zero reads after the restart at cycle {restart}", flush=True)
    return out.lines()
