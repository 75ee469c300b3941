#!/usr/bin/env python3
# Unit bypass runs against the acceptance tests

import argparse
import concurrent.futures
import importlib.util
import os
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
WORK = os.path.join("build", "bypass")
SNAPSHOT = os.path.join(WORK, "source")
FOLDERS = ("rtl", "dv", "scripts")
ACCEPTANCE = ("qpsk_sps4", "qpsk_sps37")
MAX_JOBS = 2
RUN_TIMEOUT = 7200

# Each bypass removes one function while the samples keep flowing. An edit is
# (file, old text, new text), and the old text must occur exactly once.
BYPASSES = [
    dict(
        name="ingress_agc",
        what="AGC gain held at its reset value",
        edits=[
            ("rtl/ingress/ipk_ingress.v",
             "assign gain_next = box_take ? gain_clamped : gain_stored;",
             "assign gain_next = gain_stored;"),
        ],
    ),
    dict(
        name="decimator",
        what="every halfband and anti-alias stage passes its centre sample unfiltered",
        edits=[
            ("rtl/decim/ipk_decim_stage.v",
             "out_sample_reg <= part_use_reg ? {filt_q, filt_i} : part_sample_reg;",
             "out_sample_reg <= part_sample_reg;"),
        ],
    ),
    dict(
        name="timing_interp",
        what="interpolator mu forced to 0, timing NCO still running",
        edits=[
            ("rtl/timing/ipk_timing_front.v",
             "f2_mu0_reg       <= ctx_tau[TNCO_FRAC_W-1-:MU_W];",
             "f2_mu0_reg       <= {MU_W{1'b0}};"),
            ("rtl/timing/ipk_timing_front.v",
             "f2_mu1_reg       <= tau1[TNCO_FRAC_W-1-:MU_W];",
             "f2_mu1_reg       <= {MU_W{1'b0}};"),
        ],
    ),
    dict(
        name="timing_loop",
        what="timing ring always written with T_nom",
        edits=[
            ("rtl/timing/ipk_timing_back.v",
             "tring_data_reg <= t_full[T_EXT_W+:TNCO_W];",
             "tring_data_reg <= b5_tnom_reg;"),
        ],
    ),
    dict(
        name="carrier_derotate",
        what="derotator angle forced to 0, carrier NCO still running",
        edits=[
            ("rtl/carrier/ipk_carrier_front.v",
             "angle0_reg <= s2_mid_first_reg ? s2_theta_reg : s2_theta_ontime_reg;",
             "angle0_reg <= {THETA_W{1'b0}};"),
            ("rtl/carrier/ipk_carrier_front.v",
             "angle1_reg <= s2_mid_first_reg ? s2_theta_ontime_reg : theta_half;",
             "angle1_reg <= {THETA_W{1'b0}};"),
        ],
    ),
    dict(
        name="carrier_loop",
        what="carrier ring always written with frequency 0, f_off steps still applied",
        edits=[
            ("rtl/carrier/ipk_carrier_back.v",
             "cring_wr_data  = freq_reg;",
             "cring_wr_data  = 24'd0;"),
        ],
    ),
    dict(
        name="matched_filter",
        what="only the centre tap summed",
        edits=[
            ("rtl/mfilt/ipk_rrc_rail.v",
             "m_sg_part[node*SUM_W+:SUM_W] = level2[2*node] + level2[2*node+1];",
             "m_sg_part[node*SUM_W+:SUM_W] = {SUM_W{1'b0}};"),
        ],
    ),
    dict(
        name="symbol_gain",
        what="symbol gain held at 0 (unity)",
        edits=[
            ("rtl/mfilt/ipk_symbol_gain.v",
             "wire signed [GAIN_W-1:0] gain_use = block_first ? gain_pending : gain_active;",
             "wire signed [GAIN_W-1:0] gain_use = {GAIN_W{1'b0}};"),
        ],
    ),
    dict(
        name="fsync_step",
        what="no phase and frequency step posted at VERIFY",
        edits=[
            ("rtl/fsync/ipk_frame_sync_release.v",
             "assign post15 = slot15_live && (post_verify || post_refine || post_lock || ev_loss);",
             "assign post15 = slot15_live && (post_refine || post_lock || ev_loss);"),
        ],
    ),
    dict(
        name="demapper_scale",
        what="LLR scale fixed at A = A_ref, sigma2 = A_ref^2",
        # Amplitude 512 * 2^4 and noise 512^2 / 2^6 in the frame sync formats
        edits=[
            ("rtl/ipk_demod.v",
             ".s_fs_amp      (fs_amp),",
             ".s_fs_amp      (16'd8192),"),
            ("rtl/ipk_demod.v",
             ".s_fs_noise    (fs_noise),",
             ".s_fs_noise    (16'd4096),"),
        ],
    ),
    dict(
        name="demapper_10db",
        what="LLR scale fixed at the 10 dB operating point of the acceptance tests",
        # Amplitude 488 and noise 512^2 / 11, the symbol gain's split at Es/N0 10 dB
        edits=[
            ("rtl/ipk_demod.v",
             ".s_fs_amp      (fs_amp),",
             ".s_fs_amp      (16'd7811),"),
            ("rtl/ipk_demod.v",
             ".s_fs_noise    (fs_noise),",
             ".s_fs_noise    (16'd372),"),
        ],
    ),
]

