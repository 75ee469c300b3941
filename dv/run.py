#!/usr/bin/env python3
# Demodulator test runner

import argparse
import collections
import concurrent.futures
import glob
import hashlib
import json
import multiprocessing
import os
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv", "tests"))

import tests as test_list  # noqa: E402

TESTS_BY_NAME = {test["name"]: test for test in test_list.TESTS}

BUILDS = {
    "large": {"NUM_CH": 64, "MAX_SPS": 32},
    "small": {"NUM_CH": 8, "MAX_SPS": 16},
}
RTL_ARGS = ["dv/lint/waivers.vlt", "-f", "rtl/ipk.f", "-f", "rtl/ipk_macros.f"]
VERILATOR_ARGS = [
    "--binary", "--timing", "--assert", "-j", "2",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "--top-module", "tb_top",
]
# Split the instrumented functions, or gcc takes some twenty minutes on the largest ones
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", "--output-split-cfuncs", "500"]
BUILD_TIMEOUT = 3600
UNIT_TIMEOUT = 1800
# Exit code of scripts/unit.sh when only the run from random initial state fails
RANDOM_STATE_FAILED = 3
STEP_TIMEOUT = 3600
SIM_TIMEOUT = 1800
# The target 2 scenarios run about 31 million cycles
BER_SIM_TIMEOUT = 4 * 3600
CASES = os.path.join("dv", "tests", "cases")
# Bound into every testbench. It writes track.txt only when given +track, as
# make ber and the tests with track=True do.
TRACK_PROBE = "dv/tb/probe/tb_track_probe.sv"

# Initial state of the main run, and of the X check reruns. All zeros against
# all ones catches every single-bit dependence that two random states can miss.
MAIN_INIT = ("random", "+verilator+rand+reset+2", "+verilator+seed+1")
XCHECK_INITS = (("zeros", "+verilator+rand+reset+0"), ("ones", "+verilator+rand+reset+1"))

# Watchdog settings, in cycles and frames
BUDGET_MARGIN = 200000
QUIET_FRAMES = 3
QUIET_MARGIN = 2000


class StepFailed(Exception):
    """A failed step. Its items name each failure as a known-issue mark lists it,
    and a step without items is one failure named by its message."""

    def __init__(self, message, items=None):
        super().__init__(message)
        self.items = list(items) if items else [message]


# Register names of APB mismatches, by address and by offset in a channel's block
GLOBAL_REGISTERS = {0x0000: "ID", 0x0004: "BUILD", 0x0008: "IRQ_STATUS", 0x000C: "IRQ_ENABLE",
                    0x0010: "IN_ACCEPTED", 0x0014: "IN_DISCARDED", 0x0018: "OUT_SYMBOLS",
                    0x001C: "IRQ_CHANNELS0", 0x0020: "IRQ_CHANNELS1"}
CHANNEL_BASE = 0x2000
CHANNEL_STRIDE = 0x80
CHANNEL_REGISTERS = {0x00: "CTRL", 0x04: "MODE", 0x08: "SPS", 0x0C: "FRAME", 0x10: "UW0", 0x14: "UW1",
                     0x18: "TLOOP", 0x1C: "CLOOP", 0x20: "ACQ", 0x24: "AGC", 0x28: "THRESH",
                     0x40: "STATUS", 0x44: "FREQ", 0x48: "NOISE", 0x4C: "AGC_GAIN", 0x50: "DROP_FRAMES",
                     0x54: "DROP_SYMBOLS", 0x58: "SLIPS", 0x5C: "UW_MISSES", 0x60: "LOSSES",
                     0x64: "SYMBOLS_OUT", 0x68: "CH_IRQ_STATUS", 0x6C: "CH_IRQ_ENABLE"}


# Collect line and branch coverage in a separate build and test tree. The large
# build is left out because its instrumented model takes far longer to compile.
COVERAGE = False
COVERAGE_BUILDS = ("small",)
# Lines of a test run in a worker process, printed as one block when it ends
BUFFER = None
# Synthesized netlist that replaces the RTL in make gate, the platform's models
# of the combinational cells, a two-state model of the one flip-flop cell and
# the macro models
NETLIST = None
CELL_MODELS = ("asap7sc7p5t_AO_RVT_TT_201020.v", "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
               "asap7sc7p5t_OA_RVT_TT_201020.v", "asap7sc7p5t_SIMPLE_RVT_TT_201020.v")
