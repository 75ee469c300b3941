# Stimulus and expected output from a scenario

import argparse
import importlib
import json
import os
import sys
import time

import numpy as np

from . import frames, noise_reads, registers, schedule, scenario, wavegen
from .receiver import AGC_BLOCK, LOCK, MF_DELAY, decimated_time, run_session

APPLY_DELAY = 17
COUNT_READ_DELAY = 64
SLIP_READ_DELAY = 2000
OUT_COUNT_DELAY = 4000
AGC_READ_TOLERANCE = 8
# Bus cycles of a transfer, and of a write that starts a session with its 16-cycle hold
TRANSFER_CYCLES = 2
APPLY_CYCLES = 18
IRQ_SETTLE = 4
# Random stream of the samples of discarded extra beats, apart from every channel's
EXTRA_STREAM = 1000
# Model runs that may move an apply behind other channels' sessions
APPLY_WAIT_PASSES = 4


def event_counts(events):
    """Counts of the frame sync events that the channel counters and interrupts report."""
    kinds = [event[0] for event in events]
    return {"locks": kinds.count("lock"), "slips": kinds.count("slip"),
            "misses": kinds.count("miss"), "losses": kinds.count("unlock")}


def merge_checks(lines, extra, program):
    """Merge added APB lines into the program by cycle, and replay the bus to make
    sure that every session-starting write still starts in its own cycle."""
    applies = {id(c.transfer) for c in program.controls if c.kind != "disable"}
    keyed = []
    for index, line in enumerate(lines):
        transfer = program.transfers[index] if index < len(program.transfers) else None
        keyed.append((int(line.split()[0]), 0, index, line, transfer))
    for index, line in enumerate(extra):
        keyed.append((int(line.split()[0]), 1, index, line, None))
    keyed.sort(key=lambda item: item[:3])

    free = 0
    for cycle, _, _, line, transfer in keyed:
        if line.split()[1] == "IRQ":
            free = max(cycle, free + IRQ_SETTLE) + 1
            continue
        start = max(cycle, free)
        is_apply = transfer is not None and id(transfer) in applies
        if is_apply and start != cycle:
            raise ValueError(f"an added line moves the {transfer.note} write at cycle {cycle} "
                             f"to cycle {start}")
        free = start + (APPLY_CYCLES if is_apply else TRANSFER_CYCLES)
    return [item[3] for item in keyed]


def channel_sessions(number, beats, samples, controls, coef_sets, log, stages=3):
    """Run the model over every session of one channel."""
    controls = sorted((c for c in controls if c.channel == number), key=lambda c: c.access)
    sessions = []
    active = None
    index = 0
    while index < len(controls) or active is not None:
        if active is None:
            control = controls[index]
            index += 1
            if control.kind in ("enable", "restart", "commit"):
                start = int(np.searchsorted(beats, control.begins + APPLY_DELAY))
                active = {"start": start, "words": control.words, "access": control.begins}
            continue

        # find where the session ends and which commits it sees
        commits = []
        end = len(beats)
        ended_by = None
        stop_index = index
        while stop_index < len(controls):
            control = controls[stop_index]
            if control.kind == "commit":
                cfg = registers.decode_words(control.words, coef_sets, stages)
                commits.append((control.access, cfg, stop_index))
                stop_index += 1
                continue
            # a beat in the access cycle itself still belongs to the old session
            end = int(np.searchsorted(beats, control.begins, side="right"))
            ended_by = control.kind
            break

        cfg = registers.decode_words(active["words"], coef_sets, stages)
        start = active["start"]
        result = run_session(samples[start:end], beats[start:end], cfg,
                             [(c[0], c[1]) for c in commits])
        result.start = start
        if result.restart_beat is not None:
            result.stop = start + result.restart_beat
        elif result.stop_commit is not None:
            # a commit in SEARCH restarts the channel at its access cycle
            result.stop = int(np.searchsorted(beats, result.stop_commit[0], side="right"))
        else:
            result.stop = end
        result.ended_by = "commit" if result.stop_commit is not None else ended_by
        result.access = active["access"]
        sessions.append(result)
        log(f"  ch {number}: session from beat {start} (cycle {beats[start] if start < len(beats) else '-'}), "
            f"{len(result.outputs)} symbols released, lock at symbol {result.lock_symbol}")

        if result.stop_commit is not None:
            # the commit came while in SEARCH, so it restarted the channel
            commit_cycle = result.stop_commit[0]
            position = next(c[2] for c in commits if c[0] == commit_cycle)
            control = controls[position]
            if result.restart_beat is not None:
                # a committed SPS starts the new session at the switch beat, no beat discarded
                new_start = start + result.restart_beat
                access = int(beats[new_start]) if new_start < len(beats) else control.access
            else:
                new_start = int(np.searchsorted(beats, control.access + APPLY_DELAY))
                access = control.access
            active = {"start": new_start, "words": control.words, "access": access}
            index = position + 1
            continue
        active = None
        index = stop_index
    return sessions


