# Error rate, acquisition and tracking report

import argparse
import json
import os
import sys

import numpy as np
from scipy.stats import binom

from . import check, frames, theory
from .receiver import LOCK, MF_DELAY
from .scenario import MOD_NAMES, MOD_ORDER

SETTLE_FRAMES = 2

# Target 2 points
POINT_SER = 1e-2
POINT_TOLERANCE_DB = 0.01
LOSS_LIMIT_DB = 0.5
POINT_SYMBOLS = 200000
SHORT_CONFIDENCE = 1e-3


def circular_rms(values, period):
    """rms deviation of values about their circular mean, in units of the period."""
    angle = 2 * np.pi * np.asarray(values) / period
    mean = np.angle(np.mean(np.exp(1j * angle)))
    deviation = np.angle(np.exp(1j * (angle - mean)))
    return float(np.sqrt(np.mean(deviation ** 2)) * period / (2 * np.pi))


def tracking_errors(traces, number, session, truth, meta_session, frame_len, order):
    """rms phase error in degrees and timing error in symbols over the tracking part."""
    key = f"{number}_{session}"
    if f"y_{key}" not in traces or meta_session["lock_symbol"] is None:
        return None, None
    state = traces[f"state_{key}"]
    theta = traces[f"theta_{key}"]
    times = traces[f"time_{key}"]
    carrier = traces[f"carrier_{number}"]
    symbols = np.arange(len(state)) - MF_DELAY
    start = meta_session["lock_symbol"] + SETTLE_FRAMES * frame_len
    use = (state == LOCK) & (symbols >= start) & (symbols < len(theta))
    j = symbols[use]
    if len(j) < 100:
        return None, None
    t = times[j]
    true_phase = np.interp(t, np.arange(len(carrier)), carrier)
    phase = circular_rms((true_phase - theta[j]) * order, 1.0) / order * 360
    position = np.interp(t, truth.centres, np.arange(len(truth.centres)))
    timing = circular_rms(position, 1.0)
    return phase, timing


RTL_OUTPUT = {}


def read_output(directory):
    """RTL output of a run, read once because long runs have millions of beats."""
    path = os.path.join(directory, "out.txt")
    if path not in RTL_OUTPUT:
        RTL_OUTPUT[path] = check.read_rtl(path)[0]
    return RTL_OUTPUT[path]


def first_start_beat(cycles, sofs, beats):
    starts = np.flatnonzero(np.asarray(sofs) == 1)
    return int(np.searchsorted(beats, cycles[starts[0]])) if len(starts) else None


def rtl_lock(mine, model, number, beats, info):
    """Lock symbol of the RTL: the model's lock moved by the distance between the
    first frame starts of both, which does not depend on the frame content."""
    lock = info["sessions"][0]["lock_symbol"] if info["sessions"] else None
    select = model["ch"] == number
    rtl_beat = first_start_beat(mine[:, 0], mine[:, 6], beats)
    model_beat = first_start_beat(model["cycle"][select], model["sof"][select], beats)
    if lock is None or rtl_beat is None or model_beat is None:
        return None
    return lock + (rtl_beat - model_beat) / info["sps"]


def rtl_ser(directory, number, truth, beats, info, model):
    """Symbol errors, symbols and the estimated lock symbol of the RTL."""
    path = os.path.join(directory, "out.txt")
    if not os.path.exists(path):
        return None
    rtl = read_output(directory)
    mine = rtl[rtl[:, 1] == number]
    if len(mine) == 0:
        return (0, 0, None)
    rframes, _ = check.rtl_frames(truth, beats, mine[:, 2:5], mine[:, 5], mine[:, 6], mine[:, 0])
    lock = rtl_lock(mine, model, number, beats, info)
    errors = symbols = 0
    for item in rframes:
        if item["frame"] < 0:
            errors += item["stop"] - item["start"]
            symbols += item["stop"] - item["start"]
            continue
        e, n = frames.symbol_errors(truth, item["frame"], mine[item["start"]:item["stop"], 2:5],
                                    mine[item["start"], 5])
        errors += e
        symbols += n
    return errors, symbols, lock


def point_window(truth):
    """First frame of the measurement, the third to start after the last Es/N0 change."""
    esn0 = np.asarray(truth.esn0)
    changed = np.flatnonzero(esn0 != esn0[-1])
    change_beat = int(changed[-1]) + 1 if len(changed) else 0
    symbol = int(np.searchsorted(truth.centres, change_beat))
    frame = int(np.searchsorted(truth.frame_start, symbol))
    return frame + SETTLE_FRAMES