FLOP_MODEL = "dv/gate/asap7_dff.v"
MACRO_MODELS = ("rtl/macros/fakeregfile_64x64.v", "rtl/macros/fakeregfile_128x64.v")
# Yosys replaces every cell instance of the netlist with its gates before
# Verilator reads it, because the time of Verilator's inlining grows steeply
# with the number of instances. Yosys cannot parse the models' timing blocks,
# and their primitive tables serve only the flip-flop cells, so both are taken
# out first. The units stay modules, as the netlist keeps them.
GATE_DIR = os.path.join("build", "gate")
GATE_FLAT_TIMEOUT = 3600
# The netlist's ipk_demod has its parameters folded in, so the testbench's
# parameter override finds nothing to set there. DFG optimization is turned off
# because its time grows steeply with the depth of a chain of cells. The model
# is compiled without optimization, because gcc spends most of the build on
# the generated gate code otherwise.
GATE_ARGS = ["-Wno-PINNOTFOUND", "-fno-dfg"]
GATE_MAKE_ARGS = ["OPT_FAST=-O0", "OPT_SLOW=-O0"]
# The small build's netlist holds some 380,000 cells, which Verilator takes far
# longer to build and run than the RTL
GATE_BUILD_TIMEOUT = 4 * 3600
GATE_SIM_TIMEOUT = 4 * 3600


def say(text):
    if BUFFER is not None:
        BUFFER.append(text)
    else:
        print(text, flush=True)


def covered(build=None):
    return COVERAGE and (build is None or build in COVERAGE_BUILDS)


def build_root(build=None):
    if NETLIST:
        return GATE_DIR
    return os.path.join("build", "cov") if covered(build) else "build"


def run_logged(command, log_path, timeout, echo=True):
    """Run a command from the repository root, copy its output to a log and
    optionally to the console, and return its exit code (124 on time-out)."""
    with open(log_path, "w") as log:
        try:
            process = subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE,
                                       stderr=subprocess.STDOUT, text=True)
        except OSError as error:
            log.write(f"cannot start {command[0]}: {error}\n")
            say(f"    cannot start {command[0]}: {error}")
            return 127

        # Kill the command at the time-out even when it prints nothing
        timer = threading.Timer(timeout, process.kill)
        timer.start()
        try:
            for line in process.stdout:
                log.write(line)
                # Keep the simulator's closing report in the log only
                if echo and not line.startswith("- "):
                    say("    " + line.rstrip())
            process.wait()
        finally:
            timed_out = not timer.is_alive()
            timer.cancel()
        if timed_out:
            log.write(f"time-out after {timeout} s\n")
            say(f"    time-out after {timeout} s")
            return 124
    return process.returncode


def tail(path, lines=20):
    try:
        with open(path) as handle:
            return handle.readlines()[-lines:]
    except OSError:
        return []


# File lists

def expand_file_list(args):
    """Return every source file named by Verilator arguments, -f lists and
    include directories followed."""
    files = []
    index = 0
    while index < len(args):
        arg = args[index]
        if arg == "-f":
            index += 1
            list_path = os.path.join(ROOT, args[index])
            files.append(list_path)
            with open(list_path) as handle:
                words = []
                for line in handle:
                    line = line.split("//")[0].strip()
                    if line:
                        words.extend(line.split())
            files.extend(expand_file_list(words))
        elif arg.startswith("+incdir+"):
            include_dir = os.path.join(ROOT, arg[len("+incdir+"):])
            files.extend(sorted(glob.glob(os.path.join(include_dir, "*.vh"))))
            files.extend(sorted(glob.glob(os.path.join(include_dir, "*.svh"))))
        elif not arg.startswith("-") and not arg.startswith("+"):
            files.append(os.path.join(ROOT, arg))
        index += 1
    return files


def tb_sources():
    sva = sorted(glob.glob("dv/sva/*.sv", root_dir=ROOT))
    tb = sorted(glob.glob("dv/tb/*.sv", root_dir=ROOT))
    if NETLIST:
        return gate_sources() + tb
    return RTL_ARGS + sva + tb + [TRACK_PROBE]


def gate_sources():
    """Return the flattened netlist and the macro models. The bound checkers of
    dv/sva look at RTL signals that the netlist does not keep, so they are left
    out."""
    return [flatten_netlist()] + list(MACRO_MODELS)