def apply_waits(controls, sessions_of, log):
    """Start every apply by restart in the first cycle of its access phase that
    carries no other channel's switch beat of a session, and return the channels
    whose applies moved."""
    switches = {}
    for number, sessions in sessions_of.items():
        for previous, session in zip(sessions, sessions[1:]):
            if previous.restart_beat is not None:
                switches.setdefault(session.access, set()).add(number)
            elif previous.stop_commit is not None and previous.stop_commit[0] in switches:
                raise ValueError(f"ch {number}: a commit in SEARCH that waits for sessions is not modelled")
    moved = set()
    for control in controls:
        if control.kind not in ("enable", "restart"):
            continue
        start = control.access
        while switches.get(start, set()) - {control.channel}:
            start += 1
        start = None if start == control.access else start
        if start != control.start:
            control.start = start
            moved.add(control.channel)
            log(f"  ch {control.channel}: {control.kind} at cycle {control.access} starts in cycle "
                f"{control.begins}, after the sessions of other channels")
    return moved


def model_frames(truth, outputs, sessions):
    """Group released symbols into frames and align each to the truth."""
    rows = []
    previous = -1
    if not outputs:
        return rows
    sof = [o[6] for o in outputs]
    spans, lead = frames.split_frames(sof)
    for start, stop in spans:
        llrs = np.array([o[2:5] for o in outputs[start:stop]])
        mod = outputs[start][5]
        beat = outputs[start][-1]
        frame, score = frames.align(truth, llrs, mod, beat, previous)
        if frame >= 0:
            previous = frame
        rows.append((start, stop, frame, score))
    return rows


def write_slots(path, owner, channel_samples, channel_beats, seed):
    table = np.zeros((len(owner), 4), dtype=np.int64)
    table[:, 0] = owner >= 0
    table[:, 1] = np.where(owner >= 0, owner, 0)
    for number, (i, q) in channel_samples.items():
        cycles = channel_beats[number]
        table[cycles, 2] = i
        table[cycles, 3] = q

    # Fill the beats that the input rule discards with full-scale noise, so that one
    # taken by mistake shows in the channel's output
    extra = schedule.extra_beats(owner)
    noise = np.random.default_rng([int(seed), EXTRA_STREAM]).integers(-32768, 32768, (len(extra), 2))
    table[extra, 2:4] = noise
    np.savetxt(path, table, fmt="%d")


