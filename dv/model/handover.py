# Carrier handover of the frame sync

import cmath
import math

import numpy as np

# stages of a channel in LOCK
HOLD_1, HOLD_2, WAIT, PULL_IN, TRACK = range(5)
STAGE_NAMES = ("hold 1", "hold 2", "wait", "pull-in", "track")
HOLD_STAGES = (HOLD_1, HOLD_2, WAIT)

# largest FRAME_LEN of the refined handover by UW_LEN, for BPSK and QPSK and for 8PSK
REFINE_LIMITS = {
    16: (None, 200),
    20: (None, 272),
    24: (160, 360),
    28: (208, 456),
    32: (256, 560),
    36: (304, 664),
    40: (352, 776),
    44: (408, 904),
    48: (464, 1024),
    52: (520, 1160),
    56: (584, 1296),
    60: (648, 1432),
    64: (720, 1576),
}

# found words in Pull-in and Track that the signs of a wrong turn look back over
SLIP_WORDS = 3
ESTIMATE_WORDS = 2
# quarter-estimate bound of a wrong turn, in turns per frame
WRONG_TURN_SHARE = 0.75

# on-time outputs after a unique-word window whose level hold still sets the level flag
LEVEL_WATCH = 96
LEADING_BITS = 8


def refined(order, uw_len, frame_len):
    """Whether the VERIFY unique word starts the refined handover."""
    limit = REFINE_LIMITS[uw_len][1 if order == 8 else 0]
    return limit is not None and frame_len <= limit


def leading_bits(value, bits=LEADING_BITS):
    """Clear every bit of a positive integer below its given number of leading bits."""
    drop = max(int(value).bit_length() - bits, 0)
    return (int(value) >> drop) << drop


def quarter_estimate(quarters, uw_len):
    """Frequency error in cycles per symbol from the turn between unique-word quarters."""
    turn = np.sum(quarters[1:] * np.conj(quarters[:-1]))
    return cmath.phase(turn) / (2 * math.pi * uw_len / 4)


def refinement(first, df3, ph3, uw3, post_delay):
    """Frequency and phase step of the second refinement word. first holds df2, ph2
    and the distance D between the centres of the VERIFY or restart word and the
    first refinement word."""
    df2, ph2, distance = first
    coarse = (df2 + df3) / 3
    turns = math.floor(distance * coarse - ph2 + 0.5)
    frequency = (ph2 + turns) / leading_bits(distance)
    phase = ph3 + frequency * ((uw3 - 1) / 2 + post_delay)
    return phase, frequency, turns


def wrong_turn(history, slipped, estimate, frame_len):
    """Whether a word found in Track shows a wrong turn, from the slips and quarter
    estimates of the words found in Pull-in and Track since the last VERIFY or
    restart word: a slip after another within the last three words, or a third
    quarter estimate in a row beyond three quarters of a turn per frame with one sign."""
    if slipped and any(earlier for earlier, _estimate in history[-SLIP_WORDS:]):
        return True
    bound = WRONG_TURN_SHARE / leading_bits(frame_len)
    earlier = [value for _slipped, value in history[-ESTIMATE_WORDS:]]
    if abs(estimate) <= bound or len(earlier) < ESTIMATE_WORDS:
        return False
    return all(abs(value) > bound and (value > 0) == (estimate > 0) for value in earlier)