def flatten_netlist():
    """Write the netlist with its cells replaced by gates unless its inputs are
    unchanged, and return its path from the repository root."""
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        raise StepFailed("FLOW_HOME is not set, so the cell models cannot be found")
    cell_dir = os.path.join(flow_home, "platforms", "asap7", "verilog", "stdcell")
    cells = [os.path.join(cell_dir, name) for name in CELL_MODELS]
    inputs = [NETLIST] + cells + [os.path.join(ROOT, path) for path in (FLOP_MODEL,) + MACRO_MODELS]
    digest = hashlib.sha256()
    for path in inputs:
        if not os.path.exists(path):
            raise StepFailed(f"missing {path}")
        with open(path, "rb") as handle:
            digest.update(path.encode() + b"\0" + handle.read())
    os.makedirs(os.path.join(ROOT, GATE_DIR), exist_ok=True)
    flat = os.path.join(GATE_DIR, "netlist_flat.v")
    stamp_path = os.path.join(ROOT, GATE_DIR, "netlist_flat.stamp")
    if os.path.exists(os.path.join(ROOT, flat)) and os.path.exists(stamp_path):
        with open(stamp_path) as handle:
            if handle.read().strip() == digest.hexdigest():
                say("flatten: up to date")
                return flat
    if os.path.exists(stamp_path):
        os.remove(stamp_path)

    # Take the timing blocks and primitive tables out of the cell models
    models = os.path.join(GATE_DIR, "cell_models.v")
    with open(os.path.join(ROOT, models), "w") as out:
        for path in cells:
            with open(path) as handle:
                text = handle.read()
            text = re.sub(r"\bspecify\b.*?\bendspecify\b", "", text, flags=re.S)
            text = re.sub(r"^primitive\b.*?^endprimitive\b", "", text, flags=re.S | re.M)
            out.write(text)

    # Flatten the cells, and fail if any is left
    script = "; ".join([
        f"read_verilog {models} {FLOP_MODEL}",
        "read_verilog -lib " + " ".join(MACRO_MODELS),
        f"read_verilog {os.path.relpath(NETLIST, ROOT)}",
        "hierarchy -check -top ipk_demod",
        "proc",
        "flatten -noscopeinfo",
        "hierarchy -top ipk_demod",
        "opt_clean -purge",
        "select -assert-none t:*_ASAP7_75t_R",
        f"tee -o {os.path.join(GATE_DIR, 'netlist_flat.stat')} stat",
        f"write_verilog -noattr {flat}",
    ])
    say("flatten: yosys, cells into gates")
    start = time.time()
    log_path = os.path.join(ROOT, GATE_DIR, "flatten.log")
    code = run_logged(["yosys", "-q", "-p", script], log_path, GATE_FLAT_TIMEOUT, echo=False)
    if code != 0 or not os.path.exists(os.path.join(ROOT, flat)):
        for line in tail(log_path):
            say("    " + line.rstrip())
        raise StepFailed(f"flattening the netlist failed, see {os.path.relpath(log_path, ROOT)}")
    with open(stamp_path, "w") as handle:
        handle.write(digest.hexdigest() + "\n")
    say(f"flatten: done in {time.time() - start:.0f} s")
    return flat


# Testbench build

BUILT = {}


def build_tb(build):
    """Verilate tb_top for one build unless its sources and options are unchanged.
    A failed build is not retried within one run."""
    if build not in BUILT:
        try:
            BUILT[build] = (verilate(build), None)
        except StepFailed as error:
            BUILT[build] = (None, str(error))
    binary, error = BUILT[build]
    if error:
        raise StepFailed(error)
    return binary


def verilate(build):
    params = BUILDS[build]
    out_dir = os.path.join(build_root(build), f"tb_{build}")
    label = f"{build} netlist" if NETLIST else build
    os.makedirs(os.path.join(ROOT, out_dir), exist_ok=True)
    # Verilate the netlist apart from the C++ build, so that Verilator's memory
    # is freed before gcc starts
    if NETLIST:
        base_args = [arg for arg in VERILATOR_ARGS if arg != "--binary"] + ["--cc", "--exe", "--main"]
    else:
        base_args = VERILATOR_ARGS
    command = (["verilator"] + base_args + (COVERAGE_ARGS if covered(build) else [])
               + (GATE_ARGS if NETLIST else [])
               + [f"-G{name}={value}" for name, value in params.items()]
               + tb_sources()
               + ["-Mdir", os.path.join(out_dir, "obj"), "-o", "tb_top"])

    digest = hashlib.sha256(" ".join(command + (GATE_MAKE_ARGS if NETLIST else [])).encode())
    for path in expand_file_list(tb_sources()):
        try:
            with open(path, "rb") as handle:
                digest.update(path.encode() + b"\0" + handle.read())
        except OSError:
            raise StepFailed(f"missing source {os.path.relpath(path, ROOT)}")
    stamp_path = os.path.join(ROOT, out_dir, "stamp")
    binary = os.path.join(ROOT, out_dir, "obj", "tb_top")
    if os.path.exists(binary) and os.path.exists(stamp_path):
        with open(stamp_path) as handle:
            if handle.read().strip() == digest.hexdigest():
                say(f"build {label}: up to date")
                return binary

    say(f"build {label}: verilating tb_top")
    if os.path.exists(stamp_path):
        os.remove(stamp_path)
    start = time.time()
    log_path = os.path.join(ROOT, out_dir, "build.log")
    code = run_logged(command, log_path, GATE_BUILD_TIMEOUT if NETLIST else BUILD_TIMEOUT, echo=False)
    if code == 0 and NETLIST:
        say(f"build {label}: verilated in {time.time() - start:.0f} s, compiling")
        log_path = os.path.join(ROOT, out_dir, "make.log")
        code = run_logged(["make", "-C", os.path.join(out_dir, "obj"), "-f", "Vtb_top.mk", "-j", "2"]
                          + GATE_MAKE_ARGS, log_path, GATE_BUILD_TIMEOUT, echo=False)
    if code != 0 or not os.path.exists(binary):
        for line in tail(log_path):
            say("    " + line.rstrip())
        raise StepFailed(f"build {label} failed, see {os.path.relpath(log_path, ROOT)}")
    with open(stamp_path, "w") as handle:
        handle.write(digest.hexdigest() + "\n")
    say(f"build {label}: done in {time.time() - start:.0f} s")
    return binary


