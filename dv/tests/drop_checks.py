# Output FIFO overflow events around the stall of stall8

from dv.model import registers
from dv.tests import counters

IRQ_STATUS = 0x0008
IRQ_ENABLE = 0x000C
IRQ_CHANNELS0 = 0x001C
CH_IRQ_ENABLE = 0x6C
CHANNEL = 1
DROP = 8

# The stall of the stall_restart test, and its channels. The fast ones overflow,
# the slow ones emit fewer than 16 symbols during the stall, and the two that
# restart may or may not overflow before their restart.
STALL = (240000, 241500)
OVERFLOW = (0, 2, 3, 5)
SLOW = (6, 7)
GAP = 8
MARGIN = 2000
DRAIN = 4000


def checks(run):
    restarted = {c.channel for c in run["program"].controls if c.kind == "restart"}
    watched = OVERFLOW + SLOW
    if restarted & set(watched):
        raise ValueError("a watched channel restarts")
    lines = []
    cycle = STALL[0] - MARGIN

    def add(text):
        nonlocal cycle
        lines.append(f"{cycle} {text}")
        cycle += GAP

    def addr(channel, offset):
        return registers.CHANNEL_BASE + registers.CHANNEL_STRIDE * channel + offset

    # No drop before the stall, with DROP enabled on the watched channels only
    for channel in watched:
        add(f"W {addr(channel, CH_IRQ_ENABLE):04x} {DROP:08x} ok")
        add(f"R {addr(channel, counters.CH_IRQ_STATUS):04x} 00000000 ok {DROP:08x}")
    add(f"W {IRQ_ENABLE:04x} {CHANNEL:08x} ok")
    add("IRQ 0")

    # DROP on every channel that overflowed, and irq through CHANNEL
    cycle = STALL[1] + DRAIN
    mask = sum(1 << channel for channel in OVERFLOW)
    add(f"R {IRQ_CHANNELS0:04x} {mask:08x} ok")
    add(f"R {IRQ_STATUS:04x} {CHANNEL:08x} ok {CHANNEL:08x}")
    add("IRQ 1")
    for channel in watched:
        expected = DROP if channel in OVERFLOW else 0
        add(f"R {addr(channel, counters.CH_IRQ_STATUS):04x} {expected:08x} ok {DROP:08x}")
    for channel in SLOW:
        add(f"R {addr(channel, counters.DROP_FRAMES):04x} 00000000 ok")
        add(f"R {addr(channel, counters.DROP_SYMBOLS):04x} 00000000 ok")
    for channel in OVERFLOW:
        add(f"W {addr(channel, counters.CH_IRQ_STATUS):04x} {DROP:08x} ok")
    add("IRQ 0")
    add(f"R {IRQ_CHANNELS0:04x} 00000000 ok")

    # Counters at the end
    cycle = max(run["last_line"], run["scen"].cycles) + counters.READ_DELAY
    for channel in watched:
        counts = counters.model_counts(run["sessions"][channel])
        add(f"R {addr(channel, counters.SLIPS):04x} {counts['slips']:08x} ok")
        add(f"R {addr(channel, counters.UW_MISSES):04x} {counts['misses']:08x} ok")
        add(f"R {addr(channel, counters.LOSSES):04x} {counts['losses']:08x} ok")
        add(f"R {addr(channel, counters.SYMBOLS_OUT):04x} beats:{channel} ok")
    return lines
