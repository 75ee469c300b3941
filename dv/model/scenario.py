# Scenario file parser

import re
from dataclasses import dataclass, field, replace

MODS = {"bpsk": 0, "qpsk": 1, "8psk": 2}
MOD_ORDER = {0: 2, 1: 4, 2: 8, 3: 4}
MOD_NAMES = {0: "bpsk", 1: "qpsk", 2: "8psk", 3: "qpsk"}

TX_FIELDS = ("cfo", "sto", "esn0", "level", "phase", "slip", "shift")
# Keys that act once at their event and are not carried to later settings
EVENT_ONLY = ("slip", "burst", "shift")
FRAME_FIELDS = ("mod", "sps", "rolloff", "uw", "frame")

# Default timing loop bandwidths. Below roll-off 0.20 the Gardner detector's
# self-noise grows against its slope, so the default loop is narrower there.
BLT_T_DEFAULT = 0.005
BLT_T_NARROW = 0.002
NARROW_ROLLOFF = 0.20


class ScenarioError(Exception):
    pass


@dataclass
class Channel:
    number: int
    mod: int = 1
    sps: float = 4.0
    rolloff: float = 0.20
    cfo: float = 0.0
    sto: float = 0.0
    esn0: float = 30.0
    blt_c: float = 0.002
    blt_t: float = None
    uw: int = 64
    frame: int = 512
    level: float = -20.0
    phase: float = None
    slots: tuple = None
    llr_shift: int = 3
    miss: int = 3
    acq: object = None
    wave: int = None
    line: int = 0


@dataclass
class Event:
    cycle: int
    channel: int
    action: str
    fields: dict = field(default_factory=dict)
    line: int = 0


@dataclass
class Scenario:
    seed: int = 1
    cycles: int = 100000
    start: int = 0
    channels: dict = field(default_factory=dict)
    events: list = field(default_factory=list)
    path: str = ""

    def channel_at(self, number, cycle):
        ch = self.channels[number]
        for event in self.events:
            if event.channel == number and event.cycle <= cycle and event.fields:
                ch = replace(ch, **settings(event.fields))
        return ch


def timing_blt(ch):
    """Timing loop bandwidth of a channel, typed or by default for its roll-off."""
    if ch.blt_t is not None:
        return ch.blt_t
    return BLT_T_NARROW if ch.rolloff < NARROW_ROLLOFF else BLT_T_DEFAULT


def settings(fields):
    """Event fields that persist after their event."""
    return {key: value for key, value in fields.items() if key not in EVENT_ONLY}


def _number(text, what, lineno, integer=False):
    try:
        if integer:
            return int(text, 0)
        return float(text)
    except ValueError:
        raise ScenarioError(f"line {lineno}: bad {what} '{text}'") from None


def _parse_value(key, text, lineno):
    if key == "mod":
        if text.lower() not in MODS:
            raise ScenarioError(f"line {lineno}: mod must be bpsk, qpsk or 8psk, not '{text}'")
        return MODS[text.lower()]
    if key == "sto":
        return _number(re.sub(r"ppm$", "", text), key, lineno)
    if key == "slots":
        if text == "shared":
            return None
        match = re.fullmatch(r"(\d+)/(\d+)", text)
        if not match:
            raise ScenarioError(f"line {lineno}: slots must be a/b or shared, not '{text}'")
        a, b = int(match.group(1)), int(match.group(2))
        if a < 1 or 2 * a > b:
            raise ScenarioError(f"line {lineno}: slots {a}/{b} must satisfy 1 <= a and 2a <= b")
        return (a, b)
    if key in ("uw", "frame", "llr_shift", "miss"):
        return _number(text, key, lineno, integer=True)
    if key == "acq":
        if text == "reset":
            return text
        try:
            value = int(text, 0)
        except ValueError:
            value = -1
        if not 0 <= value < 1 << 32:
            raise ScenarioError(f"line {lineno}: acq must be reset or a 32-bit word, not '{text}'")
        return value
    if key == "shift":
        value = _number(text, key, lineno, integer=True)
        if value not in (-1, 1):
            raise ScenarioError(f"line {lineno}: shift must be +1 or -1 symbol, not {value}")
        return value
    if key in ("wave", "burst"):
        value = _number(text, key, lineno, integer=True)
        if key == "wave" and not 0 <= value < 64:
            raise ScenarioError(f"line {lineno}: wave must name a channel from 0 to 63, not {value}")
        if key == "burst" and not 2 <= value <= 64:
            raise ScenarioError(f"line {lineno}: burst must be 2 to 64 beats, not {value}")
        return value
    if key in ("sps", "rolloff", "cfo", "esn0", "blt_c", "blt_t", "level", "phase", "slip"):
        return _number(text, key, lineno)
    raise ScenarioError(f"line {lineno}: unknown key '{key}'")