# One top-level test

def find_test(name):
    for test in test_list.TESTS:
        if test["name"] == name:
            return dict(test)
    scen = os.path.join("scen", name + ".txt")
    if os.path.exists(os.path.join(ROOT, CASES, scen)):
        return {"name": name, "scen": scen, "seed": 1, "tready": "always"}
    return None


def scenario_path(scen):
    if os.path.exists(os.path.join(ROOT, scen)):
        return scen
    return os.path.join(CASES, scen)


def count_lines(path):
    with open(path) as handle:
        return sum(1 for _ in handle)


def last_apb_cycle(path):
    last = 0
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if words and not words[0].startswith("#"):
                last = max(last, int(words[0]))
    return last


def python_step(label, module_args, test_dir, timeout=STEP_TIMEOUT):
    log_path = os.path.join(ROOT, test_dir, label + ".log")
    say(f"  {label}: python3 -m {' '.join(module_args)}")
    code = run_logged([sys.executable, "-m"] + module_args, log_path, timeout)
    if code != 0:
        raise StepFailed(f"{label} exited with {code}, see {os.path.relpath(log_path, ROOT)}")


def output_watchdog(test_dir, slots_path):
    """Derive the first expected output cycle and the longest allowed output
    gap from the generator's meta.json and the slot use of each channel.
    Without meta.json the gap check is off."""
    meta_path = os.path.join(ROOT, test_dir, "meta.json")
    if not os.path.exists(meta_path):
        return -1, 0
    with open(meta_path) as handle:
        channels = json.load(handle).get("channels", {})
    beats = {}
    cycles = 0
    with open(slots_path) as handle:
        for line in handle:
            cycles += 1
            words = line.split()
            if words and words[0] == "1":
                beats[words[1]] = beats.get(words[1], 0) + 1
    quiet = 0
    for ch, info in channels.items():
        if beats.get(ch):
            frame_cycles = info["frame"] * info["sps"] * cycles / beats[ch]
            quiet = max(quiet, int(QUIET_FRAMES * frame_cycles) + QUIET_MARGIN)

    # count from the model's first output beat, and allow the longest gap between
    # its beats, since the carrier handover withholds frames after each lock
    first_output = -1
    model_path = os.path.join(ROOT, test_dir, "model.npz")
    if os.path.exists(model_path):
        import numpy as np
        model = np.load(model_path)
        columns = [str(name) for name in model["columns"]]
        out_cycles = np.sort(model["table"][:, columns.index("cycle")])
        if len(out_cycles):
            first_output = int(out_cycles[0])
            if len(out_cycles) > 1:
                quiet = max(quiet, int(np.max(np.diff(out_cycles))) + QUIET_MARGIN)
    return first_output, quiet


def register_name(address):
    if address >= CHANNEL_BASE:
        channel, offset = divmod(address - CHANNEL_BASE, CHANNEL_STRIDE)
        return f"ch {channel} {CHANNEL_REGISTERS.get(offset, f'offset {offset:02x}')}"
    return GLOBAL_REGISTERS.get(address, f"{address:04x}")


def apb_failure(text):
    """Name an APB mismatch by its register, without the apb.txt line and cycle,
    which move whenever a generator adds a transfer."""
    text = re.sub(r"^apb: line \d+ cycle \d+:? ", "", text)
    access = re.match(r"(read|write) ([0-9a-f]{4})\b", text)
    if access:
        text = f"{access[1]} {register_name(int(access[2], 16))}" + text[access.end():]
    return "tb: " + text


def simulator_failure(line):
    """Message of a %Error or %Fatal line, without the time and source position."""
    text = re.sub(r"^.*?%(Error|Fatal): ", "", line.strip())
    return "tb: " + re.sub(r"^[\w./-]+:\d+: ", "", text)


