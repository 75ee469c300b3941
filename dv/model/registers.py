# Register map and APB program

import math
from dataclasses import dataclass

import numpy as np

from . import loops
from .scenario import timing_blt

ID_VALUE = 0x49504B31

ADDR_ID = 0x0000
ADDR_BUILD = 0x0004
ADDR_IRQ_STATUS = 0x0008
ADDR_IRQ_ENABLE = 0x000C
ADDR_IN_ACCEPTED = 0x0010
ADDR_IN_DISCARDED = 0x0014
ADDR_OUT_SYMBOLS = 0x0018
COEF_BASE = 0x1000
CHANNEL_BASE = 0x2000
CHANNEL_STRIDE = 0x80

CTRL = 0x00
MODE = 0x04
SPS = 0x08
FRAME = 0x0C
UW0 = 0x10
UW1 = 0x14
TLOOP = 0x18
CLOOP = 0x1C
ACQ = 0x20
AGC = 0x24
THRESH = 0x28
STATUS = 0x40
FREQ = 0x44
NOISE = 0x48
AGC_GAIN = 0x4C
DROP_FRAMES = 0x50
DROP_SYMBOLS = 0x54

SHADOW_ORDER = ("MODE", "SPS", "FRAME", "UW0", "UW1", "TLOOP", "CLOOP", "ACQ", "AGC", "THRESH")
OFFSETS = {"CTRL": CTRL, "MODE": MODE, "SPS": SPS, "FRAME": FRAME, "UW0": UW0, "UW1": UW1,
           "TLOOP": TLOOP, "CLOOP": CLOOP, "ACQ": ACQ, "AGC": AGC, "THRESH": THRESH,
           "STATUS": STATUS, "FREQ": FREQ, "NOISE": NOISE, "AGC_GAIN": AGC_GAIN,
           "DROP_FRAMES": DROP_FRAMES, "DROP_SYMBOLS": DROP_SYMBOLS}

CTRL_ENABLE = 1
CTRL_RESTART = 2
CTRL_COMMIT = 4
STATUS_COMMIT_PENDING = 1 << 3
PENDING_READ_MARGIN = 256

# counter read at the end of the slip tests
SLIPS = 0x58
OFFSETS["SLIPS"] = SLIPS

UW_DEFAULT = (0x7A687E0E << 32) | 0xD4F208B8
MODE_DEFAULT = 0x00003301
RESET_LENGTH = 16
ACQ_DEFAULT = 0x00210A51
FREQ_UNIT = 2.0 ** -24
AGC_DEFAULT = 0x00000270
THRESH_DEFAULT = 0x000040A0
FLL_LOOP_GAIN = 2.0 ** -7
BOOST_LIMIT_BLT = 0.01

BUILDS = {
    "large": {"num_ch": 64, "max_sps": 32, "stages": 3},
    "small": {"num_ch": 8, "max_sps": 16, "stages": 2},
}

# nominal APB spacing; an apply write keeps the bus for 18 cycles
TRANSFER_GAP = 4
APPLY_GAP = 32
APPLY_BUSY = 24
RESTART_GUARD = 256


def build_word(build):
    info = BUILDS[build]
    return info["num_ch"] | (info["max_sps"] << 8) | (info["stages"] << 16)


def channel_addr(channel, name):
    return CHANNEL_BASE + CHANNEL_STRIDE * channel + OFFSETS[name]


def coef_addr(rrc_set, tap):
    return COEF_BASE + 0x80 * rrc_set + 4 * tap


# gain fields
def encode_gain(value):
    if value <= 0:
        return 0
    exponent = math.floor(-math.log2(value)) - 1
    exponent = min(max(exponent, 0), 31)
    mantissa = int(round(value * 2.0 ** (exponent + 8)))
    if mantissa > 255:
        exponent -= 1
        mantissa = int(round(value * 2.0 ** (exponent + 8)))
    if exponent < 0 or mantissa > 255:
        raise ValueError(f"gain {value} too large for the gain field")
    return (exponent << 8) | mantissa


