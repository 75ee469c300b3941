#!/usr/bin/env python3
# Netlist reset check from unknown state in Icarus

import argparse
import fnmatch
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TOP = "ipk_demod"
CELL_MODELS = ("asap7sc7p5t_AO_RVT_TT_201020.v", "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
               "asap7sc7p5t_OA_RVT_TT_201020.v", "asap7sc7p5t_SEQ_RVT_TT_220101.v",
               "asap7sc7p5t_SIMPLE_RVT_TT_201020.v")
MACRO_MODELS = ("rtl/macros/fakeregfile_64x64.v", "rtl/macros/fakeregfile_128x64.v")
# Flip-flop cells by their output pin. Any other sequential cell stops the check.
FLOP_PINS = ((re.compile(r"^DFF[HL]QNx"), "QN"), (re.compile(r"^DFF[HL]Qx"), "Q"))
SEQUENTIAL_CELLS = re.compile(r"^(DFF|ASYNC_DFF|SDF|DHL|DLL|ICG)")
SIM_TIMEOUT = 1800
UNNAMED = re.compile(r"_\d+_")
SEQUENTIAL_LINE = re.compile(r"^\s*(DFF|ASYNC_DFF|SDF|DHL|DLL|ICG)\w*\s")

MODULE_RE = re.compile(r"^module\s+(\\\S+|\w+)\s*\(")
INSTANCE_RE = re.compile(r"^\s*(\\\S+|\w+)\s+(\\\S+|\w+)\s*\($")


def fail(text):
    print(f"xreset: FAIL, {text}", flush=True)
    sys.exit(1)


def read_patterns(path):
    """Return the glob patterns of the name list, failing on any line that is
    not a comment, blank or one pattern."""
    patterns = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            if not re.fullmatch(r"[A-Za-z0-9_*?]+", text):
                fail(f"cannot parse line {number} of {os.path.relpath(path, ROOT)}: {text!r}")
            patterns.append(text)
    if not patterns:
        fail(f"no pattern in {os.path.relpath(path, ROOT)}")
    return patterns


def read_netlist(path):
    """Return {module: [(cell type, instance name)]} of a structural netlist,
    failing when a flip-flop cell of the text is not among the instances read."""
    modules = {}
    current = None
    cell_lines = 0
    with open(path) as handle:
        for line in handle:
            if SEQUENTIAL_LINE.match(line):
                cell_lines += 1
            match = MODULE_RE.match(line)
            if match:
                current = match.group(1)
                modules[current] = []
                continue
            if line.startswith("endmodule"):
                current = None
                continue
            if current is None:
                continue
            match = INSTANCE_RE.match(line)
            if match and match.group(1) not in ("module", "input", "output", "wire", "assign"):
                modules[current].append((match.group(1), match.group(2)))
    read = sum(1 for cells in modules.values() for cell, _ in cells if SEQUENTIAL_CELLS.match(cell))
    if read != cell_lines:
        fail(f"{cell_lines} sequential cells in the netlist text, {read} read as instances")
    return modules


def flop_pin(cell):
    for pattern, pin in FLOP_PINS:
        if pattern.match(cell):
            return pin
    return None


def walk(modules, module, path, flops, others):
    """Collect the flip-flop instances under one module with their paths and output pins."""
    for cell, instance in modules[module]:
        here = path + [instance]
        if cell in modules:
            walk(modules, cell, here, flops, others)
        elif flop_pin(cell):
            flops.append((here, flop_pin(cell)))
        elif SEQUENTIAL_CELLS.match(cell):
            others.append((cell, ".".join(here)))


def register_name(instance):
    """Strip the escape, the cell suffix, the bit index and the path of a flip-flop instance."""
    name = instance.lstrip("\\").split("$")[0]
    name = re.sub(r"(\[\d+\])+$", "", name)
    return name.split(".")[-1]


def reference(path):
    """Return the Verilog hierarchical reference of a path, escaped names with their space."""
    parts = []
    for part in path:
        parts.append(part + " " if part.startswith("\\") else part)
    return ".".join(["u_dut"] + parts)


