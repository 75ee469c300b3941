# Error rate, acquisition and tracking report

import argparse
import json
import os
import sys

import numpy as np
from scipy.stats import binom

from . import check, frames, registers, scenario, theory
from .receiver import LOCK, MF_DELAY, decimated_time, decimation_stages
from .scenario import MOD_NAMES, MOD_ORDER

SETTLE_FRAMES = 2

# Target 2 points
POINT_SER = 1e-2
POINT_TOLERANCE_DB = 0.01
LOSS_LIMIT_DB = 0.5
POINT_SYMBOLS = 200000
SHORT_CONFIDENCE = 1e-3

# Target 4 conditions and limits
TRACK_ESN0 = 20.0
TRACK_BLT = 0.002
PHASE_LIMIT_DEG = 3.0
TIMING_LIMIT = 0.02
TRACK_MINIMUM = 100

# Units of the tracking probe: mu in 2^-16 samples, theta in 2^-25 cycles
MU_ONE = 2 ** 16
THETA_ONE = 2 ** 25
SYMNUM_WRAP = 2 ** 16


def circular_rms(values, period):
    """rms deviation of values about their circular mean, in units of the period."""
    angle = 2 * np.pi * np.asarray(values) / period
    mean = np.angle(np.mean(np.exp(1j * angle)))
    deviation = np.angle(np.exp(1j * (angle - mean)))
    return float(np.sqrt(np.mean(deviation ** 2)) * period / (2 * np.pi))


def rms_errors(times, theta, truth, carrier, order):
    """rms phase error in degrees and timing error in symbols of sampling instants in
    beats of the channel and carrier phases in cycles."""
    true_phase = np.interp(times, np.arange(len(carrier)), carrier)
    phase = circular_rms((true_phase - theta) * order, 1.0) / order * 360
    position = np.interp(times, truth.centres, np.arange(len(truth.centres)))
    return phase, circular_rms(position, 1.0)


def mean_offsets(times, theta, truth, carrier, order):
    """Circular means that the rms figures remove: the phase error in degrees, modulo
    the symbol spacing, and the timing error in symbols."""
    true_phase = np.interp(times, np.arange(len(carrier)), carrier)
    turn = np.exp(2j * np.pi * (true_phase - theta) * order)
    position = np.interp(times, truth.centres, np.arange(len(truth.centres)))
    timing = np.angle(np.mean(np.exp(2j * np.pi * position))) / (2 * np.pi)
    return float(np.angle(np.mean(turn)) / (2 * np.pi) / order * 360), float(timing)


def tracking_window(symbols, state, lock_symbol, frame_len):
    """Symbols met in LOCK from the second frame after the lock on."""
    if lock_symbol is None:
        return np.zeros(len(symbols), dtype=bool)
    return (state == LOCK) & (symbols >= lock_symbol + SETTLE_FRAMES * frame_len)


def model_track(traces, number, session):
    """Frame sync state, instant and carrier phase of every on-time output of a model
    session, or None."""
    key = f"{number}_{session}"
    if f"y_{key}" not in traces:
        return None
    return traces[f"state_{key}"], traces[f"time_{key}"], traces[f"theta_{key}"]


def tracking_errors(traces, number, session, truth, meta_session, frame_len, order):
    """rms phase error in degrees and timing error in symbols over the tracking part."""
    track = model_track(traces, number, session)
    if track is None or meta_session["lock_symbol"] is None:
        return None, None
    state, times, theta = track
    symbols = np.arange(len(state)) - MF_DELAY
    use = tracking_window(symbols, state, meta_session["lock_symbol"], frame_len) & (symbols < len(theta))
    j = symbols[use]
    if len(j) < TRACK_MINIMUM:
        return None, None
    return rms_errors(times[j], theta[j], truth, traces[f"carrier_{number}"], order)


def read_track(directory):
    """Lines of the tracking probe, or None when the run has no trace."""
    path = os.path.join(directory, "track.txt")
    if not os.path.exists(path):
        return None
    table = np.loadtxt(path, dtype=np.int64, comments="#", ndmin=2)
    if table.size == 0:
        return np.zeros((0, 8), dtype=np.int64)
    if table.shape[1] != 8:
        raise ValueError(f"{path}: {table.shape[1]} columns, 8 expected")
    return table


