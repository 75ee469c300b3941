# Acquisition trials

import argparse
import math
import sys
import time
from multiprocessing import Pool

import numpy as np

from . import frames, loops, receiver, registers, scenario, schedule, wavegen
from .receiver import MF_DELAY, PHASE_TRACK, POST_DELAY, run_session

LOCK_LIMIT = 3000
HIT_FRACTION = 0.95
MAX_JOBS = 2
FRAMES_AFTER_LOCK = 20
SLIPPING_PER_100 = 1
SLOT_PERIOD = 2
MODULATIONS = {"bpsk": 0, "qpsk": 1, "8psk": 2}
POINT_NAMES = ("search hit", "after VERIFY", "after refinement", "phase tracking")
PERCENTILES = (50, 90, 99)


def trial_cfo(index, trials, cfo_max):
    if trials == 1:
        return 0.0
    return -cfo_max + 2 * cfo_max * index / (trials - 1)


def trial_config(settings):
    ch = scenario.Channel(number=0, mod=MODULATIONS[settings.mod], sps=settings.sps, rolloff=settings.rolloff,
                          uw=settings.uw, frame=settings.frame)
    words = registers.channel_words(ch, 0)

    # replace the acquisition fields under study
    acq = words["ACQ"]
    if settings.fll_loop is not None:
        field = registers.encode_gain(settings.fll_loop / loops.FLL_SLOPE[2 ** (MODULATIONS[settings.mod] + 1)])
        acq = (acq & ~0xFFFF) | field
    if settings.t_boost is not None:
        acq = (acq & ~(7 << 16)) | (settings.t_boost << 16)
    if settings.c_boost is not None:
        acq = (acq & ~(7 << 20)) | (settings.c_boost << 20)
    words["ACQ"] = acq
    thresh = words["THRESH"]
    if settings.search_th is not None:
        thresh = (thresh & ~0xFF) | settings.search_th
    if settings.verify_th is not None:
        thresh = (thresh & ~0xFF00) | (settings.verify_th << 8)
    words["THRESH"] = thresh

    coef_sets = {index: [0] * 17 for index in range(4)}
    coef_sets[0] = registers.rrc_taps(ch.rolloff)
    return words, registers.decode_words(words, coef_sets)


def run_trial(job):
    index, seed, cfo, settings = job

    _words, cfg = trial_config(settings)
    if settings.fll_start is not None:
        receiver.FLL_START[cfg.mod_order] = settings.fll_start

    # run on for the stated number of frames after a lock at the deadline
    symbols = settings.limit + max(settings.frames_after, cfg.miss_limit + 1) * settings.frame
    cycles = int(SLOT_PERIOD * settings.sps * (1 + 1e-6 * abs(settings.sto)) * symbols) + 4096
    text = (f"seed {seed}\ncycles {cycles}\n"
            f"ch 0 mod={settings.mod} sps={settings.sps} rolloff={settings.rolloff:.2f} cfo={cfo:+.6f} sto={settings.sto}ppm "
            f"esn0={settings.esn0} level={settings.level} uw={settings.uw} frame={settings.frame} "
            f"slots=1/{SLOT_PERIOD}\n")
    scen = scenario.parse(text)
    beats = schedule.beat_cycles(schedule.build(scen), 0)
    i, q, truth = wavegen.generate(scen, 0, beats, seed)
    result = run_session(i.astype(float) + 1j * q.astype(float), beats, cfg)
    hits = sum(1 for event in result.events if event[0] == "hit")
    lost = any(event[0] == "unlock" for event in result.events)
    slips = sum(1 for event in result.events if event[0] == "slip")
    restarts = sum(1 for event in result.events if event[0] == "restart_word")
    shifts = (sum(1 for event in result.events if event[0] == "move"),
              sum(1 for event in result.events if event[0] == "false_jump"))
    return (index, seed, cfo, result.lock_symbol, hits, lost, slips, frequency_errors(result, cfo), restarts,
            unaligned_frames(result.outputs, truth), shifts)


def unaligned_frames(outputs, truth):
    """Released frames that match no transmitted frame, and all released frames."""
    if not outputs:
        return 0, 0
    sof = [row[6] for row in outputs]
    llrs = np.array([row[2:5] for row in outputs])
    spans, _before = frames.split_frames(sof)
    bad = 0
    previous = -1
    for start, stop in spans:
        frame, _score = frames.align(truth, llrs[start:stop], outputs[start][5], outputs[start][8], previous)
        if frame < 0:
            bad += 1
        else:
            previous = frame
    return bad, len(spans)


