# APB transfers held through a reset

import numpy as np

from dv.model import registers
from dv.model.receiver import FRAME_SYNC_DELAY, FREQUENCY, HOLD, LOCK, MF_DELAY, PHASE_ACQ, PHASE_TRACK

# What meets each reset of the run, in order. A held write sets up in cycle r - k and
# stays in its access phase from r - k + 1 through the reset, so the reset starts in
# its k-th access cycle.
PLAN = (
    ("commit", 0x302),
    ("commit", 0x202),
    ("enable", None),
    ("reset_setup", None),
    ("fresh", None),
)
ACCESS_CYCLE = {"small": (1, 14, 6), "large": (14, 1, 9)}

CARRIER_FIELD = {FREQUENCY: 0, PHASE_ACQ: 1, PHASE_TRACK: 2, HOLD: 3}
STATUS_READ_LEAD = 40
CTRL_READ_LEAD = 30
# The model's state must hold from this long before the STATUS read to the held write
STEADY = 300
BUS_MARGIN = 48


def frame_sync_state(session, beats, stages, cycle):
    """The model's frame sync state and carrier mode for the last symbol that reached
    the frame sync by a cycle, from the on-time output that carried it."""
    front_beat = session.trace["front_beat"]
    at_front = beats[session.start + front_beat]
    reached = at_front + FRAME_SYNC_DELAY[stages] <= cycle
    symbols = np.flatnonzero(reached[MF_DELAY:])
    if not len(symbols):
        return None
    q = int(symbols[-1]) + MF_DELAY
    return int(session.trace["state"][q]), int(session.trace["mode"][q])


def status_word(state, mode):
    return state | (CARRIER_FIELD[mode] << 8)


def checks(run):
    resets = run["resets"]
    if len(resets) != len(PLAN):
        raise ValueError(f"{len(PLAN)} resets needed, {len(resets)} given")
    numbers = list(run["scen"].channels)
    if len(numbers) != 1:
        raise ValueError("the scenario must have one channel")
    number = numbers[0]
    program = run["program"]
    beats = run["beats"][number]
    sessions = run["sessions"][number]
    stages = registers.BUILDS[run["build"]]["stages"]
    offsets = iter(ACCESS_CYCLE[run["build"]])
    ctrl = registers.channel_addr(number, "CTRL")
    status = registers.channel_addr(number, "STATUS")
    length = registers.RESET_LENGTH
    applies = {id(c.transfer) for c in program.controls if c.transfer is not None}

    def transfers_within(first, end):
        found = []
        for transfer in program.transfers:
            busy = registers.APPLY_BUSY if id(transfer) in applies else registers.TRANSFER_GAP
            if transfer.cycle < end and transfer.cycle + busy > first:
                found.append(transfer)
        return found

    def session_at(cycle):
        for session in sessions:
            stop = session.stop if session.stop < len(beats) else len(beats) - 1
            if beats[session.start] <= cycle <= beats[stop]:
                return session
        return None

    lines = []
    for reset, (kind, expected_status) in zip(resets, PLAN):
        first = reset + length
        if kind in ("commit", "enable"):
            access_cycle = next(offsets)
            setup = reset - access_cycle
            read = setup - STATUS_READ_LEAD
            if transfers_within(read - BUS_MARGIN, first):
                raise ValueError(f"program transfers meet the held write before the reset at cycle {reset}")
            controls = [c for c in program.controls if c.channel == number and c.access < setup]
            enabled = bool(controls) and controls[-1].kind in ("enable", "restart", "commit")
            if kind == "commit":
                # A held commit needs the channel enabled and in VERIFY or LOCK
                session = session_at(read)
                if not enabled or session is None:
                    raise ValueError(f"ch {number} is not running before the reset at cycle {reset}")
                states = {frame_sync_state(session, beats, stages, cycle)
                          for cycle in range(read - STEADY, setup + 1, 8)}
                if len(states) != 1 or None in states:
                    raise ValueError(f"the model's state changes around the held commit before cycle {reset}")
                state, mode = states.pop()
                if state != LOCK or status_word(state, mode) != expected_status:
                    raise ValueError(f"the model reads STATUS {status_word(state, mode):#x} before the "
                                     f"reset at cycle {reset}, {expected_status:#x} planned")
                data = registers.CTRL_ENABLE | registers.CTRL_COMMIT
            else:
                if enabled:
                    raise ValueError(f"ch {number} must be disabled before the reset at cycle {reset}")
                expected_status = None
                data = registers.CTRL_ENABLE
            if expected_status is not None:
                lines.append(f"{read} R {status:04x} {expected_status:08x} ok")
            lines.append(f"{setup - CTRL_READ_LEAD} R {ctrl:04x} {int(enabled):08x} ok")
            lines.append(f"{setup} W {ctrl:04x} {data:08x} err span")
            lines.append(f"{first} R {status:04x} 00000000 ok")
            print(f"reset_hold_checks: CTRL {data:#x} set up in cycle {setup}, reset from its access "
                  f"cycle {access_cycle} (cycle {reset}), PSLVERR expected in cycle {first}", flush=True)
        elif kind == "reset_setup":
            # The setup phase lies in the last reset cycle, so the read is refused
            if transfers_within(reset - BUS_MARGIN, first):
                raise ValueError(f"program transfers meet the reset at cycle {reset}")
            lines.append(f"{first - 1} R {ctrl:04x} 00000000 err reset_setup")
            lines.append(f"{first} R {status:04x} 00000000 ok")
            print(f"reset_hold_checks: CTRL read set up in cycle {first - 1}, the last of the reset "
                  f"from cycle {reset}", flush=True)
        else:
            # The program's first read after the reset sets up in the first cycle after it
            if not any(t.cycle == first for t in program.transfers) or transfers_within(reset - BUS_MARGIN, first):
                raise ValueError(f"no program read sets up alone in cycle {first}")
            lines.append(f"{first} R {status:04x} 00000000 ok")
            print(f"reset_hold_checks: read set up in cycle {first}, the first after the reset from "
                  f"cycle {reset}", flush=True)
    return lines