def window_errors(truth, spans, first_frame):
    """Symbol errors over released frames from first_frame on. A frame that matches
    no transmitted frame, and a transmitted frame missing up to the last released
    one, count every payload symbol as an error. Missing frames count from
    first_frame when the channel released a frame before it, and otherwise from
    its first released frame."""
    errors = symbols = missing = 0
    released = []
    started = False
    locked_before = any(0 <= frame < first_frame for frame, _, _ in spans)
    for frame, llrs, mod in spans:
        if frame >= first_frame:
            started = True
        if not started:
            continue
        if frame < 0:
            errors += len(llrs)
            symbols += len(llrs)
            continue
        e, n = frames.symbol_errors(truth, frame, llrs, mod)
        errors += e
        symbols += n
        released.append(frame)
    if released:
        low = first_frame if locked_before else released[0]
        for frame in set(range(low, released[-1] + 1)) - set(released):
            payload = int(truth.frame_len[frame] - truth.frame_uw[frame])
            errors += payload
            symbols += payload
            missing += 1
    return errors, symbols, missing


def rtl_spans(directory, number, truth, beats):
    rtl = read_output(directory)
    mine = rtl[rtl[:, 1] == number]
    rframes, _ = check.rtl_frames(truth, beats, mine[:, 2:5], mine[:, 5], mine[:, 6], mine[:, 0])
    return [(item["frame"], mine[item["start"]:item["stop"], 2:5], mine[item["start"], 5])
            for item in rframes]


def model_spans(model, number):
    select = model["ch"] == number
    llrs = np.stack([model["llr0"][select], model["llr1"][select], model["llr2"][select]], axis=1)
    spans, _ = frames.split_frames(model["sof"][select])
    tx_frame, mods = model["tx_frame"][select], model["mod"][select]
    return [(int(tx_frame[start]), llrs[start:stop], mods[start]) for start, stop in spans]


def loss_db(order, esn0, errors, symbols):
    if not errors:
        return float("-inf")
    try:
        return esn0 - theory.esn0_at(order, errors / symbols)
    except ValueError:
        # no root above -5 dB, so the loss is beyond any figure worth printing
        return float("inf")


def measure_points(directory, meta, short, minimum):
    """Target 2: SER at the SER 1e-2 point of theory and the loss against the curve."""
    model = check.load_model(directory)
    rows, failures = [], []
    for key in sorted(meta["channels"], key=int):
        number = int(key)
        info = meta["channels"][key]
        order = MOD_ORDER[info["mod"]]
        truth, beats = check.load_truth(directory, number)
        esn0 = float(truth.esn0[-1])
        if abs(esn0 - theory.esn0_at(order, POINT_SER)) > POINT_TOLERANCE_DB:
            continue
        first = point_window(truth)
        e, n, missing = window_errors(truth, rtl_spans(directory, number, truth, beats), first)
        me, mn, _ = window_errors(truth, model_spans(model, number), first)
        loss = loss_db(order, esn0, e, n) if n else float("nan")
        model_loss = loss_db(order, esn0, me, mn) if mn else float("nan")

        # Fail above the loss limit, and on an error count that theory itself rules out
        reasons = []
        if n < minimum:
            reasons.append(f"{n} symbols measured, {minimum} required")
        if short:
            limit = theory.ser(order, esn0 - LOSS_LIMIT_DB)
            if n and binom.sf(e - 1, n, limit) < SHORT_CONFIDENCE:
                reasons.append(f"{e} errors in {n} symbols exceed the bound for a loss of {LOSS_LIMIT_DB} dB")
        elif n and not loss <= LOSS_LIMIT_DB:
            reasons.append(f"loss {loss:.2f} dB above {LOSS_LIMIT_DB} dB")
        if n and binom.cdf(e, n, theory.ser(order, esn0)) < SHORT_CONFIDENCE:
            reasons.append(f"{e} errors in {n} symbols are too few for theory, so the measurement is broken")
        failures += [f"ch {number}: {reason}" for reason in reasons]
        rows.append((number, MOD_NAMES[info["mod"]], info["sps"], esn0, first, n, e, missing, loss,
                     mn, me, model_loss, "FAIL" if reasons else "pass"))
    return rows, failures