def simulate(binary, test, test_dir, init, log_name, track=False):
    """Run tb_top on a test directory and return its output signature and its APB
    mismatches. Mismatches end a run only with keep_going unset, and any other
    failure raises."""
    slots = os.path.join(ROOT, test_dir, "slots.txt")
    apb = os.path.join(ROOT, test_dir, "apb.txt")
    for path in (slots, apb):
        if not os.path.exists(path):
            raise StepFailed(f"missing {os.path.relpath(path, ROOT)}")
    stimulus_cycles = max(count_lines(slots), last_apb_cycle(apb))
    budget = test.get("budget", 2 * stimulus_cycles + BUDGET_MARGIN)
    first_output, quiet = output_watchdog(test_dir, slots)
    command = [binary, f"+dir={test_dir}", f"+seed={test['seed']}",
               f"+tready={test.get('tready', 'always')}", f"+cycles={budget}",
               f"+quiet={test.get('quiet', quiet)}", f"+first_output={first_output}"] + list(init[1:])
    if "reset_at" in test:
        resets = test["reset_at"] if isinstance(test["reset_at"], list) else [test["reset_at"]]
        command.append("+reset_at=" + ",".join(str(cycle) for cycle in resets))
    if test.get("keep_going"):
        command.append("+apb_keep_going")
    if "stall" in test:
        command.append("+stalls=" + ",".join(f"{first}-{end}" for first, end in test["stall"]))
    if track:
        command.append("+track=" + os.path.join(ROOT, test_dir, "track.txt"))
    if covered(test["build"]):
        command.append("+verilator+coverage+file+" + os.path.join(ROOT, test_dir, f"coverage_{init[0]}.dat"))
    log_path = os.path.join(ROOT, test_dir, log_name)
    where = os.path.relpath(log_path, ROOT)
    say(f"  tb: {stimulus_cycles} stimulus cycles, budget {budget}, {init[0]} initial state")
    start = time.time()
    code = run_logged(command, log_path, test.get("sim_timeout", SIM_TIMEOUT))
    with open(log_path) as handle:
        lines = handle.read().splitlines()

    # Sort the log into mismatches, simulator errors and the closing line
    mismatches = [apb_failure(line[len("MISMATCH "):]) for line in lines if line.startswith("MISMATCH ")]
    errors = [line for line in lines if "%Error" in line or "%Fatal" in line]
    closing = [line for line in lines if line.startswith(("TB PASS", "TB FAIL"))]
    expected_closing = f"TB FAIL: {len(mismatches)} APB mismatches" if mismatches else "TB PASS"
    if code != 0 or errors or closing != [expected_closing]:
        if errors:
            item = simulator_failure(errors[0])
        elif code == 124:
            item = "tb: time-out"
        elif closing:
            item = f"tb: closing line '{closing[-1]}' with {len(mismatches)} mismatches listed"
        else:
            item = f"tb: exit {code} without a closing line"
        raise StepFailed(f"testbench failed (exit {code}), see {where}", mismatches + [item])
    signatures = [line.split()[-1] for line in lines if line.startswith("tb_top: output signature")]
    if not signatures:
        raise StepFailed(f"no output signature in {where}")
    say(f"  tb: done in {time.time() - start:.0f} s, {len(mismatches)} APB mismatches")
    return signatures[-1], mismatches


def check_failures(log_path):
    """Failures that dv.model.check lists after its FAIL line."""
    items = []
    listing = False
    with open(log_path) as handle:
        for line in handle:
            if line.rstrip() == "FAIL":
                listing = True
            elif listing and line.startswith("  "):
                items.append("check: " + line.strip())
    return items


def model_check(test, test_dir):
    try:
        python_step("check", ["dv.model.check", "--dir", test_dir] + test.get("check_args", []), test_dir)
    except StepFailed as error:
        raise StepFailed(str(error), check_failures(os.path.join(ROOT, test_dir, "check.log")))


def known_failures(test):
    """Failures that the test's known-issue mark lists, or None when the test has no
    mark or runs at another build or seed than the one the mark was taken at."""
    if "known_issue" not in test:
        return None
    listed = TESTS_BY_NAME.get(test["name"], {})
    if (test["build"], test["seed"]) != (listed.get("build"), listed.get("seed")):
        say(f"  known issue: not applied, its failures were listed at build {listed.get('build')} "
            f"seed {listed.get('seed')}")
        return None
    return list(test.get("known_failures", []))


def judge(test, listed, failures, stopped):
    """Result of a run from its failures and the test's known-issue mark. XFAIL needs
    every listed failure, each as often as listed, and no other failure."""
    if listed is None:
        return ("FAIL", stopped or "; ".join(failures)) if failures else ("PASS", "")
    if not listed:
        return "FAIL", "the known issue lists no failure"
    seen = collections.Counter(failures)
    unlisted = list((seen - collections.Counter(listed)).elements())
    missing = list((collections.Counter(listed) - seen).elements())
    for item in listed:
        say(f"  known issue: {'seen' if item in seen else 'NOT seen'}: {item}")
    for item in unlisted:
        say(f"  known issue: not listed: {item}")
    if stopped:
        return "FAIL", f"{stopped}, and the steps after it did not run"
    if unlisted:
        return "FAIL", "not listed as known: " + "; ".join(unlisted)
    if missing:
        return "XPASS", "listed as known and not seen: " + "; ".join(missing)
    return "XFAIL", test["known_issue"]


