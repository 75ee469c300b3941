#!/usr/bin/env python3
"""Matched filter ISI floor per roll-off."""
import argparse
import math
import os
import sys

import numpy as np
from scipy.signal import lfilter
from scipy.special import erfc

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from dv.model import theory  # noqa: E402
from dv.model.receiver import ANTI_ALIAS_HALF, symmetric  # noqa: E402
from dv.model.registers import full_taps, rrc_pulse, rrc_taps  # noqa: E402
from dv.model.wavegen import PULSE_SPAN  # noqa: E402

SYMBOLS = 20000
NOISE_SYMBOLS = 1000000
GUARD = 64
AA_DELAY = 9
POINTS = (("bpsk", 2, None), ("qpsk", 4, None), ("8psk", 8, None),
          ("qpsk", 4, 10.0), ("qpsk", 4, 11.0), ("qpsk", 4, 14.0))


def qfunc(x):
    return 0.5 * erfc(x / math.sqrt(2))


def shaped(values, rolloff, times):
    """Transmitter output at the given times, as the waveform generator builds it."""
    out = np.zeros(len(times), dtype=complex)
    nearest = np.round(times).astype(int)
    for offset in range(-PULSE_SPAN, PULSE_SPAN + 1):
        k = nearest + offset
        valid = (k >= 0) & (k < len(values))
        out[valid] += values[k[valid]] * rrc_pulse(times[valid] - k[valid], rolloff)
    return out


def cubic(x, position):
    """Cubic Lagrange interpolation of x at fractional sample positions."""
    base = np.floor(position).astype(int)
    mu = position - base
    c0 = -mu * (mu - 1) * (mu - 2) / 6
    c1 = (mu + 1) * (mu - 1) * (mu - 2) / 2
    c2 = -(mu + 1) * mu * (mu - 2) / 2
    c3 = (mu + 1) * mu * (mu - 1) / 6
    return c0 * x[base - 1] + c1 * x[base] + c2 * x[base + 1] + c3 * x[base + 2]


def chain(x, sps, rolloff, front_end, offset=0.0):
    """Matched filter output at the symbol centres for input x at sps samples per
    symbol, symbol k centred on sample k * sps + offset."""
    count = int(len(x) / sps)
    if not front_end:
        # transmitter sampled at two per symbol exactly on the centres
        z = x
    else:
        if sps >= 2.8:
            x = lfilter(symmetric(ANTI_ALIAS_HALF), 1.0, x)
            x = np.concatenate((x[AA_DELAY:], np.zeros(AA_DELAY)))
        # pad so that every instant has its four neighbours
        x = np.concatenate((np.zeros(2), x, np.zeros(4)))
        z = cubic(x, np.arange(2 * count) * sps / 2 + offset + 2)
    y = np.convolve(z, full_taps(rrc_taps(rolloff)))[16::2]
    return y[:count]


def conditional_ser(z, order, sigma2):
    """SER of points z (unit ideal amplitude, rotated to angle 0) in complex noise of variance sigma2."""
    s = math.sqrt(sigma2 / 2)
    if order == 2:
        return np.mean(qfunc(z.real / s))
    delta = np.angle(z)
    d1 = np.abs(z) * np.sin(math.pi / order - delta)
    d2 = np.abs(z) * np.sin(math.pi / order + delta)
    q1, q2 = qfunc(d1 / s), qfunc(d2 / s)
    if order == 4:
        return float(np.mean(q1 + q2 - q1 * q2))
    return float(np.mean(q1 + q2))


def measure(rolloff, order, sps, front_end, seed):
    rng = np.random.default_rng(seed)
    index = rng.integers(0, order, SYMBOLS)
    values = np.exp(2j * np.pi * index / order)
    rate = 2.0 if not front_end else sps
    # symbol centres half an input sample off the grid, the worst case of the interpolator
    offset = 0.5 if front_end else 0.0
    times = (np.arange(int(SYMBOLS * rate)) - offset) / rate
    y = chain(shaped(values, rolloff, times), rate, rolloff, front_end, offset)[GUARD:-GUARD]
    a = values[GUARD:GUARD + len(y)]

    # scale to unit amplitude and rotate every point to angle 0
    gain = float(np.real(np.vdot(a, y)) / len(a))
    z = y / gain * np.conj(a)

    # noise gain of the same chain, white noise of unit variance per input sample
    length = NOISE_SYMBOLS * len(times) // SYMBOLS
    noise = (rng.standard_normal(length) + 1j * rng.standard_normal(length)) / math.sqrt(2)
    n = chain(noise, rate, rolloff, front_end, offset)[GUARD:-GUARD] / gain
    return z, float(np.mean(np.abs(n) ** 2)), rate


def loss_at(z, noise_gain, rate, order, esn0):
    # per-sample noise variance is sps / (Es/N0) for unit symbol amplitude
    sigma2 = noise_gain * rate / 10 ** (esn0 / 10)
    ser = conditional_ser(z, order, sigma2)
    isi = float(np.mean(np.abs(z - 1) ** 2))
    sinr = 10 * math.log10(1 / (sigma2 + isi))
    return ser, esn0 - theory.esn0_at(order, ser), esn0 - sinr


def main(argv=None):
    parser = argparse.ArgumentParser(description="ISI floor of the transmit filter against the 33-tap matched filter")
    parser.add_argument("--rolloff", type=float, nargs="+", default=[0.05, 0.20])
    parser.add_argument("--sps", type=float, nargs="+", default=[3.62, 2.00],
                        help="input samples per symbol for the rows with the front end")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)

    print(f"{'roll-off':>8} {'chain':>14} {'mod':>5} {'Es/N0':>6} {'ISI dB':>7} {'SER':>9} "
          f"{'theory':>9} {'loss dB':>7} {'SINR loss':>9}", flush=True)
    for rolloff in args.rolloff:
        for front_end, sps in [(False, 2.0)] + [(True, s) for s in args.sps]:
            name = f"front end {sps:.2f}" if front_end else "filters"
            for mod, order, esn0 in POINTS:
                z, noise_gain, rate = measure(rolloff, order, sps, front_end, args.seed)
                point = theory.esn0_at(order) if esn0 is None else esn0
                ser, loss, sinr_loss = loss_at(z, noise_gain, rate, order, point)
                isi = 10 * math.log10(float(np.mean(np.abs(z - 1) ** 2)))
                print(f"{rolloff:>8.2f} {name:>14} {mod:>5} {point:>6.2f} {isi:>7.1f} {ser:>9.2e} "
                      f"{theory.ser(order, point):>9.2e} {loss:>7.3f} {sinr_loss:>9.3f}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
