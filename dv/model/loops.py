# Loop design and stability

import argparse
import math
import sys

import numpy as np

ZETA = 0.707
LOOP_DELAY = 16

# Detector slopes at A_ref, measured by measure_slopes() below. They set the
# register defaults, so they are fixed here and the CLI fails if they drift.
GARDNER_SLOPE = 0.5813
CARRIER_SLOPE = 2 * math.pi
FLL_SLOPE = {2: 12.57, 4: 25.13, 8: 50.18}
MEASURED_CARRIER_SLOPE = 6.283
SLOPE_TOLERANCE = 0.01

# Gardner slope against roll-off, relative to roll-off 0.20, from
# scripts/gardner_rolloff.py. Timing gains use GARDNER_SLOPE times this ratio.
GARDNER_ROLLOFF = ((0.05, 0.220), (0.10, 0.482), (0.15, 0.745), (0.20, 1.000), (0.25, 1.248),
                   (0.30, 1.490), (0.35, 1.728), (0.50, 2.413), (0.75, 3.438), (1.00, 4.265))


def loop_gains(blt, kd, zeta=ZETA):
    """Proportional and integral gains of the second-order loop."""
    theta = blt / (zeta + 1 / (4 * zeta))
    denominator = (1 + 2 * zeta * theta + theta ** 2) * kd
    return 4 * zeta * theta / denominator, 4 * theta ** 2 / denominator


def gardner_slope(rolloff):
    """Gardner slope at A_ref for a roll-off, linear between the table's points
    and proportional to the roll-off below the first."""
    points = [point for point, _ in GARDNER_ROLLOFF]
    ratios = [ratio for _, ratio in GARDNER_ROLLOFF]
    if rolloff < points[0]:
        return GARDNER_SLOPE * ratios[0] * rolloff / points[0]
    return GARDNER_SLOPE * float(np.interp(rolloff, points, ratios))


# slope measurement on noise-free symbols
def _shaped(points, rolloff, offset=0.0, freq=0.0):
    from .registers import rrc_pulse
    m = np.arange(2 * len(points))
    t = m / 2 + offset
    x = np.zeros(len(m), dtype=complex)
    nearest = np.round(t).astype(int)
    for d in range(-16, 17):
        k = nearest + d
        valid = (k >= 0) & (k < len(points))
        x[valid] += points[k[valid]] * rrc_pulse(t[valid] - k[valid], rolloff)
    return x * np.exp(2j * np.pi * freq * t)


def _matched(x, rolloff):
    from .registers import full_taps, rrc_taps
    from .receiver import A_REF
    taps = full_taps(rrc_taps(rolloff))
    single = np.zeros(41, dtype=complex)
    single[20] = 1.0
    peak = abs(np.convolve(_shaped(single, rolloff), taps)[2 * 20 + 16])
    return np.convolve(x, taps)[:len(x)] * (A_REF / peak)


def _symbols(order, count, seed):
    rng = np.random.default_rng(seed)
    return np.exp(2j * np.pi * rng.integers(0, order, count) / order)


def _on_time(y, guard=40):
    on = y[16::2]
    mid = y[17::2]
    return on[guard:-guard], mid[guard - 1:-guard - 1]


def gardner_curve(offset, rolloff=0.20, count=4000, seed=1):
    from .receiver import gardner_error
    y = _matched(_shaped(_symbols(4, count, seed), rolloff, offset), rolloff)
    on, mid = _on_time(y)
    errors = [gardner_error(mid[i + 1], on[i], on[i + 1]) for i in range(len(on) - 1)]
    return float(np.mean(errors))


def carrier_curve(phase, order=4, rolloff=0.20, count=4000, seed=2):
    from .receiver import carrier_error
    y = _matched(_shaped(_symbols(order, count, seed), rolloff), rolloff) * np.exp(2j * np.pi * phase)
    on, _ = _on_time(y)
    return float(np.mean([carrier_error(v, order) for v in on]))


def fll_curve(freq, order, rolloff=0.20, count=4000, seed=3):
    from .receiver import fll_error
    y = _matched(_shaped(_symbols(order, count, seed), rolloff, freq=freq), rolloff)
    on, _ = _on_time(y)
    return float(np.mean([fll_error(on[i + 1], on[i], order) for i in range(len(on) - 1)]))


def measure_slopes(rolloff=0.20):
    step = 0.01
    gardner = -(gardner_curve(step, rolloff) - gardner_curve(-step, rolloff)) / (2 * step)
    carrier = (carrier_curve(0.002) - carrier_curve(-0.002)) / 0.004
    fll = {}
    for order in (2, 4, 8):
        df = 0.0005
        fll[order] = (fll_curve(df, order) - fll_curve(-df, order)) / (2 * df)
    return gardner, carrier, fll


# discrete loop with the ring delay
def pi_loop_poles(kp, ki, kd, delay=LOOP_DELAY):
    """Poles of z^delay (z - 1)^2 + Kd (Kp (z - 1) + Ki) = 0."""
    poly = np.zeros(delay + 3)
    poly[:3] = [1.0, -2.0, 1.0]
    poly[-2] += kd * kp
    poly[-1] += kd * (ki - kp)
    return np.roots(poly)


def fll_poles(gain, delay=LOOP_DELAY):
    """Poles of z^(delay + 2) - z^(delay + 1) + g = 0."""
    poly = np.zeros(delay + 3)
    poly[0], poly[1], poly[-1] = 1.0, -1.0, gain
    return np.roots(poly)


def pi_open_loop(kp, ki, kd, omega, delay=LOOP_DELAY):
    z = np.exp(1j * omega)
    return kd * (kp * (z - 1) + ki) / (z ** delay * (z - 1) ** 2)