def agc_steps(result, beats, cycle):
    """AGC gains, in steps of 1/64, that a read at cycle may return: the gain of the
    block in progress, the one already computed for the next block, and the gain
    before them for a read close to a block boundary."""
    gains = result.trace["agc_gains"]
    taken = int(np.searchsorted(beats, cycle)) - result.start
    block = min(max(taken, 0) // AGC_BLOCK, len(gains) - 1)
    return [round(g * 64) for g in gains[max(block - 1, 0):block + 2]]


def lock_reads(scen, sessions_of, beats_of, symbol, every_session=False):
    """FREQ and STATUS reads of every channel once its first session, or each of its
    sessions, has passed the given symbol, logged for the checker, with the session,
    the cycle and the model's state and integrator of each."""
    lines, placed = [], {}
    for number in sorted(scen.channels):
        sessions = sessions_of[number]
        if not sessions:
            raise ValueError(f"--lock-read: ch {number} never starts a session")
        placed[number] = []
        for index, session in enumerate(sessions if every_session else sessions[:1]):
            front_beat = session.trace["front_beat"]
            output = symbol + MF_DELAY
            if output >= len(front_beat) or session.start + int(front_beat[output]) >= session.stop:
                raise ValueError(f"--lock-read: session {index} of ch {number} ends before symbol {symbol}")
            cycle = int(beats_of[number][session.start + int(front_beat[output])])
            for name in ("FREQ", "STATUS"):
                lines.append(f"{cycle} R {registers.channel_addr(number, name):04x} - ok")
            placed[number].append({"session": index, "symbol": symbol, "cycle": cycle,
                                   "model_state": int(session.trace["state"][output]),
                                   "model_freq": float(session.trace["carrier_int"][output])})
    return lines, placed


def main(argv=None):
    parser = argparse.ArgumentParser(description="Generate testbench stimulus and model output")
    parser.add_argument("--scen", required=True)
    parser.add_argument("--seed", type=int)
    parser.add_argument("--build", choices=("large", "small"), default="large")
    parser.add_argument("--out", required=True)
    parser.add_argument("--cycles", type=int)
    parser.add_argument("--port-counts", action="store_true",
                        help="read IN_ACCEPTED and IN_DISCARDED at the end and expect the model's counts")
    parser.add_argument("--agc-read", action="store_true",
                        help="read each channel's AGC_GAIN at the end and expect the model's gain "
                             f"within {AGC_READ_TOLERANCE} steps of 1/64")
    parser.add_argument("--restart-probe", action="store_true",
                        help="follow every restart write at once with a second restart, which must be "
                             "refused, and a CTRL read")
    parser.add_argument("--commit-probe", action="store_true",
                        help="follow every commit write at once with a shadow write and a second "
                             "commit, which must be refused while the commit is pending")
    parser.add_argument("--reset-at", type=int, action="append",
                        help="cycle of a 16-cycle global reset in mid-traffic, after which every "
                             "channel is configured and enabled again, once per reset. A reset at "
                             "or after the end of the scenario only ends the run, for the check modules")
    parser.add_argument("--drop-counts", action="store_true",
                        help="read DROP_FRAMES and DROP_SYMBOLS of every channel once the output "
                             "has drained, for the checker to compare with the output")
    parser.add_argument("--out-count", action="store_true",
                        help="read OUT_SYMBOLS once the output has drained and expect the beats "
                             "that the testbench saw")
    parser.add_argument("--checks", action="append", default=[],
                        help="module whose checks(run) returns APB lines to add, such as "
                             "dv.tests.counters")
    parser.add_argument("--slip-count", action="store_true",
                        help="read every channel's SLIPS at the end and expect the model's count")
    parser.add_argument("--lock-read", type=int, metavar="SYMBOL",
                        help="read FREQ and STATUS of every channel when its first session reaches "
                             "this symbol, for the checker to require LOCK")
    parser.add_argument("--every-session", action="store_true",
                        help="place the reads of --lock-read in every session of a channel, each of "
                             "which must reach the symbol")
    args = parser.parse_args(argv)
    began = time.time()

    def log(text):
        print(f"[gen {time.time() - began:6.1f}s] {text}", flush=True)

    info = registers.BUILDS[args.build]
    try:
        scen = scenario.load(args.scen, info["num_ch"], info["max_sps"])
    except (OSError, scenario.ScenarioError) as error:
        print(f"gen: {args.scen}: {error}", file=sys.stderr)
        return 2
    if args.cycles:
        scen.cycles = args.cycles
    seed = scen.seed if args.seed is None else args.seed
    os.makedirs(args.out, exist_ok=True)
    log(f"scenario {args.scen}: {len(scen.channels)} channels, {len(scen.events)} events, "
        f"{scen.cycles} cycles, seed {seed}, {args.build} build")

    # Bring the channels up again only after a reset that has traffic behind it
    resets = sorted(args.reset_at or [])
    traffic_resets = [cycle for cycle in resets if cycle < scen.cycles]
    traffic_reset = traffic_resets[-1] if traffic_resets else None

    # slots and register program
    owner = schedule.build(scen)
    program = registers.Program(scen, args.build, args.restart_probe, args.commit_probe,
                                traffic_resets or None)
    log(f"schedule built, {len(program.transfers)} APB transfers")
    extra_cycles = schedule.extra_beats(owner)
    if len(extra_cycles):
        log(f"{len(extra_cycles)} extra beats break the input rule, first in cycle {extra_cycles[0]}")

    # SLIPS expected per channel
    slip_counts = {}

    # waveforms and model, channel by channel
    channel_samples, channel_beats, truths = {}, {}, {}
    model_rows, meta_channels, traces = [], {}, {}
    final_gains = {}
    all_sessions = {}
    accepted = 0
    for number in sorted(scen.channels):
        beats = schedule.beat_cycles(owner, number)
        i, q, truth = wavegen.generate(scen, number, beats, seed)
        channel_samples[number] = (i, q)
        channel_beats[number] = beats
        truths[number] = truth
        all_sessions[number] = channel_sessions(number, beats, i.astype(float) + 1j * q.astype(float),
                                                program.controls, program.coef_sets, log, info["stages"])

    # run again every channel whose apply waits for other channels' sessions
    for _ in range(APPLY_WAIT_PASSES):
        try:
            moved = apply_waits(program.controls, all_sessions, log)
        except ValueError as error:
            print(f"gen: {error}", file=sys.stderr)
            return 2
        if not moved:
            break
        for number in moved:
            i, q = channel_samples[number]
            all_sessions[number] = channel_sessions(number, channel_beats[number],
                                                    i.astype(float) + 1j * q.astype(float),
                                                    program.controls, program.coef_sets, log,
                                                    info["stages"])
    else:
        print("gen: the applies that wait for sessions do not settle", file=sys.stderr)
        return 2

    for number in sorted(scen.channels):
        beats = channel_beats[number]
        truth = truths[number]
        sessions = all_sessions[number]
        # a reset clears the input counters, so only later sessions count
        first_beat = 0 if traffic_reset is None else int(np.searchsorted(beats, traffic_reset))
        accepted += sum(s.stop - s.start for s in sessions if s.start >= first_beat)
        if sessions and sessions[-1].ended_by is None:
            final_gains[number] = (sessions[-1], beats)

        outputs = []
        for index, result in enumerate(sessions):
            for row in result.outputs:
                outputs.append(row[:8] + (index, row[8] + result.start))
        aligned = model_frames(truth, outputs, sessions)
        frame_of = np.full(len(outputs), -1, dtype=np.int64)
        for start, stop, frame, _score in aligned:
            frame_of[start:stop] = frame
        for row, frame in zip(outputs, frame_of):
            model_rows.append((number,) + tuple(row[:9]) + (row[9], frame))

        errors = symbols = 0
        for start, stop, frame, _score in aligned:
            llrs = np.array([o[2:5] for o in outputs[start:stop]])
            if frame < 0:
                errors += stop - start
                symbols += stop - start
                continue
            e, n = frames.symbol_errors(truth, frame, llrs, outputs[start][5])
            errors += e
            symbols += n

        slip_counts[number] = sum(1 for s in sessions for e in s.events if e[0] == "slip")
        ch = scen.channels[number]
        lock = [(s.lock_symbol, int(beats[s.start + s.lock_beat]) if s.lock_beat is not None else None)
                for s in sessions]
        meta_channels[number] = {
            "mod": ch.mod, "sps": ch.sps, "rolloff": ch.rolloff, "esn0": ch.esn0,
            "cfo": ch.cfo, "sto": ch.sto, "frame": ch.frame, "uw": ch.uw,
            "sessions": [{"start_beat": s.start, "access": s.access, "lock_symbol": s.lock_symbol,
                          "lock_cycle": lc, "ended_by": s.ended_by, "counts": event_counts(s.events),
                          "events": [list(map(str, e)) for e in s.events[:200]],
                          "commits_applied": [list(map(int, c)) for c in s.commits_applied]}
                         for s, (_, lc) in zip(sessions, lock)],
            "model_frames": len(aligned),
            "model_unaligned": sum(1 for a in aligned if a[2] < 0),
            "model_symbols": symbols,
            "model_errors": errors,
        }
        for index, s in enumerate(sessions):
            key = f"{number}_{index}"
            traces[f"y_{key}"] = s.trace["y"]
            traces[f"time_{key}"] = s.start + decimated_time(s.trace["front_time"], s.trace["stages"],
                                                             s.trace["ratio"])
            traces[f"theta_{key}"] = s.trace["front_theta"]
            traces[f"state_{key}"] = s.trace["state"]
        traces[f"carrier_{number}"] = truth.carrier
        all_sessions[number] = sessions
        log(f"  ch {number}: {len(aligned)} model frames, {symbols} symbols, {errors} symbol errors")

    # stimulus files
    write_slots(os.path.join(args.out, "slots.txt"), owner, channel_samples, channel_beats, seed)
    lines = program.lines()
    port_counts = None
    if args.port_counts:
        # read the input counters once the last beat has passed the ingress
        counted = owner if traffic_reset is None else owner[traffic_reset + registers.RESET_LENGTH:]
        sent = int(np.sum(counted >= 0))
        port_counts = {"sent": sent, "accepted": accepted, "discarded": sent - accepted}
        cycle = max(len(owner), program.transfers[-1].cycle + registers.TRANSFER_GAP) + COUNT_READ_DELAY
        lines.append(f"{cycle} R {registers.ADDR_IN_ACCEPTED:04x} {accepted & 0xFFFFFFFF:08x} ok")
        lines.append(f"{cycle + registers.TRANSFER_GAP} R {registers.ADDR_IN_DISCARDED:04x} "
                     f"{(sent - accepted) & 0xFFFFFFFF:08x} ok")
        log(f"port counts: {sent} beats sent, {accepted} accepted, {sent - accepted} discarded, "
            f"read at cycle {cycle}")
    if args.slip_count:
        # the last unique word of the input has passed the frame sync long before these reads
        cycle = max(max(int(line.split()[0]) for line in lines) + registers.TRANSFER_GAP,
                    scen.cycles + SLIP_READ_DELAY)
        for number in sorted(scen.channels):
            lines.append(f"{cycle} R {registers.channel_addr(number, 'SLIPS'):04x} "
                         f"{slip_counts[number] & 0xFFFFFFFF:08x} ok")
            cycle += registers.TRANSFER_GAP
        log(f"SLIPS read for every channel, model counts {slip_counts}")
    if args.out_count:
        # the output drains long before this read, so no beat races it
        last = max(int(line.split()[0]) for line in lines)
        cycle = max(last, scen.cycles) + OUT_COUNT_DELAY
        lines.append(f"{cycle} R {registers.ADDR_OUT_SYMBOLS:04x} beats ok")
        log(f"OUT_SYMBOLS read at cycle {cycle}, expected equal to the output beats seen")
    extra = []
    lock_placed = {}
    if args.lock_read is not None:
        try:
            added, lock_placed = lock_reads(scen, all_sessions, channel_beats, args.lock_read,
                                            args.every_session)
        except ValueError as error:
            print(f"gen: {error}", file=sys.stderr)
            return 2
        extra += added
        for number, reads in lock_placed.items():
            meta_channels[number]["lock_read"] = reads
        unlocked = [(number, read["session"]) for number, reads in sorted(lock_placed.items())
                    for read in reads if read["model_state"] != LOCK]
        count = sum(len(reads) for reads in lock_placed.values())
        if args.every_session:
            names = [f"ch {number} session {session}" for number, session in unlocked]
            log(f"FREQ and STATUS of {len(lock_placed)} channels read at symbol {args.lock_read} of "
                f"each of {count} sessions, {len(unlocked)} of them not in LOCK in the model"
                + (f" ({', '.join(names)})" if names else ""))
        else:
            log(f"FREQ and STATUS of {len(lock_placed)} channels read at symbol {args.lock_read}, "
                f"{len(unlocked)} of them not in LOCK in the model"
                + (f" (ch {', '.join(str(number) for number, _ in unlocked)})" if unlocked else ""))
    if args.checks:
        run = {"scen": scen, "build": args.build, "program": program, "sessions": all_sessions,
               "beats": channel_beats, "truths": truths, "port_counts": port_counts,
               "last_line": max(int(line.split()[0]) for line in lines),
               "reset_at": resets[-1] if resets else None, "resets": resets,
               "seed": seed}
        for name in args.checks:
            try:
                added = importlib.import_module(name).checks(run)
            except (ImportError, ValueError) as error:
                print(f"gen: checks {name}: {error}", file=sys.stderr)
                return 2
            log(f"{name}: {len(added)} APB lines added")
            extra += added
    if args.checks or extra:
        try:
            lines = merge_checks(lines, extra, program)
        except ValueError as error:
            print(f"gen: {error}", file=sys.stderr)
            return 2
    if args.drop_counts:
        # the values depend on the output timing, so the checker compares them after the run
        cycle = max(int(line.split()[0]) for line in lines) + registers.TRANSFER_GAP
        cycle = max(cycle, scen.cycles + OUT_COUNT_DELAY)
        for number in sorted(scen.channels):
            for name in ("DROP_FRAMES", "DROP_SYMBOLS"):
                lines.append(f"{cycle} R {registers.channel_addr(number, name):04x} - ok")
                cycle += registers.TRANSFER_GAP
        log(f"DROP_FRAMES and DROP_SYMBOLS of {len(scen.channels)} channels read up to cycle {cycle}")
    if args.agc_read:
        # read before every change of the waveform alone, and once the input has stopped
        last = max(int(line.split()[0]) for line in lines)
        end = max(last, scen.cycles) + COUNT_READ_DELAY
        reads = [(event.cycle - COUNT_READ_DELAY, event.channel) for event in scen.events
                 if event.fields and set(event.fields) <= set(scenario.TX_FIELDS)]
        reads += [(end + registers.TRANSFER_GAP * index, number)
                  for index, number in enumerate(sorted(scen.channels))]
        for cycle, number in reads:
            if number not in final_gains:
                print(f"gen: --agc-read: ch {number} is not running at the end", file=sys.stderr)
                return 2
            result, beats = final_gains[number]
            steps = agc_steps(result, beats, cycle)
            low = (min(steps) - AGC_READ_TOLERANCE) & 0xFFFFFFFF
            high = (max(steps) + AGC_READ_TOLERANCE) & 0xFFFFFFFF
            lines.append(f"{cycle} R {registers.channel_addr(number, 'AGC_GAIN'):04x} {low:08x}:{high:08x} ok")
            log(f"AGC_GAIN of ch {number} read at cycle {cycle}, expected {min(steps)} to {max(steps)} "
                f"steps of 1/64, {AGC_READ_TOLERANCE} either way")
        lines.sort(key=lambda line: int(line.split()[0]))
    with open(os.path.join(args.out, "apb.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    log("wrote slots.txt and apb.txt")

    # Write the bounds of the NOISE reads, which the checker judges with the tracking probe
    reads_path = os.path.join(args.out, noise_reads.READS_FILE)
    if args.checks and run.get("noise_reads"):
        with open(reads_path, "w") as handle:
            json.dump(run["noise_reads"], handle, indent=1)
        log(f"wrote {noise_reads.READS_FILE} ({len(run['noise_reads'])} reads)")
    elif os.path.exists(reads_path):
        os.remove(reads_path)

    # model output and truth for the checker
    columns = ("ch", "cycle", "symbol", "llr0", "llr1", "llr2", "mod", "sof", "slip", "session",
               "beat", "tx_frame")
    table = np.array(model_rows, dtype=np.int64).reshape(-1, len(columns))
    np.savez_compressed(os.path.join(args.out, "model.npz"), columns=np.array(columns), table=table)
    truth_arrays = {}
    for number, truth in truths.items():
        for name in ("symbols", "orders", "centres", "frame_start", "frame_uw", "frame_len",
                     "frame_mod", "esn0", "jumps"):
            truth_arrays[f"{name}_{number}"] = getattr(truth, name)
        truth_arrays[f"beats_{number}"] = channel_beats[number]
    np.savez_compressed(os.path.join(args.out, "truth.npz"), **truth_arrays)
    np.savez_compressed(os.path.join(args.out, "traces.npz"), **traces)
    meta = {"scenario": os.path.abspath(args.scen), "seed": seed, "build": args.build,
            "cycles": scen.cycles, "port_counts": port_counts,
            "channels": {str(k): v for k, v in meta_channels.items()}}
    with open(os.path.join(args.out, "meta.json"), "w") as handle:
        json.dump(meta, handle, indent=1, default=lambda value: value.item())
    log(f"wrote model.npz ({len(table)} symbols), truth.npz, traces.npz, meta.json in {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
