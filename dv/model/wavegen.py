# Channel waveform generator

from dataclasses import dataclass, replace

import numpy as np

from .registers import UW_DEFAULT, rrc_pulse
from .scenario import MOD_ORDER, settings

PULSE_SPAN = 16
FULL_SCALE = 32768.0

GRAY = {
    2: [(0,), (1,)],
    4: [(0, 0), (0, 1), (1, 1), (1, 0)],
    8: [(0, 0, 0), (0, 0, 1), (0, 1, 1), (0, 1, 0), (1, 1, 0), (1, 1, 1), (1, 0, 1), (1, 0, 0)],
}


def channel_rng(seed, channel, stream):
    return np.random.default_rng([int(seed), int(channel), stream])


def points(order, index):
    return np.exp(2j * np.pi * np.asarray(index) / order)


@dataclass
class Truth:
    channel: int
    symbols: np.ndarray       # transmitted point index g per symbol
    orders: np.ndarray        # modulation order per symbol
    centres: np.ndarray       # symbol centre in beats of the channel
    frame_start: np.ndarray   # first symbol of each frame
    frame_uw: np.ndarray
    frame_len: np.ndarray
    frame_mod: np.ndarray
    carrier: np.ndarray       # carrier phase in cycles per beat
    esn0: np.ndarray          # Es/N0 in dB per beat
    jumps: np.ndarray = None  # carrier phase jumps: first symbol after the jump, degrees

    def received(self, frame):
        """Payload point indices as a receiver sees them before the next unique word
        can correct a carrier jump inside this frame's payload."""
        symbols = self.payload(frame).copy()
        if self.jumps is None:
            return symbols
        start = self.frame_start[frame] + self.frame_uw[frame]
        stop = self.frame_start[frame] + self.frame_len[frame]
        order = MOD_ORDER[int(self.frame_mod[frame])]
        for symbol, degrees in self.jumps:
            steps = degrees * order / 360.0
            if start <= symbol < stop and steps == round(steps):
                symbols[int(symbol) - start:] = (symbols[int(symbol) - start:] + int(round(steps))) % order
        return symbols

    def payload(self, frame):
        start = self.frame_start[frame] + self.frame_uw[frame]
        stop = self.frame_start[frame] + self.frame_len[frame]
        return self.symbols[start:stop]


def _segments(scen, channel, cycles):
    """Transmitter settings in force from each beat index on."""
    ch = scen.channels[channel]
    changes = [(0, ch)]
    for event in scen.events:
        if event.channel != channel or not event.fields:
            continue
        ch = replace(ch, **settings(event.fields))
        beat = int(np.searchsorted(cycles, event.cycle))
        changes.append((beat, ch, event))
    return changes