def frequency_errors(result, cfo):
    """Carrier frequency error in cycles per symbol, f_off at the front plus the
    back's integrator less the true offset, at the search hit that led to the first
    lock, just after the VERIFY step, just after the first refinement step and where
    phase tracking starts, each before any loss of that lock."""
    if result.lock_symbol is None:
        return None
    trace = result.trace
    offset, integrator, mode = trace["front_offset"], trace["carrier_int"], trace["mode"]

    def error_at(symbol):
        q = symbol + MF_DELAY
        if symbol < 0 or q >= len(integrator):
            return None
        return offset[symbol] + integrator[q] - cfo

    # the last hit before the first lock, and the end of that lock
    lock = result.lock_symbol
    hit = max(event[1] for event in result.events if event[0] == "hit" and event[1] < lock)
    ends = [event[1] for event in result.events if event[0] == "unlock" and event[1] > lock]
    stop = min(ends) if ends else len(mode) - MF_DELAY
    verify = error_at(lock + POST_DELAY)
    refines = [event[1] for event in result.events if event[0] == "refine" and lock < event[1] < stop]
    refine = error_at(refines[0] + POST_DELAY) if refines else None

    # the first symbol in phase tracking
    tracking = None
    for q in range(lock + MF_DELAY, min(stop + MF_DELAY, len(mode))):
        if mode[q] == PHASE_TRACK:
            tracking = error_at(q - MF_DELAY)
            break
    return error_at(hit), verify, refine, tracking


def locked(row, limit):
    lock, lost = row[3], row[5]
    return lock is not None and lock <= limit and not lost


def parse_args(argv):
    parser = argparse.ArgumentParser(description="Unique-word acquisition trials in the model")
    parser.add_argument("--trials", type=int, default=100)
    parser.add_argument("--seed", type=int, default=1, help="seed of the first trial, then one up per trial")
    parser.add_argument("--sets", type=int, default=1,
                        help="sets of TRIALS trials, each spanning the offsets, from seeds SEED, SEED + TRIALS, ...")
    parser.add_argument("--mod", choices=sorted(MODULATIONS), default="qpsk")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--esn0", type=float, default=6.0)
    parser.add_argument("--cfo-max", type=float, default=0.05, help="largest offset, fraction of the symbol rate")
    parser.add_argument("--sps", type=float, default=4.0)
    parser.add_argument("--rolloff", type=float, default=0.20)
    parser.add_argument("--sto", type=float, default=200.0, help="symbol clock offset in ppm")
    parser.add_argument("--level", type=float, default=-20.0, help="input rms in dBFS, noise included")
    parser.add_argument("--limit", type=int, default=LOCK_LIMIT, help="lock deadline in symbols")
    parser.add_argument("--frame", type=int, default=256)
    parser.add_argument("--uw", type=int, default=32)
    parser.add_argument("--frames-after", type=int, default=FRAMES_AFTER_LOCK,
                        help="frames run after a lock at the deadline, for slips and losses of lock")
    parser.add_argument("--fll-loop", type=float, help="FLL loop gain per symbol, FLL_GAIN times the slope of the modulation")
    parser.add_argument("--fll-start", type=int,
                        help="acquired outputs on which the frequency loop waits, instead of the specification's")
    parser.add_argument("--t-boost", type=int)
    parser.add_argument("--c-boost", type=int)
    parser.add_argument("--search-th", type=int)
    parser.add_argument("--verify-th", type=int)
    args = parser.parse_args(argv)
    if args.trials < 1 or args.sets < 1:
        parser.error("--trials and --sets must be at least 1")
    if not 1 <= args.jobs <= MAX_JOBS:
        parser.error(f"--jobs must be 1 to {MAX_JOBS}")
    if args.fll_start is not None and args.fll_start < 0:
        parser.error("--fll-start must not be negative")
    return args


def run(args, log=print):
    words, cfg = trial_config(args)
    log(f"acq: {args.sets} x {args.trials} trials from seed {args.seed}, {args.mod.upper()}, Es/N0 {args.esn0} dB, "
        f"cfo -{args.cfo_max} to +{args.cfo_max}, sps {args.sps}, sto {args.sto} ppm, level {args.level} dBFS")
    log(f"acq: FRAME 0x{words['FRAME']:08x} ACQ 0x{words['ACQ']:08x} THRESH 0x{words['THRESH']:08x} "
        f"(FLL loop gain {cfg.fll_gain * loops.FLL_SLOPE[cfg.mod_order]:.3e}, T_BOOST {cfg.t_boost}, "
        f"C_BOOST {cfg.c_boost}), lock by symbol {args.limit}")
    if args.fll_start is not None:
        log(f"acq: frequency loop starts {args.fll_start} outputs after the acquired mark")
    jobs = [(index, args.seed + index, trial_cfo(index % args.trials, args.trials, args.cfo_max), args)
            for index in range(args.sets * args.trials)]
    began = time.time()
    results = []

    # run the trials, at most two processes
    if args.jobs > 1:
        with Pool(args.jobs) as pool:
            iterator = pool.imap_unordered(run_trial, jobs)
            for row in iterator:
                results.append(row)
                report(row, args.limit, len(results), len(jobs), began, log)
    else:
        for job in jobs:
            row = run_trial(job)
            results.append(row)
            report(row, args.limit, len(results), len(jobs), began, log)
    return sorted(results)


