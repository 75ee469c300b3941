# Acquisition against the input level

import argparse
import math
import sys

import numpy as np

from . import registers, scenario, schedule, wavegen
from .receiver import A_REF, AGC_BLOCK, FREQUENCY, LOCK, MF_DELAY, run_session

LEVELS = (-3, -10, -20, -22, -25, -29, -35, -45)
SETTLE_LOG2 = 0.25
GAIN_BLOCK = 32
CHECK_SYMBOLS = (250, 500, 1000, 2000)


def run_level(level, seed, esn0, cfo, cycles, agc_shift=None):
    text = (f"seed {seed}\ncycles {cycles}\n"
            f"ch 0 mod=qpsk sps=4.0 rolloff=0.20 cfo={cfo:+.4f} sto=200ppm esn0={esn0} "
            f"level={level} slots=1/2\n")
    scen = scenario.parse(text)
    owner = schedule.build(scen)
    program = registers.Program(scen, "large")
    beats = schedule.beat_cycles(owner, 0)
    i, q, _truth = wavegen.generate(scen, 0, beats, seed)
    control = program.controls[0]
    words = dict(control.words)
    if agc_shift is not None:
        words["AGC"] = (words["AGC"] & ~0xF00) | (agc_shift << 8)
    cfg = registers.decode_words(words, program.coef_sets)
    start = int(np.searchsorted(beats, control.access + 17))
    samples = (i.astype(float) + 1j * q.astype(float))[start:]
    return run_session(samples, beats[start:], cfg), cfg


def summarize(result, cfg, cfo):
    gains = result.trace["agc_gains"]
    final = gains[-1]
    away = np.flatnonzero(np.abs(gains - final) > SETTLE_LOG2)
    settle_block = int(away[-1]) + 1 if len(away) else 0
    settle_symbol = settle_block * AGC_BLOCK / cfg.sps

    # symbol power against the reference, per block of on-time outputs
    y = result.trace["y"]
    blocks = len(y) // GAIN_BLOCK
    power = np.mean(np.abs(y[:blocks * GAIN_BLOCK].reshape(blocks, GAIN_BLOCK)) ** 2, axis=1)
    error_db = 10 * np.log10(np.maximum(power, 1e-9) / A_REF ** 2)
    worst = int(np.argmax(np.abs(error_db)))
    off = np.flatnonzero(np.abs(error_db) > 1.0)
    symbol_gain_settle = (int(off[-1]) + 1) * GAIN_BLOCK if len(off) else 0

    # frequency-loop error while in frequency mode
    freq = result.trace["front_freq"]
    errors = []
    for symbol in CHECK_SYMBOLS:
        index = symbol + MF_DELAY
        errors.append(freq[index] - cfo if index < len(freq) else math.nan)
    return {
        "agc_start": gains[2] if len(gains) > 2 else math.nan,
        "agc_final": final,
        "agc_settle": settle_symbol,
        "power_worst_db": float(error_db[worst]),
        "power_worst_symbol": worst * GAIN_BLOCK,
        "power_settle": symbol_gain_settle,
        "freq_errors": errors,
        "hits": sum(1 for event in result.events if event[0] == "hit"),
        "lock": result.lock_symbol,
    }


def run_steps(path):
    """AGC recovery after each change of the level in a one-channel scenario."""
    scen = scenario.load(path, 64, 32)
    program = registers.Program(scen, "large")
    beats = schedule.beat_cycles(schedule.build(scen), 0)
    i, q, _truth = wavegen.generate(scen, 0, beats, scen.seed)
    control = program.controls[0]
    cfg = registers.decode_words(dict(control.words), program.coef_sets)
    start = int(np.searchsorted(beats, control.access + 17))
    result = run_session((i.astype(float) + 1j * q.astype(float))[start:], beats[start:], cfg)
    gains = result.trace["agc_gains"]
    print(f"level: {path}, seed {scen.seed}, lock at symbol {result.lock_symbol}", flush=True)

    # measure each step up to the next one
    cycles = [event.cycle for event in scen.events if "level" in event.fields] + [scen.cycles]
    for first, end in zip(cycles[:-1], cycles[1:]):
        low = (int(np.searchsorted(beats, first)) - start) // AGC_BLOCK
        high = (int(np.searchsorted(beats, end)) - start) // AGC_BLOCK
        final = gains[high - 1]
        away = np.flatnonzero(np.abs(gains[low:high] - final) > SETTLE_LOG2)
        blocks = int(away[-1]) + 1 if len(away) else 0
        print(f"  step at cycle {first}: G {gains[low]:+.2f} to {final:+.2f}, within {SETTLE_LOG2} "
              f"after {blocks} blocks ({blocks * AGC_BLOCK / cfg.sps:.0f} symbols)", flush=True)
    others = [event for event in result.events if event[0] not in ("hit", "lock")]
    print(f"  events after lock: {[event[:2] for event in others] or 'none'}")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description="AGC, symbol gain, frequency loop and lock against the input level")
    parser.add_argument("--levels", default=",".join(str(v) for v in LEVELS))
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--esn0", type=float, default=10.0)
    parser.add_argument("--cfo", type=float, default=0.031)
    parser.add_argument("--cycles", type=int, default=120000)
    parser.add_argument("--agc-shift", type=int, help="replace AGC_SHIFT")
    parser.add_argument("--steps", help="scenario of one channel whose level steps; print the AGC recovery")
    args = parser.parse_args(argv)
    if args.steps:
        return run_steps(args.steps)
    levels = [float(v) for v in args.levels.split(",")]

    print(f"level: QPSK, sps 4.0, Es/N0 {args.esn0} dB, cfo {args.cfo:+.3f}, seed {args.seed}"
          f"{'' if args.agc_shift is None else f', AGC_SHIFT {args.agc_shift}'}", flush=True)
    heading = (f"{'dBFS':>6}{'G final':>8}{'AGC 1.5dB':>10}{'|y|^2 worst':>12}{'at sym':>7}"
               f"{'|y|^2 1dB':>10}" + "".join(f"{'df@' + str(s):>9}" for s in CHECK_SYMBOLS)
               + f"{'hits':>5}{'lock':>7}")
    print(heading)
    for level in levels:
        result, cfg = run_level(level, args.seed, args.esn0, args.cfo, args.cycles, args.agc_shift)
        row = summarize(result, cfg, args.cfo)
        print(f"{level:>6.0f}{row['agc_final']:>8.2f}{row['agc_settle']:>10.0f}"
              f"{row['power_worst_db']:>+11.1f} {row['power_worst_symbol']:>6}"
              f"{row['power_settle']:>10}"
              + "".join(f"{e:>+9.4f}" for e in row["freq_errors"])
              + f"{row['hits']:>5}{str(row['lock']):>7}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