BASELINE = dict(name="baseline", what="no edit, the copy itself must pass", edits=[])

PRINT_LOCK = threading.Lock()


def say(text):
    with PRINT_LOCK:
        print(text, flush=True)


def acceptance_seeds():
    path = os.path.join(ROOT, "dv", "tests", "tests.py")
    spec = importlib.util.spec_from_file_location("bypass_test_list", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    seeds = {test["name"]: test["seed"] for test in module.TESTS}
    missing = [name for name in ACCEPTANCE if name not in seeds]
    if missing:
        raise SystemExit(f"bypass: {', '.join(missing)} not in dv/tests/tests.py")
    return [(name, seeds[name]) for name in ACCEPTANCE]


def take_snapshot():
    # Copy the tree once, so that every bypass and the baseline see the same
    # sources even while the working tree changes under the run
    snapshot = os.path.join(ROOT, SNAPSHOT)
    shutil.rmtree(snapshot, ignore_errors=True)
    for folder in FOLDERS:
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(snapshot, folder),
                        ignore=shutil.ignore_patterns("__pycache__"))


def make_copy(entry):
    """Copy the snapshot to the bypass folder and apply the edits; return a
    problem string, or None when every edit applied."""
    work = os.path.join(ROOT, WORK, entry["name"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, SNAPSHOT), work)

    for path, old, new in entry["edits"]:
        target = os.path.join(work, path)
        try:
            with open(target, encoding="ascii") as handle:
                text = handle.read()
        except OSError:
            return f"{path} missing"
        found = text.count(old)
        if found != 1:
            return f"{path}: old text found {found} times"
        with open(target, "w", encoding="ascii") as handle:
            handle.write(text.replace(old, new))
    return None


def run_test(entry, test, seed):
    """Run one acceptance test in the copy; return (outcome, note)."""
    work = os.path.join(ROOT, WORK, entry["name"])
    log_path = os.path.join(work, f"{test}.log")
    command = [sys.executable, "dv/run.py", "sim", "--build", "large",
               "--test", test, "--seed", str(seed)]
    say(f"bypass {entry['name']}: {test} seed {seed}")
    start = time.time()
    lines = []
    with open(log_path, "w") as log:
        try:
            process = subprocess.Popen(command, cwd=work, stdout=subprocess.PIPE,
                                       stderr=subprocess.STDOUT, text=True)
        except OSError as error:
            return "error", f"cannot start run.py: {error}"
        timer = threading.Timer(RUN_TIMEOUT, process.kill)
        timer.start()
        try:
            for line in process.stdout:
                log.write(line)
                lines.append(line.rstrip())
                # Echo the runner's own progress, not the simulator chatter
                if line.startswith(("build ", "test ", "  gen", "  tb:", "  check", "  x-check")):
                    say(f"  {entry['name']}: {line.rstrip()}")
            process.wait()
        finally:
            timed_out = not timer.is_alive()
            timer.cancel()

    elapsed = time.time() - start
    verdict = next((line for line in reversed(lines) if line.startswith("test ")), "")
    note = verdict[verdict.find("(") + 1:verdict.rfind(")")] if "(" in verdict else ""
    if timed_out:
        return "error", f"run.py killed after {RUN_TIMEOUT} s"
    if any(line.startswith("build large failed") or " failed, see build/tb_large" in line
           for line in lines):
        return "no build", "build failed"
    if process.returncode == 0 and ": PASS in " in verdict:
        return "pass", f"{elapsed:.0f} s"
    # The stimulus and model do not depend on the RTL, so their failure proves nothing
    if "gen exited" in note:
        return "error", note
    if ": FAIL in " in verdict:
        return "fail", first_reason(lines) or note
    return "error", f"run.py exited with {process.returncode}, no verdict"