def rtl_track(table, number, session, meta, info):
    """Symbols of one RTL session from the tracking probe: symbol number, frame sync
    state, sampling instant in beats of the channel and carrier phase in cycles.
    Raises ValueError when a symbol of the session lacks its front values."""
    rows = table[(table[:, 0] == number) & (table[:, 1] == session)]
    if len(rows) == 0:
        return None
    raw = rows[:, 2]

    # Unwrap the 16-bit symbol numbers, which start at -MF_DELAY
    steps = np.diff(raw) % SYMNUM_WRAP
    first = raw[0] - SYMNUM_WRAP if raw[0] >= SYMNUM_WRAP // 2 else raw[0]
    symbols = first + np.concatenate(([0], np.cumsum(steps)))
    keep = symbols >= 0
    rows, symbols = rows[keep], symbols[keep]
    if not np.all(rows[:, 7] == 1):
        missing = symbols[rows[:, 7] != 1]
        raise ValueError(f"ch {number}: {len(missing)} symbols without front values, first {missing[0]}")

    # Sampling instant: decimated sample n - 2 plus mu, then in input beats
    sps = registers.sps_word(info["sps"]) / 2.0 ** 26
    stages = decimation_stages(sps, registers.BUILDS[meta["build"]]["stages"])
    ratio = sps / 2 ** stages
    start = meta["channels"][str(number)]["sessions"][session]["start_beat"]
    decimated = rows[:, 4] - 2 + rows[:, 5] / MU_ONE
    times = start + decimated_time(decimated, stages, ratio)
    return symbols, rows[:, 3], times, rows[:, 6] / THETA_ONE


def rtl_tracking_errors(table, number, truth, carrier, meta, info, order):
    """rms phase error in degrees, timing error in symbols, lock symbol, symbols and
    mean offsets of the RTL's first session, in the window of tracking_errors taken
    from the RTL's own frame sync state."""
    track = rtl_track(table, number, 0, meta, info)
    if track is None:
        return None, None, None, None, (None, None)
    symbols, state, times, theta = track
    locked = np.flatnonzero(state == LOCK)

    # Take the symbol before the first one met in LOCK as the lock symbol. The state
    # is read as a symbol enters the frame sync and is written some cycles after the
    # locking symbol entered, so this can be one symbol later than the model's.
    lock = int(symbols[locked[0]]) - 1 if len(locked) else None
    use = tracking_window(symbols, state, lock, info["frame"])
    if np.count_nonzero(use) < TRACK_MINIMUM:
        return None, None, lock, track, (None, None)
    phase, timing = rms_errors(times[use], theta[use], truth, carrier, order)
    return phase, timing, lock, track, mean_offsets(times[use], theta[use], truth, carrier, order)


def track_difference(track, lock, traces, number, model_lock, frame_len, sps):
    """rms difference of the RTL's sampling instant in symbols and carrier phase in
    degrees from the model's over the symbols in both tracking windows. Before the
    lock the two frequency loops drift apart by up to some hundred degrees, so only
    the windows are compared."""
    model = model_track(traces, number, 0)
    if track is None or model is None:
        return None, None, 0
    symbols, state, times, theta = track
    model_state, model_times, model_theta = model
    model_symbols = np.arange(len(model_state)) - MF_DELAY
    model_use = tracking_window(model_symbols, model_state, model_lock, frame_len) & (model_symbols >= 0)
    use = (tracking_window(symbols, state, lock, frame_len) & np.isin(symbols, model_symbols[model_use])
           & (symbols < len(model_times)))
    j = symbols[use]
    if not len(j):
        return None, None, 0
    timing = (times[use] - model_times[j]) / sps
    turn = theta[use] - model_theta[j]
    phase = (turn - np.round(turn)) * 360
    return float(np.sqrt(np.mean(timing ** 2))), float(np.sqrt(np.mean(phase ** 2))), len(j)


