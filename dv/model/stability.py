# Loop stability at the ring delay

import argparse
import math
import sys

import numpy as np

from . import loops, registers, scenario, schedule, wavegen
from .receiver import decimated_time, run_session

BLTS = (0.001, 0.002, 0.005, 0.01, 0.02)
BLT_LIMIT = 0.01
STEP_DEGREES = 10.0
STEP_CYCLE = 100000
STEP_SYMBOLS = 600
RESPONSE_TOLERANCE = 0.05
SETTLED_DEGREES = 0.5
STEP_PPM = 5000.0
TIMING_SEEDS = range(1, 17)
TIMING_TOLERANCE = 0.15
SETTLED_TIMING = 0.02
STEP_SEEDS = range(1, 9)
LEVEL_BLTS = (0.002, 0.005, 0.01)


def quantized_gains(blt, kd):
    kp, ki = loops.loop_gains(blt, kd)
    return (registers.decode_gain(registers.encode_gain(kp)),
            registers.decode_gain(registers.encode_gain(ki)))


def characteristic(kp, ki, kd, delay, half_symbol):
    """Denominator of the closed loop in z, highest power first.

    The carrier loop is z^D (z - 1)^2 + Kd (Kp (z - 1) + Ki). The Gardner
    detector sees the mid sample, half a symbol before the on-time sample, so
    the timing loop gains a factor (z + 1) / 2z.
    """
    filter_poly = np.array([kp, ki - kp]) * kd
    loop_poly = np.polymul([1.0, -2.0, 1.0], np.concatenate(([1.0], np.zeros(delay))))
    if half_symbol:
        filter_poly = np.polymul(filter_poly, [0.5, 0.5])
        loop_poly = np.polymul(loop_poly, [1.0, 0.0])
    return np.polyadd(loop_poly, filter_poly)


def open_loop(kp, ki, kd, omega, delay, half_symbol):
    z = np.exp(1j * omega)
    value = kd * (kp * (z - 1) + ki) / (z ** delay * (z - 1) ** 2)
    if half_symbol:
        value = value * (z + 1) / (2 * z)
    return value


def margins(kp, ki, kd, delay, half_symbol):
    omega = np.linspace(1e-5, np.pi, 400000)
    g = open_loop(kp, ki, kd, omega, delay, half_symbol)
    magnitude = np.abs(g)
    phase = np.unwrap(np.angle(g))
    cross = int(np.flatnonzero(magnitude < 1)[0])
    phase_margin = 180 + math.degrees(phase[cross])
    below = np.flatnonzero((phase <= -np.pi) & (np.arange(len(omega)) > cross))
    gain_margin = -20 * math.log10(magnitude[below[0]]) if len(below) else math.inf
    return phase_margin, gain_margin


def noise_bandwidth(kp, ki, kd, delay, half_symbol):
    f = np.linspace(1e-6, 0.5, 200001)
    g = open_loop(kp, ki, kd, 2 * np.pi * f, delay, half_symbol)
    return float(np.trapezoid(np.abs(g / (1 + g)) ** 2, f))


def radius(kp, ki, kd, delay, half_symbol):
    return float(np.max(np.abs(np.roots(characteristic(kp, ki, kd, delay, half_symbol)))))


def largest_stable(kd, delay, half_symbol):
    low, high = 0.001, 0.1
    for _ in range(40):
        middle = (low + high) / 2
        if radius(*quantized_gains(middle, kd), kd, delay, half_symbol) < 1:
            low = middle
        else:
            high = middle
    return low


def largest_detector_gain(kp, ki, kd, delay, half_symbol):
    """Factor on the detector slope at which the loop becomes unstable."""
    low, high = 1.0, 1000.0
    for _ in range(50):
        middle = math.sqrt(low * high)
        if radius(kp, ki, kd * middle, delay, half_symbol) < 1:
            low = middle
        else:
            high = middle
    return low


# linear loop in the time domain
def linear_response(kp, ki, kd, delay, error_in, count):
    """Phase error of the carrier loop after an input step, one value per symbol,
    with the sine characteristic of the decision-directed detector."""
    theta = np.zeros(count + 1)
    correction = np.zeros(count)
    error = np.zeros(count)
    integrator = 0.0
    for n in range(count):
        error[n] = error_in[n] - theta[n]
        e = kd * math.sin(2 * math.pi * error[n]) / (2 * math.pi)
        correction[n] = integrator + kp * e
        integrator += ki * e
        theta[n + 1] = theta[n] + (correction[n - delay] if n >= delay else 0.0)
    return error


def linear_timing(kp, ki, kd, delay, rate, count):
    """Timing error in symbols after the symbol rate steps by rate.

    The Gardner detector sees the mid sample half a symbol before the on-time
    sample and has a sine S-curve.
    """
    error = np.zeros(count + 1)
    correction = np.zeros(count)
    integrator = 0.0
    for n in range(count):
        mid = error[n] if n == 0 else (error[n] + error[n - 1]) / 2
        e = -kd * math.sin(2 * math.pi * mid) / (2 * math.pi)
        correction[n] = integrator + kp * e
        integrator += ki * e
        error[n + 1] = error[n] - rate + (correction[n - delay] if n >= delay else 0.0)
    return error[:count]


