#!/usr/bin/env python3
# Per-unit figures of a synthesized netlist

import argparse
import gzip
import json
import re
import sys

UNITS = ["ingress", "decimator", "timing_front", "carrier_front", "matched_filter",
         "timing_back", "carrier_back", "frame_sync", "demapper", "output", "control"]
TILE = re.compile(r"fakeregfile_(\d+)x(\d+)$")
INSTANCE = re.compile(r"^\s+(\\?\S+)\s+(\\?\S+)\s*\($")


class ReportError(Exception):
    pass


def unescape(name):
    return name[1:] if name.startswith("\\") else name


def read_liberty(paths):
    """Return the cell names of the libraries and the subset with a flip-flop group."""
    cells, flops = set(), set()
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        cell = None
        with opener(path, "rt") as handle:
            for line in handle:
                found = re.match(r"\s*cell\s*\(\s*\"?([\w.]+)\"?\s*\)", line)
                if found:
                    cell = found.group(1)
                    cells.add(cell)
                elif cell and re.match(r"\s*ff\s*\(", line):
                    flops.add(cell)
    if not flops:
        raise ReportError("no flip-flop cells found in the liberty files")
    return cells, flops


def read_netlist(path):
    """Return {module: [(cell type, instance name)]} from a structural Verilog netlist."""
    modules, current = {}, None
    with open(path) as handle:
        for line in handle:
            if line.startswith("module "):
                current = unescape(line.split()[1].split("(")[0])
                modules[current] = []
            elif line.startswith("endmodule"):
                current = None
            elif current is not None:
                found = INSTANCE.match(line)
                if found and found.group(1) not in ("module", "assign"):
                    modules[current].append((unescape(found.group(1)), unescape(found.group(2))))
    return modules


def read_stat(path):
    """Return {module: cells including submodules} from the design hierarchy
    section of the flow's statistics report."""
    counts, section = {}, False
    with open(path) as handle:
        for line in handle:
            if line.startswith("=== design hierarchy ==="):
                section = True
            elif section and counts and not line.strip():
                break
            elif section:
                words = line.split()
                if len(words) in (2, 3) and words[0].isdigit():
                    counts[unescape(words[-1])] = int(words[0])
    if not counts:
        raise ReportError(f"no design hierarchy section in {path}")
    return counts


def flatten(modules, name, prefix, label, leaves):
    """Append (label, cell type, full instance path) for every leaf cell below a module."""
    for cell_type, instance in modules[name]:
        if cell_type in modules:
            flatten(modules, cell_type, prefix + instance + ".", label, leaves)
        else:
            leaves.append((label, cell_type, prefix + instance))