def margins(kp, ki, kd, delay=LOOP_DELAY):
    omega = np.linspace(1e-5, np.pi, 200000)
    z = np.exp(1j * omega)
    magnitude = np.abs(pi_open_loop(kp, ki, kd, omega, delay))
    phase = np.unwrap(np.angle(kp * (z - 1) + ki)) - delay * omega - 2 * (np.pi / 2 + omega / 2)
    cross = np.flatnonzero(magnitude < 1)[0]
    phase_margin = 180 + math.degrees(phase[cross])
    below = np.flatnonzero((phase <= -np.pi) & (np.arange(len(omega)) > cross))
    gain_margin = -20 * math.log10(magnitude[below[0]]) if len(below) else math.inf
    return phase_margin, gain_margin


def noise_bandwidth(kp, ki, kd, delay=LOOP_DELAY):
    f = np.linspace(1e-6, 0.5, 200001)
    g = pi_open_loop(kp, ki, kd, 2 * np.pi * f, delay)
    h = g / (1 + g)
    return float(np.trapezoid(np.abs(h) ** 2, f))


def stability_table(blts, kd, quantize=True):
    from .registers import decode_gain, encode_gain
    rows = []
    for blt in blts:
        kp, ki = loop_gains(blt, kd)
        if quantize:
            kp, ki = decode_gain(encode_gain(kp)), decode_gain(encode_gain(ki))
        radius = float(np.max(np.abs(pi_loop_poles(kp, ki, kd))))
        phase_margin, gain_margin = margins(kp, ki, kd)
        bandwidth = noise_bandwidth(kp, ki, kd) if radius < 1 else math.inf
        rows.append((blt, kp, ki, radius, phase_margin, gain_margin, bandwidth))
    return rows


def largest_stable_blt(kd):
    low, high = 0.001, 0.2
    for _ in range(40):
        mid = (low + high) / 2
        kp, ki = loop_gains(mid, kd)
        if np.max(np.abs(pi_loop_poles(kp, ki, kd))) < 1:
            low = mid
        else:
            high = mid
    return low


def default_registers(blt_t=0.005, blt_c=0.002, mod=1):
    from .registers import loop_words
    return loop_words(blt_t, blt_c, mod)


def main(argv=None):
    from .registers import FLL_LOOP_GAIN, decode_gain
    parser = argparse.ArgumentParser(description="Detector slopes, default gains and loop stability")
    parser.parse_args(argv)
    failures = []

    # measure the slopes
    print("measuring detector slopes on noise-free symbols, roll-off 0.20 ...", flush=True)
    gardner, carrier, fll = measure_slopes()
    print(f"{'detector':<22}{'measured':>10}{'used':>10}")
    rows = [("Gardner per symbol", gardner, GARDNER_SLOPE),
            ("DD carrier per cycle", carrier, MEASURED_CARRIER_SLOPE)]
    rows += [(f"FLL M={m} per cyc/sym", fll[m], FLL_SLOPE[m]) for m in (2, 4, 8)]
    for name, measured, used in rows:
        print(f"{name:<22}{measured:>10.4f}{used:>10.4f}")
        if abs(measured - used) > SLOPE_TOLERANCE * abs(used):
            failures.append(f"{name} measured {measured:.4f}, constant {used:.4f}")

    # default registers
    tloop, cloop, acq = default_registers()
    print(f"\ndefaults for blt_t 0.005, blt_c 0.002, QPSK:")
    print(f"  TLOOP 0x{tloop:08x}  KP {decode_gain(tloop & 0xFFFF):.4e}  KI {decode_gain(tloop >> 16):.4e}")
    print(f"  CLOOP 0x{cloop:08x}  KP {decode_gain(cloop & 0xFFFF):.4e}  KI {decode_gain(cloop >> 16):.4e}")
    print(f"  ACQ   0x{acq:08x}  FLL_GAIN {decode_gain(acq & 0xFFFF):.4e}  "
          f"T_BOOST {(acq >> 16) & 7}  C_BOOST {(acq >> 20) & 7}")

    # stability at the ring delay
    blts = [0.001, 0.002, 0.005, 0.01, 0.02, 0.04]
    for name, kd in (("timing", GARDNER_SLOPE), ("carrier", CARRIER_SLOPE)):
        print(f"\n{name} loop, {LOOP_DELAY}-symbol ring delay, register-quantized gains:")
        print(f"{'BLT':>7}{'Kp':>11}{'Ki':>11}{'|pole|max':>11}{'PM deg':>8}{'GM dB':>7}{'BLT act':>9}")
        for blt, kp, ki, radius, pm, gm, bw in stability_table(blts, kd):
            print(f"{blt:>7.3f}{kp:>11.3e}{ki:>11.3e}{radius:>11.5f}{pm:>8.1f}{gm:>7.1f}{bw:>9.4f}")
            if blt <= 0.01 and not radius < 1:
                failures.append(f"{name} loop unstable at BLT {blt}")
        print(f"  largest stable BLT: {largest_stable_blt(kd):.4f}")

    for order in (2, 4, 8):
        radius = float(np.max(np.abs(fll_poles(FLL_LOOP_GAIN))))
        print(f"FLL M={order}: loop gain {FLL_LOOP_GAIN:.5f} per symbol, |pole|max {radius:.5f}")
        if not radius < 1:
            failures.append(f"FLL unstable for M={order}")

    if failures:
        print("\nFAIL: " + "; ".join(failures))
        return 1
    print("\nPASS: slopes match their constants, loops stable up to BLT 0.01")
    return 0


if __name__ == "__main__":
    sys.exit(main())
