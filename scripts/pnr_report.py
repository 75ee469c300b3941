#!/usr/bin/env python3
# Layout figures of units from the flow's reports

import argparse
import glob
import json
import os
import re
import sys

CORNERS = ["WC", "BC"]
CHECKS = ["setup", "hold"]
STAGES = ["1_2_yosys", "2_1_floorplan", "3_3_place_gp", "4_1_cts", "5_1_grt", "5_2_route",
          "5_3_fillcell", "6_1_fill", "6_report"]
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\. "
                     r"CPU time: user [\d.]+ sys [\d.]+ \(\d+%\)\. Peak memory: (\d+)KB\.$")
SLACK = re.compile(r"^slack (\w+) (setup|hold) worst (-?[\d.]+) total (-?[\d.]+)$")
NETS = re.compile(r"^nets (\d+) unrouted (\d+)$")
AREA = re.compile(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.$")
CELL_TOTAL = re.compile(r"^\s*Total\s+(\d+)\s+([\d.]+)\s*$")
CELL_ROW = re.compile(r"^\s*([A-Z][\w -]*?)\s+(\d+)\s+([\d.]+)\s*$")


class ReportError(Exception):
    pass


def only(paths, what):
    if len(paths) != 1:
        raise ReportError(f"expected one {what}, found {len(paths)}")
    return paths[0]


def read_lines(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path) as handle:
        return [line.rstrip("\n") for line in handle]


def read_metric(path, key):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path) as handle:
        metrics = json.load(handle)
    if key not in metrics:
        raise ReportError(f"{path} has no {key}")
    return metrics[key]


def read_usage(lines, log):
    """Return the standard cells other than fill and tap cells, and the macros."""
    start = [i for i, line in enumerate(lines) if line.startswith("Cell type report:")]
    if not start:
        raise ReportError(f"{log} has no cell type report")
    rows = {}
    total = None
    for line in lines[start[-1] + 1:]:
        if not line.strip():
            if rows or total:
                break
            continue
        found = CELL_TOTAL.match(line)
        if found:
            total = int(found.group(1))
            break
        found = CELL_ROW.match(line)
        if not found:
            raise ReportError(f"{log}: cannot parse cell type line '{line}'")
        rows[found.group(1).strip()] = int(found.group(2))
    if total is None:
        raise ReportError(f"{log}: cell type report has no total")
    macros = rows.get("Macro", 0)
    physical = rows.get("Fill cell", 0) + rows.get("Tap cell", 0)
    return total - physical - macros, macros


def read_run(work):
    logs = only(glob.glob(os.path.join(work, "logs", "asap7", "*", "base")), f"log folder in {work}")
    reports = only(glob.glob(os.path.join(work, "reports", "asap7", "*", "base")),
                   f"report folder in {work}")
    design = os.path.basename(os.path.dirname(logs))
    figures = {"unit": os.path.basename(os.path.normpath(work)), "design": design}

    # Sum run time and take peak memory over the stage logs
    for stage in STAGES:
        if not os.path.isfile(os.path.join(logs, stage + ".log")):
            raise ReportError(f"missing stage log {stage}.log in {logs}")
    seconds = 0.0
    memory = 0
    for log in sorted(glob.glob(os.path.join(logs, "*.log"))):
        if log.endswith(".tmp.log"):
            continue
        lines = [line for line in read_lines(log) if line.startswith("Elapsed time:")]
        elapsed = [ELAPSED.match(line) for line in lines]
        if not all(elapsed):
            raise ReportError(f"{log}: cannot parse '{lines[elapsed.index(None)]}'")
        for found in elapsed:
            hours, minutes, secs, peak = found.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            memory = max(memory, int(peak))
    figures["minutes"] = seconds / 60
    figures["memory_gb"] = memory / 1024 / 1024

    # Read cells, area and utilization of the final design
    log = os.path.join(logs, "6_report.log")
    lines = read_lines(log)
    figures["cells"], figures["macros"] = read_usage(lines, log)
    areas = [AREA.match(line) for line in lines if line.startswith("Design area")]
    if not areas or not all(areas):
        raise ReportError(f"{log}: no design area line that can be parsed")
    figures["area"] = float(areas[-1].group(1))
    figures["utilization"] = float(areas[-1].group(2))

    # Read router violations
    drc = read_metric(os.path.join(logs, "5_2_route.json"), "detailedroute__route__drc_errors")
    if not isinstance(drc, int):
        raise ReportError(f"{work}: router violation count '{drc}' is not a number")
    figures["drc"] = drc

    # Read slack per corner and unrouted nets
    path = os.path.join(reports, "6_corners.rpt")
    for line in read_lines(path):
        found = SLACK.match(line)
        if found:
            corner, check, worst, total = found.groups()
            if abs(float(worst)) > 1e6:
                raise ReportError(f"{path}: {corner} {check} has no constrained path")
            figures[(corner, check)] = (float(worst), float(total))
            continue
        found = NETS.match(line)
        if found:
            figures["nets"], figures["unrouted"] = int(found.group(1)), int(found.group(2))
            continue
        raise ReportError(f"{path}: cannot parse '{line}'")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in figures:
                raise ReportError(f"{path}: no {check} slack at {corner}")
    if "unrouted" not in figures:
        raise ReportError(f"{path}: no unrouted net count")
    return figures


def failures(figures):
    found = []
    for corner in CORNERS:
        for check in CHECKS:
            if figures[(corner, check)][0] < 0:
                found.append(f"negative {check} slack at {corner}")
    if figures["drc"]:
        found.append(f"{figures['drc']} router violations")
    if figures["unrouted"]:
        found.append(f"{figures['unrouted']} unrouted nets")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("works", nargs="+", help="work folders of flow runs")
    args = parser.parse_args()

    header = ["unit", "cells", "macros", "area um2", "util %"]
    for corner in CORNERS:
        for check in CHECKS:
            header += [f"{check} WNS {corner}", f"{check} TNS {corner}"]
    header += ["DRC", "unrouted", "minutes", "peak GB", "result"]
    rows = []
    status = 0
    for work in args.works:
        print(f"pnr_report: reading {work}")
        try:
            figures = read_run(work)
        except (ReportError, OSError, ValueError) as error:
            print(f"pnr_report: {os.path.basename(os.path.normpath(work))} FAILED: {error}")
            rows.append([os.path.basename(os.path.normpath(work))] + ["-"] * (len(header) - 2)
                        + ["no report"])
            status = 1
            continue
        row = [figures["unit"], str(figures["cells"]), str(figures["macros"]),
               f"{figures['area']:.0f}", f"{figures['utilization']:.1f}"]
        for corner in CORNERS:
            for check in CHECKS:
                worst, total = figures[(corner, check)]
                row += [f"{min(worst, 0.0):.1f}", f"{total:.1f}"]
        problems = failures(figures)
        row += [str(figures["drc"]), str(figures["unrouted"]), f"{figures['minutes']:.0f}",
                f"{figures['memory_gb']:.1f}", "FAIL" if problems else "pass"]
        rows.append(row)
        for corner in CORNERS:
            print(f"pnr_report: {figures['unit']} worst slack at {corner}: "
                  f"setup {figures[(corner, 'setup')][0]:+.1f} ps, "
                  f"hold {figures[(corner, 'hold')][0]:+.1f} ps")
        for problem in problems:
            print(f"pnr_report: {figures['unit']} FAILED: {problem}")
        if problems:
            status = 1

    widths = [max(len(row[i]) for row in rows + [header]) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))
    print("pnr_report: " + ("every unit passes" if status == 0 else "FAILED"))
    return status


if __name__ == "__main__":
    sys.exit(main())