# timing step through the reference model
def timing_step(blt, seed=1):
    text = (f"seed {seed}\ncycles {STEP_CYCLE + 8 * STEP_SYMBOLS + 2000}\n"
            f"ch 0 mod=qpsk sps=4.0 rolloff=0.20 esn0=60 blt_c={blt} blt_t={blt} slots=1/2\n"
            f"at {STEP_CYCLE} ch 0 sto={STEP_PPM:.0f}ppm\n")
    scen = scenario.parse(text)
    owner = schedule.build(scen)
    program = registers.Program(scen, "large")
    beats = schedule.beat_cycles(owner, 0)
    i, q, truth = wavegen.generate(scen, 0, beats, seed)
    samples = i.astype(float) + 1j * q.astype(float)
    control = program.controls[0]
    cfg = registers.decode_words(control.words, program.coef_sets)
    start = int(np.searchsorted(beats, control.access + 17))
    result = run_session(samples[start:], beats[start:], cfg)
    times = start + decimated_time(result.trace["front_time"], result.trace["stages"],
                                   result.trace["ratio"])
    position = np.interp(times, truth.centres, np.arange(len(truth.centres)))
    error = position - np.round(position)
    first = int(np.searchsorted(beats, STEP_CYCLE))
    symbol = int(np.searchsorted(times, first))
    error = error - np.mean(error[symbol - 400:symbol])
    return error[symbol:symbol + STEP_SYMBOLS], cfg, result


# carrier step through the reference model
def carrier_step(blt, seed=1):
    text = (f"seed {seed}\ncycles {STEP_CYCLE + 8 * STEP_SYMBOLS + 2000}\n"
            f"ch 0 mod=qpsk sps=4.0 rolloff=0.20 cfo=+0.031 esn0=60 blt_c={blt} blt_t={blt} slots=1/2\n")
    scen = scenario.parse(text)
    owner = schedule.build(scen)
    program = registers.Program(scen, "large")
    beats = schedule.beat_cycles(owner, 0)
    i, q, truth = wavegen.generate(scen, 0, beats, seed)
    samples = i.astype(float) + 1j * q.astype(float)

    # rotate the input from one beat on
    step = STEP_DEGREES / 360.0
    first = int(np.searchsorted(beats, STEP_CYCLE))
    samples[first:] *= np.exp(2j * np.pi * step)
    carrier = truth.carrier.copy()
    carrier[first:] += step

    control = program.controls[0]
    cfg = registers.decode_words(control.words, program.coef_sets)
    start = int(np.searchsorted(beats, control.access + 17))
    result = run_session(samples[start:], beats[start:], cfg)
    times = start + decimated_time(result.trace["front_time"], result.trace["stages"],
                                   result.trace["ratio"])
    theta = result.trace["front_theta"]
    error = np.interp(times, np.arange(len(carrier)), carrier) - theta
    symbol = int(np.searchsorted(times, first))
    error = error - np.mean(error[symbol - 400:symbol])
    return error[symbol:symbol + STEP_SYMBOLS], cfg, result