def generate(scen, channel, cycles, seed):
    """Samples for every beat of the channel, as int16 I and Q, and the truth."""
    # Separate streams keep a shorter run a prefix of a longer one. A channel with
    # wave set draws the streams of that channel, so both send the same samples.
    source = scen.channels[channel].wave
    source = channel if source is None else source
    rng = channel_rng(seed, source, 0)
    payload_rng = channel_rng(seed, source, 1)
    noise_rng = channel_rng(seed, source, 2)
    nbeats = len(cycles)
    changes = _segments(scen, channel, cycles)
    base = changes[0][1]

    # transmitter settings per beat
    beat_ch = np.zeros(nbeats, dtype=np.int32)
    for index, (beat, *_rest) in enumerate(changes):
        beat_ch[beat:] = index
    params = [c[1] for c in changes]

    def per_beat(name):
        return np.array([getattr(p, name) for p in params])[beat_ch]

    sps_act = np.array([p.sps * (1 + p.sto * 1e-6) for p in params])
    initial_phase = base.phase if base.phase is not None else rng.uniform(0, 360)

    # frame ends moved by one symbol, each at the end of the frame in which its event falls
    shifts = [(beat, event.fields["shift"]) for beat, _, event in changes[1:] if "shift" in event.fields]

    # symbol centres, with the symbol clock following sto changes
    timing_phase = rng.uniform(0, 1)
    centres = []
    symbol_frame = []
    inserted = []
    frames = []
    t = timing_phase * sps_act[0]
    symbol = 0
    frame_params = []
    frame_rates = []
    while t < nbeats + PULSE_SPAN * 32:
        # A frame takes a new modulation or format when the receiver will meet its
        # unique word after the commit, about ten symbols after the word has ended.
        p = params[beat_ch[min(int(t), nbeats - 1)]]
        p = params[beat_ch[min(int(t + (p.uw + 10) * p.sps), nbeats - 1)]]

        # A new symbol rate follows one frame later. The receiver starts a new
        # session for it after the unique word, and the frame that it cuts short
        # there must still be at the old rate.
        rate = frame_params[-1].sps if frame_params else p.sps
        frames.append(symbol)
        frame_params.append(p)
        frame_rates.append(rate)

        # A shift of -1 sends the frame without its last symbol, so the next unique
        # word comes a symbol early. A shift of +1 sends one extra symbol after it.
        shift = 0
        while shifts and shifts[0][0] < t + p.frame * rate:
            shift += shifts.pop(0)[1]
        shift = max(-1, min(1, shift))
        sent = p.frame + min(shift, 0) + max(shift, 0)
        if shift > 0:
            inserted.append(symbol + p.frame)
        for _ in range(sent):
            centres.append(t)
            symbol_frame.append(len(frames) - 1)
            seg_now = beat_ch[min(max(int(t), 0), nbeats - 1)]
            t += rate * (1 + params[seg_now].sto * 1e-6)
        symbol += sent
    centres = np.array(centres)

    # frame contents, one symbol longer for a shortened last frame and cut after
    nsym = len(centres)
    indices = np.zeros(nsym + 1, dtype=np.int64)
    orders = np.zeros(nsym + 1, dtype=np.int64)
    rolloff = np.zeros(nsym + 1)
    width = np.zeros(nsym + 1)
    for start, p, rate in zip(frames, frame_params, frame_rates):
        order = MOD_ORDER[p.mod]
        uw_bits = np.array([(UW_DEFAULT >> i) & 1 for i in range(p.uw)])
        payload = payload_rng.integers(0, order, p.frame - p.uw)
        indices[start:start + p.uw] = uw_bits * (order // 2)
        indices[start + p.uw:start + p.frame] = payload
        orders[start:start + p.frame] = order
        rolloff[start:start + p.frame] = p.rolloff
        width[start:start + p.frame] = rate * (1 + p.sto * 1e-6)

    # fill each inserted symbol like the payload before it, from a stream of its own
    inserted_rng = channel_rng(seed, source, 3)
    for symbol in inserted:
        orders[symbol] = orders[symbol - 1]
        rolloff[symbol] = rolloff[symbol - 1]
        width[symbol] = width[symbol - 1]
        indices[symbol] = inserted_rng.integers(0, orders[symbol])
    indices, orders, rolloff, width = indices[:nsym], orders[:nsym], rolloff[:nsym], width[:nsym]
    values = points(orders, indices)

    # pulse shaping at the exact sample instants
    n = np.arange(nbeats, dtype=float)
    nearest = np.searchsorted(centres, n)
    signal = np.zeros(nbeats, dtype=complex)
    for offset in range(-PULSE_SPAN, PULSE_SPAN + 1):
        k = nearest + offset
        valid = (k >= 0) & (k < nsym)
        kv = k[valid]
        signal[valid] += values[kv] * rrc_pulse((n[valid] - centres[kv]) / width[kv], rolloff[kv])

    # samples per symbol of each beat, following the transmitted symbol rate
    symbol_rate = np.array(frame_rates)[np.array(symbol_frame)]
    beat_sps = sps_act[beat_ch] * (symbol_rate[np.clip(nearest, 0, nsym - 1)] / per_beat("sps"))

    # carrier offset and phase
    cfo = per_beat("cfo")
    increment = cfo / beat_sps
    carrier = np.concatenate(([0.0], np.cumsum(increment[:-1]))) + initial_phase / 360.0
    jumps = []
    for beat, p, *event in changes[1:]:
        if event and "phase" in event[0].fields and beat < nbeats:
            carrier[beat:] += p.phase / 360.0 - carrier[beat]
        # jump the carrier phase by a slip, relative to where it is
        if event and "slip" in event[0].fields and beat < nbeats:
            carrier[beat:] += event[0].fields["slip"] / 360.0
            jumps.append((int(np.searchsorted(centres, beat)), event[0].fields["slip"]))
    signal *= np.exp(2j * np.pi * carrier)

    # noise over the whole input band
    esn0 = per_beat("esn0")
    noise_var = beat_sps / 10 ** (esn0 / 10)
    gaussian = noise_rng.standard_normal(2 * nbeats).reshape(-1, 2)
    noise = (gaussian[:, 0] + 1j * gaussian[:, 1]) * np.sqrt(noise_var / 2)
    received = signal + noise

    # level and 16-bit quantization
    rms = FULL_SCALE * 10 ** (per_beat("level") / 20)
    received *= rms / np.sqrt(1 + noise_var)
    i = np.clip(np.floor(received.real + 0.5), -32768, 32767).astype(np.int16)
    q = np.clip(np.floor(received.imag + 0.5), -32768, 32767).astype(np.int16)

    truth = Truth(
        channel=channel,
        symbols=indices,
        orders=orders,
        centres=centres,
        frame_start=np.array(frames),
        frame_uw=np.array([p.uw for p in frame_params]),
        frame_len=np.array([p.frame for p in frame_params]),
        frame_mod=np.array([p.mod for p in frame_params]),
        carrier=carrier,
        esn0=esn0,
        jumps=np.array(jumps, dtype=float).reshape(-1, 2),
    )
    return i, q, truth


def symbol_bits(order, index):
    table = np.array(GRAY[order])
    return table[np.asarray(index)]