def decode_gain(field):
    return (field & 0xFF) * 2.0 ** -(((field >> 8) & 0x1F) + 8)


# matched filter sets
def rrc_pulse(t, rolloff):
    t = np.asarray(t, dtype=float)
    beta = np.broadcast_to(np.asarray(rolloff, dtype=float), t.shape)
    out = np.empty_like(t)
    at_zero = np.abs(t) < 1e-9
    singular = np.abs(np.abs(4 * beta * t) - 1) < 1e-7
    normal = ~(at_zero | singular)
    tn, bn = t[normal], beta[normal]
    out[normal] = (np.sin(np.pi * tn * (1 - bn)) + 4 * bn * tn * np.cos(np.pi * tn * (1 + bn))) / (
        np.pi * tn * (1 - (4 * bn * tn) ** 2))
    bz = beta[at_zero]
    out[at_zero] = 1 - bz + 4 * bz / np.pi
    bs = beta[singular]
    out[singular] = bs / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * bs))
                                       + (1 - 2 / np.pi) * np.cos(np.pi / (4 * bs)))
    return out


def rrc_taps(rolloff):
    """h[0] to h[16] in Q1.15, unit energy at two samples per symbol."""
    t = (np.arange(33) - 16) / 2.0
    h = rrc_pulse(t, rolloff)
    h = h / np.sqrt(np.sum(h ** 2))
    return [int(v) for v in np.round(h[:17] * 32768)]


def full_taps(half):
    half = list(half)
    return np.array(half + half[15::-1], dtype=float) / 32768.0


# channel words
def sps_word(sps):
    return int(round(sps * 2 ** 26)) & 0xFFFFFFFF


def boost(blt, most):
    """Largest boost that keeps the acquisition bandwidth at or below 0.01."""
    value = 0
    while value < most and blt * 2 ** (value + 1) <= BOOST_LIMIT_BLT + 1e-12:
        value += 1
    return value


def loop_words(blt_t, blt_c, mod, rolloff=0.20):
    mod_order = {0: 2, 1: 4, 2: 8, 3: 4}[mod]
    kp_t, ki_t = loops.loop_gains(blt_t, loops.gardner_slope(rolloff))
    kp_c, ki_c = loops.loop_gains(blt_c, loops.CARRIER_SLOPE)
    fll = FLL_LOOP_GAIN / loops.FLL_SLOPE[mod_order]
    tloop = encode_gain(kp_t) | (encode_gain(ki_t) << 16)
    cloop = encode_gain(kp_c) | (encode_gain(ki_c) << 16)
    acq = encode_gain(fll) | (boost(blt_t, 1) << 16) | (boost(blt_c, 2) << 20)
    return tloop, cloop, acq


def channel_words(ch, rrc_set):
    tloop, cloop, acq = loop_words(timing_blt(ch), ch.blt_c, ch.mod, ch.rolloff)
    if ch.acq == "reset":
        acq = ACQ_DEFAULT
    elif ch.acq is not None:
        acq = ch.acq
    return {
        "MODE": ch.mod | (rrc_set << 4) | (ch.llr_shift << 8) | (ch.miss << 12),
        "SPS": sps_word(ch.sps),
        "FRAME": ch.frame | (ch.uw << 16),
        "UW0": UW_DEFAULT & 0xFFFFFFFF,
        "UW1": UW_DEFAULT >> 32,
        "TLOOP": tloop,
        "CLOOP": cloop,
        "ACQ": acq,
        "AGC": AGC_DEFAULT,
        "THRESH": THRESH_DEFAULT,
    }