def first_reason(lines):
    """Pick the first check failure or simulator error out of the log, else None."""
    for index, line in enumerate(lines):
        if line.strip() == "FAIL" and index + 1 < len(lines):
            return lines[index + 1].strip()
    for line in lines:
        if "%Error" in line or "%Fatal" in line:
            return line.strip()[:120]
    return None


def run_entry(entry, tests):
    problem = make_copy(entry)
    if problem:
        say(f"bypass {entry['name']}: broken, {problem}")
        return {"name": entry["name"], "broken": problem, "results": {}}
    results = {}
    for test, seed in tests:
        outcome, note = run_test(entry, test, seed)
        results[test] = (outcome, note)
        say(f"bypass {entry['name']}: {test} {outcome} ({note})")
        # A copy that does not build will not build for the second test
        if outcome == "no build":
            break
    return {"name": entry["name"], "broken": None, "results": results}


def verdict_of(row, tests):
    if row["broken"]:
        return "broken"
    outcomes = [row["results"].get(test, ("not run", ""))[0] for test, _ in tests]
    if "no build" in outcomes:
        return "does not build"
    if "error" in outcomes or "not run" in outcomes:
        return "error"
    if row["name"] == BASELINE["name"]:
        return "clean" if all(o == "pass" for o in outcomes) else "baseline fails"
    return "detected" if "fail" in outcomes else "GAP"


def print_table(rows, tests):
    say("")
    names = [test for test, _ in tests]
    say(f"{'bypass':<18} " + " ".join(f"{name:<11}" for name in names) + f" {'verdict':<15} note")
    say("-" * 100)
    for row in rows:
        cells = []
        notes = []
        for name in names:
            outcome, note = row["results"].get(name, ("-", ""))
            cells.append(f"{outcome:<11}")
            if outcome == "fail" and note:
                notes.append(f"{name}: {note}")
        if row["broken"]:
            notes.append(row["broken"])
        say(f"{row['name']:<18} " + " ".join(cells) + f" {verdict_of(row, tests):<15} {'; '.join(notes)}")
    say("-" * 100)


def run(args):
    tests = acceptance_seeds()
    every = [BASELINE] + BYPASSES
    if args.only:
        wanted = args.only.split(",")
        unknown = [name for name in wanted if name not in {entry["name"] for entry in every}]
        if unknown:
            say(f"bypass: unknown name {', '.join(unknown)}")
            return 2
        chosen = [entry for entry in every if entry["name"] in wanted]
    else:
        chosen = every
    jobs = max(1, min(args.jobs, MAX_JOBS))
    say(f"bypass: {len(chosen)} runs, {jobs} at a time, tests "
        + ", ".join(f"{test} seed {seed}" for test, seed in tests))

    os.makedirs(os.path.join(ROOT, WORK), exist_ok=True)
    take_snapshot()
    if not any(entry is BASELINE for entry in chosen):
        say("bypass: baseline not in this run, detections assume the unmodified copy passes")
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        rows = list(pool.map(lambda entry: run_entry(entry, tests), chosen))
    print_table(rows, tests)

    # The copy must pass unmodified, or no bypass result means anything
    baseline = next((row for row in rows if row["name"] == BASELINE["name"]), None)
    baseline_ok = baseline is None or verdict_of(baseline, tests) == "clean"
    if not baseline_ok:
        say("bypass: the unmodified copy does not pass, so no bypass counts as detected")
    bypass_rows = [row for row in rows if row["name"] != BASELINE["name"]]
    detected = sum(baseline_ok and verdict_of(row, tests) == "detected" for row in bypass_rows)
    say(f"{detected} passed, {len(bypass_rows) - detected} failed")
    return 0 if baseline_ok and detected == len(bypass_rows) else 1


def main():
    parser = argparse.ArgumentParser(description="Bypass units in a copy and run the acceptance tests.")
    commands = parser.add_subparsers(dest="command", required=True)
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--only", default="", help="comma-separated bypass names, baseline included")
    run_parser.add_argument("--jobs", type=int, default=1, help=f"bypasses run at once, at most {MAX_JOBS}")
    commands.add_parser("list")
    args = parser.parse_args()
    if args.command == "list":
        for entry in [BASELINE] + BYPASSES:
            say(f"{entry['name']:<18} {entry['what']}")
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