def describe(row):
    _index, seed, cfo, lock, hits, lost, slips, errors, restarts, (bad, released), _shifts = row
    refined = "-" if errors is None or errors[2] is None else f"{errors[2]:+.5f}"
    return (f"seed {seed:>6} cfo {cfo:+.4f} lock {'-' if lock is None else lock:>5} "
            f"search hits {hits:>2} error after refinement {refined:>8} "
            f"slips {slips:>2} restart words {restarts:>2} "
            f"unaligned frames {bad:>2} of {released:>2}{' lost lock' if lost else ''}")


def report(row, limit, done, total, began, log):
    verdict = "ok" if locked(row, limit) else "MISS"
    log(f"  [{done:>3}/{total} {time.time() - began:6.1f}s] {describe(row)} {verdict}")


def summarize(results, limit, log=print):
    good = [row[3] for row in results if locked(row, limit)]
    misses = [row for row in results if not locked(row, limit)]
    log(f"acq: {len(good)} of {len(results)} trials locked by symbol {limit} and held lock")
    if good:
        log(f"acq: lock symbol median {int(np.median(good))}, 90th percentile "
            f"{int(np.percentile(good, 90))}, worst {max(good)}")
    slipping = [row for row in results if row[3] is not None and row[6] > 0]
    losing = [row for row in results if row[3] is not None and row[3] <= limit and row[5]]
    log(f"acq: {len(slipping)} trials slip after lock, {len(losing)} lose lock after a lock in time, "
        f"{sum(1 for row in results if row[8])} restart the refinement")
    unaligned = [row for row in results if row[9][0]]
    log(f"acq: {len(unaligned)} trials release frames that match no transmitted frame, "
        f"{sum(row[9][0] for row in unaligned)} frames of {sum(row[9][1] for row in results)}")
    for row in unaligned:
        log(f"acq: unaligned {describe(row)}")
    moves = sum(row[10][0] for row in results)
    jumps = sum(row[10][1] for row in results)
    log(f"acq: {moves} moves of the frame timing in {sum(1 for row in results if row[10][0])} trials, "
        f"{jumps} uncounted jumps in {sum(1 for row in results if row[10][1])} trials")
    for row in misses:
        log(f"acq: miss {describe(row)}")
    for row in slipping:
        log(f"acq: slip {describe(row)}")
    return len(good), misses, slipping, losing


def frequency_budget(results, log=print):
    """Spread of the magnitude of the carrier frequency error at each step, over the
    trials that reached it."""
    log("acq: carrier frequency error, cycles per symbol, over the trials that reach the step")
    for point, name in enumerate(POINT_NAMES):
        values = [abs(row[7][point]) for row in results if row[7] is not None and row[7][point] is not None]
        if not values:
            log(f"acq:   {name:<16} no trial")
            continue
        spread = " ".join(f"p{level} {np.percentile(values, level):.5f}" for level in PERCENTILES)
        log(f"acq:   {name:<16} {len(values):>4} trials  {spread}  largest {max(values):.5f}")


def main(argv=None):
    args = parse_args(argv)
    results = run(args)
    failed = False

    # judge every set of trials on its own
    for first in range(0, len(results), args.trials):
        rows = results[first:first + args.trials]
        if args.sets > 1:
            print(f"acq: set from seed {rows[0][1]}")
        good, _misses, slipping, losing = summarize(rows, args.limit)
        needed = math.ceil(HIT_FRACTION * len(rows))
        slip_bound = SLIPPING_PER_100 * len(rows) // 100
        if good < needed:
            print(f"FAIL: {good} of {len(rows)} locked, {needed} needed")
            failed = True
        if len(slipping) > slip_bound:
            print(f"FAIL: {len(slipping)} trials slip after lock, at most {slip_bound} allowed")
            failed = True
        if losing:
            print(f"FAIL: {len(losing)} trials lose lock after a lock in time")
            failed = True
    frequency_budget(results)
    if not failed:
        print(f"PASS: every set has {math.ceil(HIT_FRACTION * args.trials)} of {args.trials} locked, "
              f"at most {SLIPPING_PER_100 * args.trials // 100} slipping, none losing lock")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