def _check_channel(ch, lineno, max_sps):
    if not 2.0 <= ch.sps <= max_sps:
        raise ScenarioError(f"line {lineno}: ch {ch.number} sps {ch.sps} outside 2.0 to {max_sps}")
    if ch.uw % 4 or not 16 <= ch.uw <= 64:
        raise ScenarioError(f"line {lineno}: ch {ch.number} uw {ch.uw} must be a multiple of 4 from 16 to 64")
    if not 128 <= ch.frame <= 8191 or ch.frame - ch.uw < 24:
        raise ScenarioError(f"line {lineno}: ch {ch.number} frame {ch.frame} must be 128 to 8191")
    if not 0.0 < ch.rolloff <= 1.0:
        raise ScenarioError(f"line {lineno}: ch {ch.number} rolloff {ch.rolloff} must be in (0, 1]")
    if not 0 <= ch.llr_shift <= 3:
        raise ScenarioError(f"line {lineno}: ch {ch.number} llr_shift must be 0 to 3")
    if not 1 <= ch.miss <= 15:
        raise ScenarioError(f"line {lineno}: ch {ch.number} miss must be 1 to 15")
    if not 0.0 < ch.blt_c <= 0.05 or not 0.0 < timing_blt(ch) <= 0.05:
        raise ScenarioError(f"line {lineno}: ch {ch.number} loop bandwidths must be in (0, 0.05]")
    if ch.level > 0:
        raise ScenarioError(f"line {lineno}: ch {ch.number} level must be at or below 0 dBFS")


def _fields(tokens, lineno):
    result = {}
    for token in tokens:
        if "=" not in token:
            raise ScenarioError(f"line {lineno}: expected key=value, got '{token}'")
        key, text = token.split("=", 1)
        if key in result:
            raise ScenarioError(f"line {lineno}: key '{key}' given twice")
        result[key] = _parse_value(key, text, lineno)
    return result


def parse(text, num_ch=64, max_sps=32, path=""):
    scen = Scenario(path=path)
    for lineno, raw in enumerate(text.splitlines(), 1):
        tokens = raw.split("#", 1)[0].split()
        if not tokens:
            continue
        word = tokens[0]

        if word in ("seed", "cycles", "start"):
            if len(tokens) != 2:
                raise ScenarioError(f"line {lineno}: '{word}' takes one number")
            value = _number(tokens[1], word, lineno, integer=True)
            if value < 0 or (word == "cycles" and value == 0):
                raise ScenarioError(f"line {lineno}: bad {word} {value}")
            setattr(scen, word, value)

        elif word == "ch":
            if len(tokens) < 2:
                raise ScenarioError(f"line {lineno}: 'ch' needs a channel number")
            number = _number(tokens[1], "channel", lineno, integer=True)
            if not 0 <= number < num_ch:
                raise ScenarioError(f"line {lineno}: channel {number} not below {num_ch}")
            if number in scen.channels:
                raise ScenarioError(f"line {lineno}: channel {number} defined twice")
            fields = _fields(tokens[2:], lineno)
            for key in EVENT_ONLY:
                if key in fields:
                    raise ScenarioError(f"line {lineno}: {key} is an event, not a channel setting")
            ch = replace(Channel(number=number, line=lineno), **fields)
            _check_channel(ch, lineno, max_sps)
            scen.channels[number] = ch

        elif word == "at":
            if len(tokens) < 5 or tokens[2] != "ch":
                raise ScenarioError(f"line {lineno}: expected 'at T ch N off|on|restart|key=value ...'")
            cycle = _number(tokens[1], "cycle", lineno, integer=True)
            number = _number(tokens[3], "channel", lineno, integer=True)
            if number not in scen.channels:
                raise ScenarioError(f"line {lineno}: channel {number} has no ch line above")
            if cycle < 0:
                raise ScenarioError(f"line {lineno}: negative cycle")
            rest = tokens[4:]
            if rest[0] in ("off", "on", "restart"):
                if len(rest) != 1:
                    raise ScenarioError(f"line {lineno}: '{rest[0]}' takes no fields")
                event = Event(cycle, number, rest[0], line=lineno)
            else:
                fields = _fields(rest, lineno)
                for key in ("slots", "wave"):
                    if key in fields:
                        raise ScenarioError(f"line {lineno}: {key} cannot change in an event")
                for key in ("burst", "shift"):
                    if key in fields and len(fields) > 1:
                        raise ScenarioError(f"line {lineno}: {key} takes no other field")
                event = Event(cycle, number, "fields", fields, line=lineno)
            scen.events.append(event)

        else:
            raise ScenarioError(f"line {lineno}: unknown line start '{word}'")

    if not scen.channels:
        raise ScenarioError("no channel defined")
    scen.events.sort(key=lambda e: (e.cycle, e.line))
    for event in scen.events:
        if event.fields:
            _check_channel(scen.channel_at(event.channel, event.cycle), event.line, max_sps)
    return scen


def load(path, num_ch=64, max_sps=32):
    with open(path) as handle:
        return parse(handle.read(), num_ch, max_sps, path)
