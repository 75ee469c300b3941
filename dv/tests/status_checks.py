# Status registers of a running channel

import math

import numpy as np

from dv.model import noise_reads, registers
from dv.model.registers import FREQ_UNIT
from dv.model.gen import AGC_READ_TOLERANCE, APPLY_CYCLES, TRANSFER_CYCLES, agc_steps
from dv.model.receiver import AGC_BLOCK

STATUS = 0x40
FREQ = 0x44
NOISE = 0x48
AGC_GAIN = 0x4C

GAP = 8
RESTART_GUARD = 256
RESTART_BUSY = 0x10
AGC_EVERY = 3000
# AGC reads start this long after a session start and end this long before its end
AGC_FIRST = 2000
# Reads that must see every status register at 0, from the end of the restart's hold,
# spaced to leave the read at the end of the restart guard in place
ZERO_FROM = 24
ZERO_READS = 4
ZERO_EVERY = 96
FREQ_WINDOW = 32
# FREQ within 1.3 / UW_LEN cycles per symbol of the model
FREQ_UW = 1.3
MF_DELAY = 8
# The RTL may lock up to two frames after the model, so the LOCK reads skip as many words
SETTLE_WORDS = 3
STATE_MASK = 0x303
LOCK_TRACKING = 0x202
SEARCH_FREQUENCY = 0x000


class Lines:
    def __init__(self, busy=()):
        self.items = []
        self.busy = set(busy)

    def read(self, cycle, addr, expected, mask=None, exact=False):
        text = f"R {addr:04x} {expected} ok" + (f" {mask:08x}" if mask else "")
        self.items.append((cycle, text, lambda now: f"{now} {text}", exact))

    def read_noise(self, cycle, run, *word):
        """NOISE read of a unique word, judged by the checker at the cycle it is placed in."""
        self.items.append((cycle, "NOISE read", lambda now: noise_reads.read_line(run, now, *word), False))

    def lines(self):
        """Lines in cycle order, spread so that no two share a cycle."""
        out = []
        now = 0
        for cycle, text, make, exact in sorted(self.items, key=lambda item: item[0]):
            now = max(now, cycle)
            if exact and (now != cycle or cycle in self.busy):
                raise ValueError(f"the read {text} due at cycle {cycle} is pushed to a later cycle")
            out.append(make(now))
            now += GAP
        return out


def signed_range(low, high):
    return f"{low & 0xFFFFFFFF:08x}:{high & 0xFFFFFFFF:08x}"


def found_words(session, cfg):
    """Unique-word ends found in LOCK, as (symbol, the model's sigma2 in NOISE units)."""
    locks = [event[1] for event in session.events if event[0] == "lock"]
    misses = {event[1] for event in session.events if event[0] in ("miss", "unlock")}
    if not locks:
        return []
    sigma2 = session.trace["sigma2"]
    words = []
    end = locks[0]
    while end + MF_DELAY < len(sigma2):
        if end not in misses:
            words.append((end, float(sigma2[end + MF_DELAY]) / noise_reads.NOISE_UNIT))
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

    # Bus cycles that the program's own transfers take, which an exactly placed read must avoid
    program = run["program"]
    applies = {id(c.transfer) for c in program.controls}
    busy = set()
    for transfer in program.transfers:
        span = APPLY_CYCLES if id(transfer) in applies else TRANSFER_CYCLES
        busy.update(range(transfer.cycle, transfer.cycle + span))
    out = Lines(busy)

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

    # Compare NOISE and FREQ in mid-frame, in LOCK with phase tracking, with the model
    probes = 0
    freq_bound = FREQ_UW / cfg.uw_len
    for index, session in enumerate(sessions):
        front_beat = session.trace["front_beat"]
        integrator = session.trace["carrier_int"]
        ending = restart if index == 0 else run["scen"].cycles
        for end, noise in found_words(session, cfg)[SETTLE_WORDS:]:
            front = end + MF_DELAY + cfg.frame_len // 2
            if front + 1 >= len(front_beat):
                break
            cycle = cycle_of(session, int(front_beat[front]))
            if cycle > ending - 1000:
                break
            # Take the symbols emitted up to the FREQ read, which may follow one other read
            latest = cycle + 3 * GAP + 1
            last = front
            while last + 1 < len(front_beat) and cycle_of(session, int(front_beat[last + 1])) <= latest:
                last += 1
            near = integrator[last + 1 - FREQ_WINDOW:last + 1]
            low = math.floor((float(near.min()) - freq_bound) / FREQ_UNIT)
            high = math.floor((float(near.max()) + freq_bound) / FREQ_UNIT)
            out.read(cycle, ch_addr(STATUS), f"{LOCK_TRACKING:08x}", mask=STATE_MASK)
            out.read_noise(cycle, run, number, index, end, cfg.uw_len, noise)
            out.read(cycle, ch_addr(FREQ), signed_range(low, high))
            print(f"status_checks: session {index} cycle {cycle}: model NOISE {noise:.1f} from the "
                  f"word ending at symbol {end}, model FREQ {float(near.mean()) / FREQ_UNIT:.0f}",
                  flush=True)
            probes += 1

    # Read RESTART_BUSY on both sides of the end of the restart guard
    enables = [c for c in run["program"].controls if c.channel == number and c.kind == "enable"]
    if len(enables) != 1:
        raise ValueError("the scenario must enable channel 0 once")
    enable = enables[0].access
    busy_mask = STATE_MASK | 0x8 | RESTART_BUSY
    for access in (enable + 18, enable + RESTART_GUARD - 1, enable + RESTART_GUARD + 40):
        busy = RESTART_BUSY if access - enable < RESTART_GUARD else 0
        out.read(access - 1, ch_addr(STATUS), f"{busy:08x}", mask=busy_mask, exact=True)
    out.read(restart + RESTART_GUARD - 1, ch_addr(STATUS), "00000000", mask=busy_mask, exact=True)

    # Read every status register as 0 from the restart to the new session's first update
    for step in range(ZERO_READS):
        cycle = restart + ZERO_FROM + step * ZERO_EVERY
        busy = RESTART_BUSY if cycle + 1 - restart < RESTART_GUARD else 0
        out.read(cycle, ch_addr(STATUS), f"{SEARCH_FREQUENCY | busy:08x}", mask=busy_mask)
        out.read(cycle, ch_addr(FREQ), "00000000")
        out.read(cycle, ch_addr(NOISE), "00000000")
        out.read(cycle, ch_addr(AGC_GAIN), "00000000")
    if restart + ZERO_FROM + ZERO_READS * ZERO_EVERY >= cycle_of(sessions[1], AGC_BLOCK):
        raise ValueError("the zero reads run into the new session's first AGC update")

    print(f"status_checks: {agc_reads} AGC_GAIN reads, {probes} NOISE and FREQ reads, "
          f"{ZERO_READS} zero reads after the restart at cycle {restart}, RESTART_BUSY read "
          f"255 cycles after the enable and 256 after the restart", flush=True)
    return out.lines()
