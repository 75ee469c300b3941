# Restarts refused after a crowd of sessions at switch beats

from dv.model import registers

CTRL = 0x00
STATUS = 0x40
RESTART_BUSY = 0x10

# The checks start this many cycles after the first crowded switch beat, inside the 256-cycle rule
RESTART_AFTER = 100
GUARD = 256
GAP = 8
# Sessions and restarts that the table holds before it is full
TABLE = 16


def addr(channel, offset):
    return registers.CHANNEL_BASE + registers.CHANNEL_STRIDE * channel + offset


def apply_cycles(run):
    """Cycle of every apply by restart and every session at a switch beat, with its channel."""
    found = []
    for number, sessions in run["sessions"].items():
        beats = run["beats"][number]
        for index, session in enumerate(sessions):
            if session.start >= len(beats):
                continue
            previous = sessions[index - 1] if index else None
            if previous is not None and previous.restart_beat is not None:
                found.append((int(beats[session.start]), number, "session"))
            else:
                found.append((session.access, number, "restart"))
    return sorted(found)


def checks(run):
    applies = apply_cycles(run)
    sessions = [item for item in applies if item[2] == "session"]
    if not sessions:
        raise ValueError("the scenario has no session at a switch beat")

    # Find the sessions that come after a full table, within 256 cycles of the oldest entry
    crowded = []
    for position, (cycle, number, kind) in enumerate(applies):
        recent = [item for item in applies[:position] if cycle - item[0] < GUARD]
        if kind == "session" and len(recent) >= TABLE:
            crowded.append((cycle, number))
    if not crowded:
        raise ValueError("no session at a switch beat follows 16 restarts or sessions within 256 cycles")

    # Restart each of them within 256 cycles of its switch beat, which the rule refuses
    lines = []
    now = crowded[0][0] + RESTART_AFTER
    for cycle, number in crowded:
        if now - 1 - cycle >= GUARD - 2 * GAP:
            raise ValueError(f"the restart of ch {number} comes too late after its switch beat")
        lines.append(f"{now} R {addr(number, STATUS):04x} {RESTART_BUSY:08x} ok {RESTART_BUSY:08x}")
        now += GAP
        lines.append(f"{now} W {addr(number, CTRL):04x} "
                     f"{registers.CTRL_ENABLE | registers.CTRL_RESTART:08x} err")
        now += GAP

    # The rule lets restarts through again 256 cycles after the last session
    now = max(now, crowded[-1][0] + GUARD + GAP)
    for _, number in crowded:
        lines.append(f"{now} R {addr(number, STATUS):04x} 00000000 ok {RESTART_BUSY:08x}")
        now += GAP
    return lines