def main(argv=None):
    parser = argparse.ArgumentParser(description="SER, acquisition and tracking per channel")
    parser.add_argument("--dir", required=True)
    parser.add_argument("--short", action="store_true",
                        help="require target 2 points and hold them to a statistical bound on the "
                             "loss instead of the measured loss")
    parser.add_argument("--symbols", type=int, default=POINT_SYMBOLS,
                        help="symbols each target 2 point must measure")
    args = parser.parse_args(argv)
    try:
        with open(os.path.join(args.dir, "meta.json")) as handle:
            meta = json.load(handle)
        traces = dict(np.load(os.path.join(args.dir, "traces.npz")))
        model = check.load_model(args.dir)
    except OSError as error:
        print(f"FAIL: {error}")
        return 1

    print(f"ber {args.dir}: scenario {meta['scenario']}, seed {meta['seed']}", flush=True)
    print(f"{'ch':>3} {'mod':>4} {'EsN0':>5} {'theory':>9} {'model SER':>10} {'loss dB':>7} "
          f"{'RTL SER':>9} {'lock sym':>8} {'RTL lock':>8} {'phase deg':>9} {'timing %':>8}")
    failures = []
    for key in sorted(meta["channels"], key=int):
        number = int(key)
        info = meta["channels"][key]
        order = MOD_ORDER[info["mod"]]
        truth, beats = check.load_truth(args.dir, number)
        expected = theory.ser(order, info["esn0"])
        symbols, errors = info["model_symbols"], info["model_errors"]
        ser = errors / symbols if symbols else float("nan")
        loss = "-"
        if errors and ser < 0.5:
            try:
                loss = f"{info['esn0'] - theory.esn0_at(order, ser):.2f}"
            except ValueError:
                pass
        rtl = rtl_ser(args.dir, number, truth, beats, info, model)
        rtl_text = "-" if rtl is None or not rtl[1] else f"{rtl[0] / rtl[1]:.2e}"
        rtl_lock = "-" if rtl is None or rtl[2] is None else f"{rtl[2]:.0f}"
        sessions = info["sessions"]
        lock = sessions[0]["lock_symbol"] if sessions else None
        phase, timing = (tracking_errors(traces, number, 0, truth, sessions[0], info["frame"], order)
                         if sessions else (None, None))
        print(f"{number:>3} {MOD_NAMES[info['mod']]:>4} {info['esn0']:>5.1f} {expected:>9.2e} "
              f"{ser:>10.2e} {loss:>7} {rtl_text:>9} {str(lock):>8} {rtl_lock:>8} "
              f"{'-' if phase is None else f'{phase:.2f}':>9} "
              f"{'-' if timing is None else f'{100 * timing:.2f}':>8}", flush=True)
        if lock is None:
            failures.append(f"ch {number}: model never locked")

    # target 2 points
    try:
        rows, point_failures = measure_points(args.dir, meta, args.short, args.symbols)
    except (OSError, KeyError, ValueError, IndexError) as error:
        rows, point_failures = [], [f"target 2 measurement could not run: {error!r}"]
    failures += point_failures
    if rows:
        rule = (f"errors within the {100 * (1 - SHORT_CONFIDENCE):.1f}% bound for a loss of {LOSS_LIMIT_DB} dB"
                if args.short else f"loss at most {LOSS_LIMIT_DB} dB")
        print(f"target 2: SER {POINT_SER:g} points, {args.symbols} symbols or more, {rule}")
        print(f"{'ch':>3} {'mod':>4} {'sps':>6} {'EsN0':>6} {'from':>5} {'symbols':>8} {'errors':>7} "
              f"{'missing':>7} {'RTL SER':>9} {'loss dB':>7} {'model SER':>9} {'loss dB':>7}  result")
        for (number, mod, sps, esn0, first, n, e, missing, loss, mn, me, model_loss, result) in rows:
            print(f"{number:>3} {mod:>4} {sps:>6.2f} {esn0:>6.2f} {first:>5} {n:>8} {e:>7} {missing:>7} "
                  f"{(e / n if n else float('nan')):>9.3e} {loss:>7.2f} "
                  f"{(me / mn if mn else float('nan')):>9.3e} {model_loss:>7.2f}  {result}", flush=True)
    elif args.short and not point_failures:
        failures.append("no target 2 point in the scenario")
    if failures:
        print("FAIL: " + "; ".join(failures))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