def run_test(test, build, seed, ber=False):
    """Generate, simulate and check one test, and judge it against its known-issue
    mark; return (result, reason, seconds). A test with a mark that applies runs
    with keep_going, so that every step runs and every failure is listed."""
    test = dict(test, build=build, seed=seed)
    tag = f"{test['name']}_{build}_s{seed}"
    test_dir = os.path.join(build_root(build), "tests", tag)
    say(f"test {tag}")
    start = time.time()
    listed = known_failures(test)
    if listed is not None:
        test["keep_going"] = True
    failures = []
    stopped = None
    try:
        run_steps(test, build, seed, ber, test_dir, failures)
    except StepFailed as error:
        failures += error.items
        stopped = str(error)
    except Exception as error:  # noqa: BLE001
        stopped = f"runner error: {error!r}"
        failures.append(stopped)
    result, reason = judge(test, listed, failures, stopped)
    elapsed = time.time() - start
    say(f"test {tag}: {result} in {elapsed:.0f} s{(' (' + reason + ')') if reason else ''}")
    return result, reason, elapsed


def run_steps(test, build, seed, ber, test_dir, failures):
    """Run the steps of one test. A failed step raises, or with keep_going adds its
    failures to the list when the steps after it can still run."""

    def attempt(action, *args):
        try:
            return action(*args)
        except StepFailed as error:
            if not test.get("keep_going"):
                raise
            failures.extend(error.items)
            say(f"  failed: {error}")
            return None

    shutil.rmtree(os.path.join(ROOT, test_dir), ignore_errors=True)
    os.makedirs(os.path.join(ROOT, test_dir))

    # Stimulus
    if "scen" in test:
        scen = scenario_path(test["scen"])
        if not os.path.exists(os.path.join(ROOT, scen)):
            raise StepFailed(f"missing scenario {scen}")
        python_step("gen", ["dv.model.gen", "--scen", scen, "--seed", str(seed),
                            "--build", build, "--out", test_dir] + test.get("gen_args", []),
                    test_dir)
    elif "program" in test:
        python_step("program", [test["program"], "--build", build, "--seed", str(seed),
                                "--out", test_dir], test_dir)
    else:
        case_dir = os.path.join(ROOT, CASES, test["case"])
        for name in ("slots.txt", "apb.txt"):
            source = os.path.join(case_dir, name)
            per_build = os.path.join(case_dir, name.replace(".txt", f"_{build}.txt"))
            if os.path.exists(per_build):
                source = per_build
            if not os.path.exists(source):
                raise StepFailed(f"missing {os.path.relpath(source, ROOT)}")
            shutil.copy(source, os.path.join(ROOT, test_dir, name))

    # Simulation, repeated from all-zero and all-one initial state for an X check
    track = ber or bool(test.get("track"))
    binary = build_tb(build)
    signature, mismatches = simulate(binary, test, test_dir, MAIN_INIT, "tb.log", track=track)
    for item in mismatches:
        say(f"  {item}")
    failures.extend(mismatches)
    if test.get("xcheck"):
        attempt(xcheck, binary, test, test_dir, signature, mismatches)

    # Comparison, with the error rate report run even when the comparison fails
    if "scen" in test:
        try:
            attempt(model_check, test, test_dir)
        finally:
            if ber or "ber_args" in test:
                attempt(python_step, "ber", ["dv.model.ber", "--dir", test_dir] + test.get("ber_args", []),
                        test_dir)
    else:
        attempt(beat_count, test, test_dir)

    # Same channel alone, which must give the same output beats
    if "alone" in test:
        attempt(isolation, test, build, seed, test_dir)


def beat_count(test, test_dir):
    beats = count_lines(os.path.join(ROOT, test_dir, "out.txt"))
    expected = test.get("out_beats", 0)
    if beats != expected:
        raise StepFailed(f"{beats} output beats, expected {expected}")
    say(f"  check: {beats} output beats as expected")


def xcheck(binary, test, test_dir, signature, mismatches):
    out_path = os.path.join(ROOT, test_dir, "out.txt")
    main_out = os.path.join(ROOT, test_dir, "out_random.txt")
    os.replace(out_path, main_out)
    try:
        with open(main_out) as handle:
            expected_out = handle.read()
        for init in XCHECK_INITS:
            other, other_mismatches = simulate(binary, test, test_dir, init, f"tb_{init[0]}.log")
            if other != signature:
                raise StepFailed(f"outputs from the {init[0]} initial state differ from the random one")
            if other_mismatches != mismatches:
                raise StepFailed(f"APB mismatches from the {init[0]} initial state differ from the "
                                 f"random one")
            with open(out_path) as handle:
                if handle.read() != expected_out:
                    raise StepFailed(f"out.txt from the {init[0]} initial state differs from out_random.txt")
    finally:
        os.replace(main_out, out_path)
    say("  x-check: same outputs from random, all-zero and all-one initial state")


