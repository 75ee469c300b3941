# Channel counter reads against the reference model

from dv.model import registers

# Channel register offsets
DROP_FRAMES = 0x50
DROP_SYMBOLS = 0x54
SLIPS = 0x58
UW_MISSES = 0x5C
LOSSES = 0x60
SYMBOLS_OUT = 0x64
CH_IRQ_STATUS = 0x68

EVENT_LOCK = 1
EVENT_LOSS = 2
EVENT_SLIP = 4

# Reads start once the output has drained, so no beat or event races them
READ_DELAY = 4000
READ_GAP = 4


def addr(channel, offset):
    return registers.CHANNEL_BASE + registers.CHANNEL_STRIDE * channel + offset


def model_counts(sessions):
    totals = {"locks": 0, "slips": 0, "misses": 0, "losses": 0}
    for session in sessions:
        for event in session.events:
            key = {"lock": "locks", "slip": "slips", "miss": "misses", "unlock": "losses"}.get(event[0])
            if key:
                totals[key] += 1
    return totals


def counter_lines(run, cycle, status=True):
    """Every channel's counters, from the model's events. The output never backs
    up in these runs, so nothing is dropped. A restart flushes an unknown number
    of waiting symbols, so DROP_SYMBOLS is left unchecked on a restarted channel."""
    lines = []
    for number in sorted(run["sessions"]):
        sessions = run["sessions"][number]
        counts = model_counts(sessions)
        restarted = any(s.ended_by in ("restart", "commit") for s in sessions)
        expected = [
            (SLIPS, f"{counts['slips']:08x}"),
            (UW_MISSES, f"{counts['misses']:08x}"),
            (LOSSES, f"{counts['losses']:08x}"),
            (DROP_FRAMES, "00000000"),
            (DROP_SYMBOLS, "-" if restarted else "00000000"),
            (SYMBOLS_OUT, f"beats:{number}"),
        ]
        if status:
            events = ((EVENT_LOCK if counts["locks"] else 0) | (EVENT_LOSS if counts["losses"] else 0)
                      | (EVENT_SLIP if counts["slips"] else 0))
            expected.append((CH_IRQ_STATUS, f"{events:08x} ok 0000000f"))
        for offset, value in expected:
            text = value if " ok" in value else value + " ok"
            lines.append(f"{cycle} R {addr(number, offset):04x} {text}")
            cycle += READ_GAP
    lines.append(f"{cycle} R {registers.ADDR_OUT_SYMBOLS:04x} beats ok")
    return lines


def checks(run):
    cycle = max(run["last_line"], run["scen"].cycles) + READ_DELAY
    return counter_lines(run, cycle)