def main(argv=None):
    parser = argparse.ArgumentParser(description="Closed-loop poles and margins at the ring delay")
    parser.add_argument("--delay", type=int, default=loops.LOOP_DELAY)
    parser.add_argument("--no-model", action="store_true", help="skip the step response in the model")
    args = parser.parse_args(argv)
    failures = []

    # poles and margins with register-quantized gains
    for name, kd, half_symbol in (("carrier", loops.CARRIER_SLOPE, False),
                                  ("timing", loops.GARDNER_SLOPE, True)):
        print(f"{name} loop, {args.delay}-symbol loop delay"
              f"{', Gardner half symbol included' if half_symbol else ''}:", flush=True)
        print(f"{'BLT':>7}{'Kp':>11}{'Ki':>11}{'|pole|max':>11}{'PM deg':>8}{'GM dB':>7}{'BLT act':>9}")
        for blt in BLTS:
            kp, ki = quantized_gains(blt, kd)
            r = radius(kp, ki, kd, args.delay, half_symbol)
            pm, gm = margins(kp, ki, kd, args.delay, half_symbol)
            bw = noise_bandwidth(kp, ki, kd, args.delay, half_symbol) if r < 1 else math.inf
            print(f"{blt:>7.3f}{kp:>11.3e}{ki:>11.3e}{r:>11.5f}{pm:>8.1f}{gm:>7.1f}{bw:>9.4f}")
            if blt <= BLT_LIMIT and not r < 1:
                failures.append(f"{name} loop unstable at BLT {blt}")
        print(f"  largest stable BLT: {largest_stable(kd, args.delay, half_symbol):.4f}")

        # level rise that the loop takes, the Gardner slope growing with its square
        for blt in LEVEL_BLTS:
            factor = largest_detector_gain(*quantized_gains(blt, kd), kd, args.delay, half_symbol)
            rise = 10 * math.log10(factor) * (1 if half_symbol else 2)
            print(f"  BLT {blt}: stable up to {factor:.2f} times the detector slope, "
                  f"a symbol level {rise:.1f} dB above A_ref")
        print()

    # the frequency loop at the default gain and at 2^-7
    for gain in (2.0 ** -10, 2.0 ** -7):
        poles = loops.fll_poles(gain, args.delay)
        print(f"frequency loop, gain {gain:.5f} per symbol: |pole|max {np.max(np.abs(poles)):.5f}")
        if not np.max(np.abs(poles)) < 1:
            failures.append(f"frequency loop unstable at gain {gain}")

    # phase step through the reference model against the linear loop
    if not args.no_model:
        print(f"\ncarrier phase step of {STEP_DEGREES} degrees in the model, QPSK, Es/N0 60 dB, "
              f"BLT {BLT_LIMIT} both loops, mean of {len(STEP_SEEDS)} seeds:", flush=True)
        runs = []
        for seed in STEP_SEEDS:
            error, cfg, result = carrier_step(BLT_LIMIT, seed)
            print(f"  seed {seed}: lock at symbol {result.lock_symbol}, "
                  f"peak undershoot {-360 * np.min(error):.2f} degrees", flush=True)
            runs.append(error)
        measured = np.mean(runs, axis=0)
        count = len(measured)
        step = STEP_DEGREES / 360.0
        print(f"{'delay':>7}{'undershoot deg':>16}{'rms diff deg':>14}")
        print(f"{'model':>7}{-360 * np.min(measured):>16.2f}{'-':>14}")
        fit = {}
        for delay in range(args.delay - 2, args.delay + 3):
            predicted = linear_response(cfg.kp_c, cfg.ki_c, loops.CARRIER_SLOPE, delay,
                                        np.full(count, step), count)
            fit[delay] = 360 * float(np.sqrt(np.mean((predicted - measured) ** 2)))
            print(f"{delay:>7}{-360 * np.min(predicted):>16.2f}{fit[delay]:>14.3f}")
        if fit[args.delay] > RESPONSE_TOLERANCE * STEP_DEGREES:
            failures.append(f"model step response differs from the linear loop by "
                            f"{fit[args.delay]:.2f} degrees rms")
        if not fit[args.delay] < min(fit[args.delay - 2], fit[args.delay + 2]):
            failures.append(f"model step response fits a delay of {args.delay} no better than "
                            f"{args.delay - 2} or {args.delay + 2}")
        if abs(measured[-1]) * 360 > SETTLED_DEGREES:
            failures.append(f"phase error {360 * measured[-1]:.2f} degrees at the end of the step response")

    # symbol-rate step through the reference model against the linear timing loop
    if not args.no_model:
        rate = STEP_PPM * 1e-6
        print(f"\nsymbol rate step of {STEP_PPM:.0f} ppm in the model, QPSK, Es/N0 60 dB, "
              f"BLT {BLT_LIMIT} both loops, mean of {len(TIMING_SEEDS)} seeds:", flush=True)
        runs = []
        for seed in TIMING_SEEDS:
            error, cfg, result = timing_step(BLT_LIMIT, seed)
            print(f"  seed {seed}: lock at symbol {result.lock_symbol}, "
                  f"peak error {100 * np.max(np.abs(error)):.2f} % of a symbol", flush=True)
            runs.append(error)
        measured = np.mean(runs, axis=0)
        count = len(measured)
        print(f"{'delay':>7}{'peak %':>9}{'rms diff %':>12}")
        print(f"{'model':>7}{100 * np.max(np.abs(measured)):>9.2f}{'-':>12}")
        fit = {}
        for delay in range(args.delay - 2, args.delay + 3):
            predicted = linear_timing(cfg.kp_t, cfg.ki_t, loops.GARDNER_SLOPE, delay, rate, count)
            fit[delay] = 100 * float(np.sqrt(np.mean((predicted - measured) ** 2)))
            print(f"{delay:>7}{100 * np.max(np.abs(predicted)):>9.2f}{fit[delay]:>12.3f}")
        # The Gardner self-noise is too large for a delay fit, so only the size of the
        # difference and the settling are checked here.
        peak = 100 * np.max(np.abs(measured))
        settled = 100 * abs(float(np.mean(measured[-100:])))
        print(f"  mean error over the last 100 symbols {settled:.2f} %")
        if fit[args.delay] > TIMING_TOLERANCE * peak:
            failures.append(f"model timing response differs from the linear loop by {fit[args.delay]:.2f} % rms")
        if settled > 100 * SETTLED_TIMING:
            failures.append(f"timing error {settled:.2f} % at the end of the step response")

    if failures:
        print("\nFAIL: " + "; ".join(failures))
        return 1
    print(f"\nPASS: both loops stable at the {args.delay}-symbol delay up to BLT {BLT_LIMIT}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