def isolation(test, build, seed, test_dir):
    alone = {key: value for key, value in test.items()
             if key not in ("alone", "known_issue", "known_failures")}
    alone.update(name=test["name"] + "_alone", scen=test["alone"])
    if "alone_gen_args" in test:
        alone["gen_args"] = test["alone_gen_args"]
    result, reason, _ = run_test(alone, build, seed)
    if result != "PASS":
        raise StepFailed(f"run alone failed: {reason}")
    alone_dir = os.path.join(build_root(build), "tests", f"{alone['name']}_{build}_s{seed}")
    session_args = ["--session", str(test["session"])] if "session" in test else []
    if test.get("whole"):
        session_args.append("--whole")
    if "alone_channel" in test:
        session_args += ["--alone-channel", str(test["alone_channel"])]
    if "channels" not in test:
        python_step("isolation", ["dv.isolation", "--channel", str(test["channel"])]
                    + session_args + [test_dir, alone_dir], test_dir)

    # Compare every listed channel before reporting the ones that differ
    differ = []
    for number in test.get("channels", []):
        try:
            python_step(f"isolation_ch{number}", ["dv.isolation", "--channel", str(number)]
                        + session_args + [test_dir, alone_dir], test_dir)
        except StepFailed:
            differ.append(number)
    if differ:
        raise StepFailed(f"isolation failed for ch {', '.join(map(str, differ))}, see "
                         f"{os.path.relpath(os.path.join(ROOT, test_dir), ROOT)}/isolation_ch*.log")


# Unit tests

def unit_names():
    names = []
    for unit_dir in sorted(glob.glob(os.path.join(ROOT, "dv", "unit", "*", ""))):
        name = os.path.basename(os.path.dirname(unit_dir))
        if os.path.exists(os.path.join(unit_dir, f"tb_{name}.sv")):
            names.append(name)
    return names


def run_unit(name):
    say(f"unit {name}")
    unit_dir = os.path.join(ROOT, build_root(), "unit", name)
    os.makedirs(unit_dir, exist_ok=True)
    start = time.time()
    log_path = os.path.join(unit_dir, "unit.log")
    if COVERAGE:
        os.environ["IPK_COVERAGE"] = "1"
    code = run_logged(["bash", "scripts/unit.sh", name], log_path, UNIT_TIMEOUT)
    result = "PASS" if code == 0 else "FAIL"
    reason = "" if code == 0 else f"unit.sh exited with {code}"
    if code == RANDOM_STATE_FAILED:
        reason = "fails or differs from random initial state"
    issue = test_list.UNIT_KNOWN_ISSUES.get(name)
    if issue and code == RANDOM_STATE_FAILED:
        result, reason = "XFAIL", issue
    elif issue and code == 0:
        result, reason = "XPASS", "listed as known issue: " + issue
    elapsed = time.time() - start
    say(f"unit {name}: {result} in {elapsed:.0f} s")
    return result, reason, elapsed


# Commands

def print_summary(rows):
    say("")
    say(f"{'test':<24} {'build':<6} {'seed':>5} {'result':<6} {'time':>7}  note")
    say("-" * 78)
    for name, build, seed, result, elapsed, note in rows:
        say(f"{name:<24} {build:<6} {seed:>5} {result:<6} {elapsed:>6.0f}s  {note}")
    counts = {}
    for row in rows:
        counts[row[3]] = counts.get(row[3], 0) + 1
    say("-" * 78)
    say(", ".join(f"{count} {result}" for result, count in sorted(counts.items())))
    say(f"{counts.get('PASS', 0)} passed, {counts.get('XFAIL', 0)} failed as listed in the known issues, "
        f"{counts.get('FAIL', 0)} failed, {counts.get('XPASS', 0)} passed although listed as failing")


def run_job(job):
    """Run one unit or top-level test in a worker and return its row and printed lines."""
    global BUFFER
    BUFFER = []
    kind, item = job
    if kind == "unit":
        result, reason, elapsed = run_unit(item)
        row = (f"unit/{item}", "-", "-", result, elapsed, reason)
    else:
        result, reason, elapsed = run_test(item, item["build"], item["seed"])
        row = (item["name"], item["build"], item["seed"], result, elapsed, reason)
    lines, BUFFER = BUFFER, None
    return row, lines


def command_test(args):
    global COVERAGE
    COVERAGE = args.coverage
    units = unit_names()
    tests = [test for test in test_list.TESTS if test.get("ci")]
    say(f"make test: {len(units)} unit tests, {len(tests)} top-level tests, {args.jobs} at a time"
        + (", with coverage" if COVERAGE else ""))

    # Build each testbench once before the workers start, both builds at once
    builds = sorted({test["build"] for test in tests})
    with concurrent.futures.ThreadPoolExecutor(len(builds)) as pool:
        list(pool.map(build_tb_noraise, builds))

    # Run every job in a worker; the summary keeps the list order
    jobs = [("unit", name) for name in units] + [("test", test) for test in tests]
    rows = [None] * len(jobs)
    context = concurrent.futures.ProcessPoolExecutor(
        args.jobs, mp_context=multiprocessing.get_context("fork"))
    with context as pool:
        futures = {pool.submit(run_job, job): index for index, job in enumerate(jobs)}
        for future in concurrent.futures.as_completed(futures):
            row, lines = future.result()
            for line in lines:
                say(line)
            rows[futures[future]] = row

    print_summary(rows)
    if COVERAGE:
        results = {row[0]: row[3] for row in rows}
        write_manifest(units, [test for test in tests if results.get(test["name"]) != "XFAIL"],
                       [test["name"] for test in tests if results.get(test["name"]) == "XFAIL"])
    # An XPASS fails too, so that the mark of a failure that went away is removed
    return 1 if any(row[3] in ("FAIL", "XPASS") for row in rows) else 0