def target4_channels(meta):
    """Channels of the scenario at the conditions of target 4."""
    build = registers.BUILDS[meta["build"]]
    try:
        scen = scenario.load(meta["scenario"], build["num_ch"], build["max_sps"])
    except (OSError, scenario.ScenarioError):
        return None
    return {number for number, ch in scen.channels.items()
            if ch.esn0 == TRACK_ESN0 and ch.blt_c == TRACK_BLT and scenario.timing_blt(ch) == TRACK_BLT
            and not any(event.channel == number and "esn0" in event.fields for event in scen.events)}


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
    failures = []
    try:
        track_table = read_track(args.dir)
    except ValueError as error:
        track_table = None
        failures.append(f"tracking probe trace unreadable: {error}")
    tracked = target4_channels(meta)
    if tracked is None:
        tracked = set()
        failures.append(f"scenario {meta['scenario']} unreadable, so target 4 channels are unknown")

    print(f"ber {args.dir}: scenario {meta['scenario']}, seed {meta['seed']}", flush=True)
    if track_table is None:
        print("no tracking probe trace (track.txt), so the RTL's phase and timing errors are not measured")
    print(f"{'':71}{'model':^19}{'RTL':^19}".rstrip())
    print(f"{'ch':>3} {'mod':>4} {'EsN0':>5} {'theory':>9} {'model SER':>10} {'loss dB':>7} "
          f"{'RTL SER':>9} {'lock sym':>8} {'RTL lock':>8} {'phase deg':>9} {'timing %':>8} "
          f"{'phase deg':>9} {'timing %':>8}")
    target4 = []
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
        rtl_phase = rtl_timing = track = track_lock = None
        offsets = (None, None)
        if track_table is not None and sessions:
            try:
                rtl_phase, rtl_timing, track_lock, track, offsets = rtl_tracking_errors(
                    track_table, number, truth, traces[f"carrier_{number}"], meta, info, order)
            except ValueError as error:
                failures.append(f"tracking probe: {error}")
        print(f"{number:>3} {MOD_NAMES[info['mod']]:>4} {info['esn0']:>5.1f} {expected:>9.2e} "
              f"{ser:>10.2e} {loss:>7} {rtl_text:>9} {str(lock):>8} {rtl_lock:>8} "
              f"{'-' if phase is None else f'{phase:.2f}':>9} "
              f"{'-' if timing is None else f'{100 * timing:.2f}':>8} "
              f"{'-' if rtl_phase is None else f'{rtl_phase:.2f}':>9} "
              f"{'-' if rtl_timing is None else f'{100 * rtl_timing:.2f}':>8}", flush=True)
        if lock is None:
            failures.append(f"ch {number}: model never locked")

        # Target 4 is judged on the RTL's figures
        if number in tracked:
            timing_difference, phase_difference, common = track_difference(
                track, track_lock, traces, number, lock, info["frame"],
                registers.sps_word(info["sps"]) / 2.0 ** 26)
            reasons = []
            if rtl_phase is None or rtl_timing is None:
                reasons.append("no RTL tracking figure (no trace, no lock or fewer than "
                               f"{TRACK_MINIMUM} symbols in the window)")
            else:
                if not rtl_phase < PHASE_LIMIT_DEG:
                    reasons.append(f"rms phase error {rtl_phase:.2f} degrees, limit {PHASE_LIMIT_DEG}")
                if not rtl_timing < TIMING_LIMIT:
                    reasons.append(f"rms timing error {100 * rtl_timing:.2f}%, limit {100 * TIMING_LIMIT:g}%")
            failures += [f"ch {number}: target 4: {reason}" for reason in reasons]
            target4.append((number, MOD_NAMES[info["mod"]], phase, rtl_phase, timing, rtl_timing,
                            offsets, common, phase_difference, timing_difference,
                            "FAIL" if reasons else "pass"))

    if target4:
        print(f"target 4: Es/N0 {TRACK_ESN0:g} dB, BLT {TRACK_BLT:g}, RTL rms phase error below "
              f"{PHASE_LIMIT_DEG:g} degrees and rms timing error below {100 * TIMING_LIMIT:g}% of a symbol")
        print("rms errors of the model and the RTL, the RTL's mean errors that the rms removes, and "
              "the rms difference of the RTL from the model over the symbols of both windows")
        print(f"{'ch':>3} {'mod':>4} {'model deg':>9} {'RTL deg':>8} {'model %':>8} {'RTL %':>7} "
              f"{'mean deg':>8} {'mean %':>7} {'common':>7} {'diff deg':>8} {'diff %':>7}  result")

        def figure(value, scale=1.0, width=8, digits=2):
            return f"{'-' if value is None else f'{scale * value:.{digits}f}':>{width}}"

        for (number, mod, phase, rtl_phase, timing, rtl_timing, offsets, common, phase_difference,
             timing_difference, result) in target4:
            print(f"{number:>3} {mod:>4} {figure(phase, width=9)} {figure(rtl_phase)} "
                  f"{figure(timing, 100)} {figure(rtl_timing, 100, 7)} {figure(offsets[0], digits=3)} "
                  f"{figure(offsets[1], 100, 7, 3)} {common:>7} "
                  f"{figure(phase_difference, digits=3)} {figure(timing_difference, 100, 7, 3)}  {result}",
                  flush=True)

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
