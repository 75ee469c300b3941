# Error rate, acquisition and tracking report

import argparse
import json
import os
import sys

import numpy as np

from . import check, frames, theory
from .receiver import LOCK, MF_DELAY
from .scenario import MOD_NAMES, MOD_ORDER

SETTLE_FRAMES = 2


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
    rtl, _ = check.read_rtl(path)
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


def main(argv=None):
    parser = argparse.ArgumentParser(description="SER, acquisition and tracking per channel")
    parser.add_argument("--dir", required=True)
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
    if failures:
        print("FAIL: " + "; ".join(failures))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