def main():
    parser = argparse.ArgumentParser(description="Start the netlist from X and check it out of reset.")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--names", default=os.path.join(ROOT, "dv", "gate", "control_state.txt"))
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "gate", "xreset"))
    args = parser.parse_args()
    args.netlist = os.path.abspath(args.netlist)
    args.names = os.path.abspath(args.names)
    args.out = os.path.abspath(args.out)

    # Inputs
    if not os.path.exists(args.netlist):
        fail(f"no netlist at {args.netlist}")
    if not os.path.exists(args.names):
        fail(f"no name list at {args.names}")
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        fail("FLOW_HOME is not set, so the cell models cannot be found")
    cell_dir = os.path.join(flow_home, "platforms", "asap7", "verilog", "stdcell")
    cells = [os.path.join(cell_dir, name) for name in CELL_MODELS]
    for path in cells:
        if not os.path.exists(path):
            fail(f"missing cell model {path}")
    patterns = read_patterns(args.names)

    # Flip-flops of the netlist and the control state among them
    print(f"xreset: reading {os.path.relpath(args.netlist, ROOT)}", flush=True)
    modules = read_netlist(args.netlist)
    if TOP not in modules:
        fail(f"no module {TOP} in the netlist")
    flops = []
    others = []
    walk(modules, TOP, [], flops, others)
    if others:
        for cell, path in others[:10]:
            print(f"xreset: sequential cell {cell} at {path} has no state pin known to this check")
        fail(f"{len(others)} sequential cells of an unexpected type")
    if not flops:
        fail("no flip-flop found in the netlist")
    matches = {pattern: 0 for pattern in patterns}
    rows = []
    unnamed = 0
    for path, pin in flops:
        name = register_name(path[-1])

        # Count a flip-flop that synthesis left without a name as control state
        control = bool(UNNAMED.fullmatch(name))
        unnamed += int(control)
        for pattern in patterns:
            if fnmatch.fnmatchcase(name, pattern):
                matches[pattern] += 1
                control = True
        label = ".".join(part.lstrip("\\") for part in path)
        rows.append(f'      check_flop({int(control)}, "{label}", {reference(path)}.{pin});\n')
    for pattern, count in matches.items():
        print(f"xreset: {pattern:<20} {count:>6} flip-flops", flush=True)
    print(f"xreset: {'(no name)':<20} {unnamed:>6} flip-flops, checked as control state", flush=True)
    unmatched = [pattern for pattern, count in matches.items() if count == 0]
    if unmatched:
        fail(f"no flip-flop matches {', '.join(unmatched)}")
    control_count = sum(1 for row in rows if row.startswith("      check_flop(1"))
    print(f"xreset: {len(flops)} flip-flops, {control_count} of them control state", flush=True)

    # Build and run
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "xreset_flops.vh"), "w") as handle:
        handle.writelines(rows)
    binary = os.path.join(args.out, "tb_xreset.vvp")
    command = (["iverilog", "-g2005", "-o", binary, "-s", "tb_xreset", "-I", args.out,
                os.path.join(ROOT, "dv", "gate", "tb_xreset.v"), args.netlist]
               + cells + [os.path.join(ROOT, path) for path in MACRO_MODELS])
    print("xreset: compiling with iverilog", flush=True)
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    with open(os.path.join(args.out, "compile.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    if result.returncode != 0:
        print((result.stdout + result.stderr)[-3000:])
        fail(f"iverilog exited with {result.returncode}")
    print("xreset: running vvp", flush=True)
    try:
        result = subprocess.run(["vvp", "-n", binary], cwd=args.out, capture_output=True, text=True,
                                timeout=SIM_TIMEOUT)
    except subprocess.TimeoutExpired:
        fail(f"vvp timed out after {SIM_TIMEOUT} s")
    with open(os.path.join(args.out, "sim.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    for line in result.stdout.splitlines():
        if line.startswith("xreset:") or line.startswith("XRESET"):
            print(line, flush=True)
    lines = result.stdout.splitlines()

    # Require both state checks to have seen every flip-flop of the list
    counts = re.findall(r"of (\d+) control-state flip-flops unknown, \d+ of (\d+) other", result.stdout)
    if len(counts) != 2 or any((int(c), int(o)) != (control_count, len(flops) - control_count) for c, o in counts):
        fail(f"the testbench checked {counts} control-state and other flip-flops, expected "
             f"{control_count} and {len(flops) - control_count} twice")
    if result.returncode != 0 or "XRESET PASS" not in lines or "XRESET FAIL" in lines:
        fail(f"vvp exited with {result.returncode}, see {os.path.relpath(os.path.join(args.out, 'sim.log'), ROOT)}")
    print("xreset: PASS", flush=True)


if __name__ == "__main__":
    main()