@dataclass
class ChannelConfig:
    mod: int
    rrc_set: int
    llr_shift: int
    miss_limit: int
    sps: float
    frame_len: int
    uw_len: int
    uw_pattern: int
    kp_t: float
    ki_t: float
    kp_c: float
    ki_c: float
    fll_gain: float
    t_boost: int
    c_boost: int
    agc_target: int
    agc_shift: int
    search_th: int
    verify_th: int
    taps: np.ndarray
    stages: int = 3

    @property
    def mod_order(self):
        return {0: 2, 1: 4, 2: 8, 3: 4}[self.mod]

    @property
    def mod_code(self):
        return self.mod

    def uw_symbols(self):
        bits = [(self.uw_pattern >> i) & 1 for i in range(self.uw_len)]
        return np.array([-1.0 if b else 1.0 for b in bits])


def decode_words(words, coef_sets, stages=3):
    mode, frame, tloop, cloop, acq = (words[k] for k in ("MODE", "FRAME", "TLOOP", "CLOOP", "ACQ"))
    rrc_set = (mode >> 4) & 3
    return ChannelConfig(
        mod=mode & 3,
        rrc_set=rrc_set,
        llr_shift=(mode >> 8) & 3,
        miss_limit=(mode >> 12) & 15,
        sps=words["SPS"] / 2.0 ** 26,
        frame_len=frame & 0x1FFF,
        uw_len=(frame >> 16) & 0x7F,
        uw_pattern=(words["UW1"] << 32) | words["UW0"],
        kp_t=decode_gain(tloop & 0xFFFF),
        ki_t=decode_gain(tloop >> 16),
        kp_c=decode_gain(cloop & 0xFFFF),
        ki_c=decode_gain(cloop >> 16),
        fll_gain=decode_gain(acq & 0xFFFF),
        t_boost=(acq >> 16) & 7,
        c_boost=(acq >> 20) & 7,
        agc_target=words["AGC"] & 0xFF,
        agc_shift=(words["AGC"] >> 8) & 15,
        search_th=words["THRESH"] & 0xFF,
        verify_th=(words["THRESH"] >> 8) & 0xFF,
        taps=full_taps(coef_sets[rrc_set]),
        stages=stages,
    )


# APB program
@dataclass
class Transfer:
    cycle: int
    write: bool
    addr: int
    data: int
    ok: bool = True
    note: str = ""
    mask: int = None

    def line(self):
        if self.write:
            return f"{self.cycle} W {self.addr:04x} {self.data:08x} {'ok' if self.ok else 'err'}"
        data = "-" if self.data is None else f"{self.data:08x}"
        if self.data is not None and self.mask is not None:
            data += f"/{self.mask:08x}"
        return f"{self.cycle} R {self.addr:04x} {data} {'ok' if self.ok else 'err'}"


@dataclass
class Control:
    """An APB write that changes a channel's session, at its access cycle."""
    access: int
    channel: int
    kind: str
    words: dict
    transfer: Transfer = None
    # Cycle t in which an apply by restart starts, when other channels' sessions delay it
    start: int = None

    @property
    def begins(self):
        return self.access if self.start is None else self.start


class ProgramError(Exception):
    pass


def assign_sets(scen):
    rolloffs = []
    for ch in scen.channels.values():
        if ch.rolloff not in rolloffs:
            rolloffs.append(ch.rolloff)
    for event in scen.events:
        value = event.fields.get("rolloff")
        if value is not None and value not in rolloffs:
            rolloffs.append(value)
    if len(rolloffs) > 4:
        raise ProgramError(f"{len(rolloffs)} roll-offs need more than four coefficient sets")
    return {rolloff: index for index, rolloff in enumerate(rolloffs)}