def write_manifest(units, tests, failing):
    """List the coverage data that make coverage must read, the main run of each test at least.
    A test that failed as a known issue is listed as left out, because only passing runs
    count towards coverage."""
    paths = [f"# left out, failed as a known issue: {name}" for name in failing]
    for name in units:
        for init in ("zeros", "random"):
            paths.append(os.path.join(build_root(), "unit", name, f"coverage_{init}.dat"))
    for test in tests:
        if not covered(test["build"]):
            continue
        tag = f"{test['name']}_{test['build']}_s{test['seed']}"
        paths.append(os.path.join(build_root(), "tests", tag, "coverage_random.dat"))
        for extra in sorted(glob.glob(os.path.join(ROOT, build_root(), "tests", tag + "*", "coverage_*.dat"))):
            extra = os.path.relpath(extra, ROOT)
            if extra not in paths:
                paths.append(extra)
    with open(os.path.join(ROOT, build_root(), "manifest.txt"), "w") as handle:
        handle.write("\n".join(paths) + "\n")
    say(f"coverage: {len(paths)} data files listed in {os.path.join(build_root(), 'manifest.txt')}")


def build_tb_noraise(build):
    try:
        build_tb(build)
    except StepFailed as error:
        say(f"build {build}: {error}")


def command_sim(args):
    test = find_test(args.test)
    if test is None:
        say(f"sim: no test or scenario named {args.test}")
        return 1
    if args.keep_going:
        test["keep_going"] = True
    result, _, _ = run_test(test, args.build, args.seed)
    return 0 if result in ("PASS", "XFAIL") else 1


def command_ber(args):
    scen = scenario_path(args.scen)
    name = "ber_" + os.path.splitext(os.path.basename(scen))[0]
    test = {"name": name, "scen": scen, "tready": "always", "sim_timeout": BER_SIM_TIMEOUT}
    result, _, _ = run_test(test, args.build, args.seed, ber=True)
    return 0 if result == "PASS" else 1


def command_gate(args):
    global NETLIST
    NETLIST = os.path.abspath(args.netlist)
    if not os.path.exists(NETLIST):
        say(f"gate: no netlist at {args.netlist}")
        return 1
    test = find_test(args.test)
    if test is None:
        say(f"gate: no test or scenario named {args.test}")
        return 1
    if test.get("build", "small") != "small":
        say(f"gate: {args.test} is a test of the {test['build']} build, and the netlist is the small build")
        return 1
    say(f"gate: {os.path.relpath(NETLIST, ROOT)} in place of the RTL, bound checkers left out")
    test["sim_timeout"] = GATE_SIM_TIMEOUT
    result, _, _ = run_test(test, "small", args.seed)
    return 0 if result in ("PASS", "XFAIL") else 1


def main():
    parser = argparse.ArgumentParser(description="Build and run the demodulator tests.")
    commands = parser.add_subparsers(dest="command", required=True)
    test = commands.add_parser("test", help="run the CI list")
    test.add_argument("--jobs", type=int, default=1, help="tests run at once")
    test.add_argument("--coverage", action="store_true",
                      help="build with line and branch coverage under build/cov")
    sim = commands.add_parser("sim", help="run one test")
    sim.add_argument("--build", choices=sorted(BUILDS), default="large")
    sim.add_argument("--test", required=True)
    sim.add_argument("--seed", type=int, default=1)
    sim.add_argument("--keep-going", action="store_true",
                     help="run every check after an APB mismatch or a failed check, list every "
                          "failure and fail at the end, instead of stopping at the first")
    ber = commands.add_parser("ber", help="run a scenario and measure error rates")
    ber.add_argument("--build", choices=sorted(BUILDS), default="large")
    ber.add_argument("--scen", required=True)
    ber.add_argument("--seed", type=int, default=1)
    gate = commands.add_parser("gate", help="run one test of the small build on its synthesized netlist")
    gate.add_argument("--netlist", required=True)
    gate.add_argument("--test", required=True)
    gate.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    handlers = {"test": command_test, "sim": command_sim, "ber": command_ber, "gate": command_gate}
    sys.exit(handlers[args.command](args))


if __name__ == "__main__":
    main()