def read_wrappers(path):
    """Return {instance path: (WIDTH, DEPTH)} for every RAM wrapper in a Verilator JSON tree."""
    with open(path) as handle:
        tree = json.load(handle)
    modules = {module["addr"]: module for module in tree["modulesp"]}
    wrappers = {}

    def value(module, name):
        for node in module.get("stmtsp", []):
            if node.get("type") == "VAR" and node.get("name") == name and node.get("valuep"):
                found = re.fullmatch(r"\d+'s?([hdb])([0-9a-fA-F]+)", node["valuep"][0]["name"])
                if found:
                    return int(found.group(2), {"h": 16, "d": 10, "b": 2}[found.group(1)])
        raise ReportError(f"no value for {name} in {module['name']}")

    def walk(nodes, prefix):
        for node in nodes:
            if node.get("type") == "CELL":
                module = modules[node["modp"]]
                path = prefix + node["name"]
                if module["origName"] == "ipk_ram_1r1w":
                    wrappers[path] = (value(module, "WIDTH"), value(module, "DEPTH"))
                walk(module.get("stmtsp", []), path + ".")
            elif node.get("type") == "GENBLOCK":
                walk(node.get("stmtsp", []) + node.get("itemsp", []), prefix + node["name"] + ".")

    walk(tree["modulesp"][0].get("stmtsp", []), "")
    if not wrappers:
        raise ReportError("no ipk_ram_1r1w instance in the elaborated design")
    return wrappers


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--tree", required=True, help="Verilator JSON tree of the same build")
    parser.add_argument("--stat", required=True, help="statistics report of the flow, for a cross-check")
    parser.add_argument("--top", default="ipk_demod")
    parser.add_argument("--out", required=True)
    parser.add_argument("liberty", nargs="+")
    args = parser.parse_args()

    # Read the libraries, the netlist and the RAM wrapper sizes
    print("synth units: reading liberty files", flush=True)
    cells, flops = read_liberty(args.liberty)
    print(f"synth units: reading {args.netlist}", flush=True)
    modules = read_netlist(args.netlist)
    if args.top not in modules:
        raise ReportError(f"top module {args.top} not in the netlist")
    wrappers = read_wrappers(args.tree)

    # Assign every leaf cell to a unit or to the top level
    units = {}
    for cell_type, instance in modules[args.top]:
        if instance.startswith("u_") and instance[2:] in UNITS and cell_type in modules:
            units[instance[2:]] = cell_type
    missing = [unit for unit in UNITS if unit not in units]
    if missing:
        raise ReportError("units not kept as modules in the netlist: " + ", ".join(missing))
    leaves = []
    for cell_type, instance in modules[args.top]:
        label = instance[2:] if units.get(instance[2:]) == cell_type else "top level"
        if cell_type in modules:
            flatten(modules, cell_type, instance + ".", label, leaves)
        else:
            leaves.append((label, cell_type, instance))
    rows = {unit: {"cells": 0, "flops": 0, "tiles": 0, "used": 0, "capacity": 0}
            for unit in UNITS + ["top level"]}
    tiles_of = {path: [] for path in wrappers}
    owner_unit = {}
    for label, cell_type, path in leaves:
        row = rows[label]
        row["cells"] += 1
        tile = TILE.match(cell_type)
        if tile:
            row["tiles"] += 1
            owner = max((wrapper for wrapper in wrappers if path.startswith(wrapper + ".")),
                        key=len, default=None)
            if owner is None:
                raise ReportError(f"tile {path} is not inside a RAM wrapper")
            tiles_of[owner].append(int(tile.group(1)) * int(tile.group(2)))
            owner_unit[owner] = label
        elif cell_type in flops:
            row["flops"] += 1
        elif cell_type not in cells:
            raise ReportError(f"cell type {cell_type} of {path} is in no liberty file")

    # Add up the tile bits of every wrapper that was mapped to tiles
    for wrapper, capacities in tiles_of.items():
        if capacities:
            width, depth = wrappers[wrapper]
            if width * depth > sum(capacities):
                raise ReportError(f"{wrapper} holds {width} x {depth} bits in {sum(capacities)} tile bits")
            row = rows[owner_unit[wrapper]]
            row["used"] += width * depth
            row["capacity"] += sum(capacities)
    block = {key: sum(row[key] for row in rows.values()) for key in rows["ingress"]}

    # Check the cell counts against the flow's own report
    stat = read_stat(args.stat)
    for name, module, count in [(unit, units[unit], rows[unit]["cells"]) for unit in UNITS] \
            + [("block", args.top, block["cells"])]:
        if stat.get(module) != count:
            raise ReportError(f"{name}: {count} cells in the netlist, {stat.get(module)} in {args.stat}")

    # Print and write the table
    lines = [f"{'unit':<16} {'cells':>9} {'flip-flops':>10} {'tiles':>6} {'tile bits':>10} "
             f"{'bits used':>10} {'used':>7}"]
    for name, row in list(rows.items()) + [("block", block)]:
        used = f"{100.0 * row['used'] / row['capacity']:6.1f}%" if row["capacity"] else "      -"
        lines.append(f"{name:<16} {row['cells']:>9,} {row['flops']:>10,} {row['tiles']:>6} "
                     f"{row['capacity']:>10,} {row['used']:>10,} {used}")
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    print(f"synth units: table written to {args.out}")


if __name__ == "__main__":
    try:
        main()
    except (ReportError, OSError, KeyError, ValueError) as error:
        print(f"synth units: FAILED, {error}")
        sys.exit(1)