class Program:
    def __init__(self, scen, build, restart_probe=False, commit_probe=False, reset_at=None,
                 reset_length=RESET_LENGTH):
        self.scen = scen
        self.build = build
        self.restart_probe = restart_probe
        self.commit_probe = commit_probe
        # Take one reset cycle or a list of them
        if reset_at is None:
            self.resets = []
        elif isinstance(reset_at, int):
            self.resets = [reset_at]
        else:
            self.resets = sorted(reset_at)
        self.reset_at = self.resets[-1] if self.resets else None
        self.reset_length = reset_length
        self.pending_checks = []
        self.sets = assign_sets(scen)
        self.coef_sets = {index: rrc_taps(r) for r, index in self.sets.items()}
        for index in range(4):
            self.coef_sets.setdefault(index, [0] * 17)
        self.transfers = []
        self.controls = []
        self.next_free = 0
        self.last_apply = {}
        self.enabled = {}
        self.shadow = {}
        self._generate()

    def _add(self, cycle, write, addr, data, ok=True, note="", apply=False, mask=None):
        start = max(cycle, self.next_free + (APPLY_GAP if apply else 0) if self.transfers else cycle)
        transfer = Transfer(start, write, addr, data, ok, note, mask)
        self.transfers.append(transfer)
        self.next_free = start + (APPLY_BUSY if apply else TRANSFER_GAP)
        return transfer

    def _apply(self, cycle, channel, data, kind, words):
        access_estimate = max(cycle, self.next_free + APPLY_GAP) + 1
        previous = self.last_apply.get(channel)
        refused = previous is not None and access_estimate - previous < RESTART_GUARD
        transfer = self._add(cycle, True, channel_addr(channel, "CTRL"), data,
                             ok=not refused, note=kind, apply=not refused)
        if not refused:
            self.last_apply[channel] = transfer.cycle + 1
            self.controls.append(Control(transfer.cycle + 1, channel, kind, dict(words), transfer))
        return transfer

    def _bring_up(self, cycle, after_reset=False):
        scen = self.scen

        # identify the block
        self._add(cycle, False, ADDR_ID, ID_VALUE)
        self._add(cycle, False, ADDR_BUILD, build_word(self.build))

        # load the coefficient sets in use
        for rolloff, index in sorted(self.sets.items(), key=lambda item: item[1]):
            for tap, value in enumerate(self.coef_sets[index]):
                self._add(cycle, True, coef_addr(index, tap), value & 0xFFFF)

        # configure every channel
        for number in sorted(scen.channels):
            ch = scen.channel_at(number, cycle)
            words = channel_words(ch, self.sets[ch.rolloff])
            for name in SHADOW_ORDER:
                # Keep the reset value of ACQ where the scenario asks for it
                if name == "ACQ" and ch.acq == "reset":
                    continue
                self._add(cycle, True, channel_addr(number, name), words[name])
            self.shadow[number] = words
            self.enabled[number] = False

        # enable in channel order, unless the first event turns a channel on
        for number in sorted(scen.channels):
            first = [e for e in scen.events if e.channel == number and e.action in ("on", "off")]
            if first and first[0].action == "on" and not after_reset:
                continue
            self._apply(cycle, number, CTRL_ENABLE, "enable", self.shadow[number])
            self.enabled[number] = True

    def _reset(self, reset_at):
        """A global reset in mid-traffic, after which every channel is configured and
        enabled again."""
        if self.next_free > reset_at - TRANSFER_GAP:
            raise ProgramError(f"APB program still busy at the reset in cycle {reset_at}")
        for number in sorted(self.scen.channels):
            if self.enabled[number]:
                self.controls.append(Control(reset_at - 1, number, "reset", dict(self.shadow[number])))
        self.last_apply = {}

        # registers read their reset values in the first cycle after reset
        first = reset_at + self.reset_length
        self.next_free = first
        number = min(self.scen.channels)
        self._add(first, False, channel_addr(number, "CTRL"), 0)
        self._add(first, False, channel_addr(number, "MODE"), MODE_DEFAULT)
        self._add(first, False, ADDR_IN_ACCEPTED, 0)
        self._bring_up(first, after_reset=True)

    def _generate(self):
        scen = self.scen
        self._bring_up(0)

        # events, with the resets in between
        resets = list(self.resets)
        for event in scen.events:
            while resets and resets[0] <= event.cycle:
                self._reset(resets.pop(0))
            number = event.channel
            if event.action == "off":
                self._add(event.cycle, True, channel_addr(number, "CTRL"), 0, note="disable")
                self.controls.append(Control(self.transfers[-1].cycle + 1, number, "disable",
                                             dict(self.shadow[number]), self.transfers[-1]))
                self.enabled[number] = False
            elif event.action == "on":
                if self.enabled[number]:
                    raise ProgramError(f"line {event.line}: ch {number} is already on")
                self._apply(event.cycle, number, CTRL_ENABLE, "enable", self.shadow[number])
                self.enabled[number] = True
            elif event.action == "restart":
                if not self.enabled[number]:
                    raise ProgramError(f"line {event.line}: restart of disabled ch {number}")
                transfer = self._apply(event.cycle, number, CTRL_ENABLE | CTRL_RESTART, "restart",
                                       self.shadow[number])

                # Start the next transfers in the first cycle after the apply hold-off. A
                # second restart within the guard is refused, and CTRL still reads enabled.
                if self.restart_probe and transfer.ok:
                    ctrl = channel_addr(number, "CTRL")
                    self.transfers.append(Transfer(transfer.cycle, True, ctrl, CTRL_ENABLE | CTRL_RESTART,
                                                   ok=False, note="refused restart"))
                    self.transfers.append(Transfer(transfer.cycle, False, ctrl, CTRL_ENABLE))
                    self.next_free += 2 * TRANSFER_GAP
            else:
                ch = scen.channel_at(number, event.cycle)
                words = channel_words(ch, self.sets[ch.rolloff])
                changed = [name for name in SHADOW_ORDER if words[name] != self.shadow[number][name]]
                for name in changed:
                    self._add(event.cycle, True, channel_addr(number, name), words[name])
                self.shadow[number] = words
                if not changed:
                    continue
                if self.enabled[number]:
                    transfer = self._apply(event.cycle, number, CTRL_ENABLE | CTRL_COMMIT, "commit", words)

                    # While the commit is pending, a shadow write and a second commit are refused
                    if self.commit_probe and transfer.ok:
                        mode = channel_addr(number, "MODE")
                        ctrl = channel_addr(number, "CTRL")
                        self.transfers.append(Transfer(transfer.cycle, True, mode, words["MODE"] ^ 0x300,
                                                       ok=False, note="refused shadow write"))
                        self.transfers.append(Transfer(transfer.cycle, True, ctrl, CTRL_ENABLE | CTRL_COMMIT,
                                                       ok=False, note="refused commit"))
                        self.transfers.append(Transfer(transfer.cycle, False, mode, words["MODE"]))
                        self.transfers.append(Transfer(transfer.cycle, False, channel_addr(number, "STATUS"),
                                                       STATUS_COMMIT_PENDING, mask=STATUS_COMMIT_PENDING))
                        self.next_free += 4 * TRANSFER_GAP
                        self.pending_checks.append(number)

        for reset_at in resets:
            self._reset(reset_at)

        # every probed commit has been applied by the end of the stimulus
        for number in self.pending_checks:
            self._add(scen.cycles - PENDING_READ_MARGIN, False, channel_addr(number, "STATUS"), 0,
                      mask=STATUS_COMMIT_PENDING)

        # read the counters at the end for the log
        for addr in (ADDR_IN_ACCEPTED, ADDR_IN_DISCARDED, ADDR_OUT_SYMBOLS):
            self._add(self.next_free, False, addr, None)
        if self.transfers[-1].cycle >= scen.cycles:
            raise ProgramError(f"APB program runs to cycle {self.transfers[-1].cycle}, "
                               f"past the {scen.cycles} cycles of the scenario")

    def lines(self):
        return [t.line() for t in self.transfers]
