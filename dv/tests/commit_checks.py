# Shadow writes refused while a commit is pending

from dv.model import registers

CTRL = 0x00
MODE = 0x04
THRESH = 0x28
STATUS = 0x40
COMMIT_PENDING = 0x8
IRQ_STATUS = 0x0008
REFUSED = 4

GAP = 8
SETTLE = 40
# The commit must wait this long for its unique word, so the checks fall inside the wait
PENDING_MIN = 400
AFTER_APPLY = 1000


def checks(run):
    number = 0
    commits = [c for c in run["program"].controls if c.channel == number and c.kind == "commit"]
    if len(commits) != 1:
        raise ValueError("the scenario must commit once on channel 0")
    commit = commits[0]
    applied = [a for s in run["sessions"][number] for a in s.commits_applied]
    if len(applied) != 1:
        raise ValueError(f"the model applies {len(applied)} commits, expected 1 held pending")
    session = run["sessions"][number][-1]
    apply_cycle = int(run["beats"][number][session.start + applied[0][2]])
    if apply_cycle - commit.access < PENDING_MIN:
        raise ValueError(f"the commit at cycle {commit.access} is applied at cycle {apply_cycle}, "
                         f"too soon to check the pending state")

    def ch_addr(offset):
        return registers.CHANNEL_BASE + registers.CHANNEL_STRIDE * number + offset

    mode = commit.words["MODE"]
    thresh = commit.words["THRESH"]
    cycle = commit.access + registers.APPLY_BUSY + SETTLE
    lines = []

    def add(text):
        nonlocal cycle
        lines.append(f"{cycle} {text}")
        cycle += GAP

    # Pending: the flag reads 1, and every shadow write and a second commit are refused
    add(f"R {ch_addr(STATUS):04x} {COMMIT_PENDING:08x} ok {COMMIT_PENDING:08x}")
    add(f"W {ch_addr(THRESH):04x} {thresh:08x} err")
    add(f"W {ch_addr(MODE):04x} {mode ^ 0x300:08x} err")
    add(f"W {ch_addr(CTRL):04x} 00000005 err")
    add(f"R {ch_addr(MODE):04x} {mode:08x} ok")
    add(f"R {ch_addr(THRESH):04x} {thresh:08x} ok")
    add(f"R {ch_addr(STATUS):04x} {COMMIT_PENDING:08x} ok {COMMIT_PENDING:08x}")
    add(f"R {IRQ_STATUS:04x} {REFUSED:08x} ok {REFUSED:08x}")
    add(f"W {IRQ_STATUS:04x} {REFUSED:08x} ok")
    if cycle > apply_cycle - 100:
        raise ValueError("the pending checks run past the unique word that applies the commit")

    # Applied: the flag is clear and shadow writes are taken again
    cycle = apply_cycle + AFTER_APPLY
    add(f"R {ch_addr(STATUS):04x} 00000000 ok {COMMIT_PENDING:08x}")
    add(f"W {ch_addr(THRESH):04x} {thresh:08x} ok")
    add(f"R {IRQ_STATUS:04x} 00000000 ok {REFUSED:08x}")
    add(f"R {ch_addr(MODE):04x} {mode:08x} ok")
    return lines
