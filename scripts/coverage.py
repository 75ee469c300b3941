#!/usr/bin/env python3
# Line, branch and cover-point report from the coverage data of make test

import argparse
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv", "tests"))

import tests as test_list  # noqa: E402

MANIFEST = os.path.join("build", "cov", "manifest.txt")
EXCLUSIONS = os.path.join("dv", "coverage", "exclusions.txt")
TARGET = 90.0
ENTRY = re.compile(r"^C '(.*)' (\d+)$")


def say(text):
    print(text, flush=True)


def read_exclusions():
    """Return {path: reason} and {(path, line): reason} from the exclusion list."""
    files, lines = {}, {}
    with open(os.path.join(ROOT, EXCLUSIONS)) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 1)
            if len(words) < 2:
                raise SystemExit(f"coverage: {EXCLUSIONS}:{number}: an exclusion needs a reason")
            where, reason = words
            if ":" in where:
                path, at = where.rsplit(":", 1)
                lines[(path, int(at))] = reason
            else:
                files[where] = reason
    return files, lines


def read_points(path, points):
    """Add the points of one Verilator coverage file; a point is hit when any run hits it."""
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            match = ENTRY.match(line.rstrip("\n"))
            if not match:
                continue
            fields = dict(pair.split("\x02", 1) for pair in match.group(1).split("\x01") if pair)
            source = os.path.relpath(os.path.join(ROOT, fields["f"]), ROOT)
            kind = fields.get("t", "")
            key = (source, int(fields.get("l", 0)), fields.get("n", ""), kind, fields.get("o", ""))
            points[key] = points.get(key, 0) + int(match.group(2))


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Report the coverage of the last make test.")
    parser.add_argument("--detail", action="store_true", help="list every missed point")
    args = parser.parse_args()

    # Read the data files that make test listed
    manifest = os.path.join(ROOT, MANIFEST)
    if not os.path.exists(manifest):
        say(f"coverage: FAIL, no {MANIFEST}; run make test first")
        return 1
    with open(manifest) as handle:
        lines = [line.strip() for line in handle if line.strip()]
    for line in lines:
        if line.startswith("#"):
            say("coverage: " + line[1:].strip())
    paths = [line for line in lines if not line.startswith("#")]
    missing = [path for path in paths if not os.path.exists(os.path.join(ROOT, path))]
    if not paths or missing:
        for path in missing:
            say(f"coverage: missing {path}")
        say("coverage: FAIL, coverage data of make test is incomplete")
        return 1
    points = {}
    for path in paths:
        read_points(os.path.join(ROOT, path), points)
    say(f"coverage: {len(paths)} data files, {len(points)} points")

    # Split into RTL lines and branches and the checkers' cover points
    excluded_files, excluded_lines = read_exclusions()
    per_file = {}
    covers = {}
    excluded = 0
    for (source, line, _, kind, what), count in points.items():
        if kind == "user":
            name = (source, what)
            covers[name] = covers.get(name, 0) + count
            continue
        if kind != "line" or not source.startswith("rtl/"):
            continue
        if source in excluded_files or (source, line) in excluded_lines:
            excluded += 1
            continue
        stats = per_file.setdefault(source, {"line": [0, 0], "branch": [0, 0], "missed": []})
        group = stats["line"] if what == "block" else stats["branch"]
        group[1] += 1
        if count:
            group[0] += 1
        else:
            stats["missed"].append((line, what))

    # Report each file and the totals
    say(f"{'file':<44} {'lines':>13} {'branches':>13}")
    totals = {"line": [0, 0], "branch": [0, 0]}
    for source in sorted(per_file):
        stats = per_file[source]
        for group in totals:
            totals[group][0] += stats[group][0]
            totals[group][1] += stats[group][1]
        say(f"{source:<44} {percent(*stats['line']):>6.1f}% {stats['line'][1]:>5} "
            f"{percent(*stats['branch']):>6.1f}% {stats['branch'][1]:>5}")
        if args.detail:
            for line, what in sorted(stats["missed"]):
                say(f"    missed {what} at line {line}")
    line_pct = percent(*totals["line"])
    branch_pct = percent(*totals["branch"])
    say(f"{'total':<44} {line_pct:>6.1f}% {totals['line'][1]:>5} {branch_pct:>6.1f}% {totals['branch'][1]:>5}")
    say(f"coverage: {excluded} points excluded by {EXCLUSIONS}")

    # Every cover point of the checkers must be hit
    unhit = sorted(name for name, count in covers.items() if count == 0)
    say(f"coverage: {len(covers) - len(unhit)} of {len(covers)} cover points hit")
    for source, name in unhit:
        say(f"    cover point {name} in {source} never hit")

    failures = []
    if line_pct < TARGET:
        failures.append(f"line coverage {line_pct:.1f}% is below {TARGET:.0f}%")
    if branch_pct < TARGET:
        failures.append(f"branch coverage {branch_pct:.1f}% is below {TARGET:.0f}%")
    if unhit:
        failures.append(f"{len(unhit)} cover points never hit")
    if not covers:
        failures.append("no cover points in the data")
    issue = getattr(test_list, "COVERAGE_KNOWN_ISSUE", None)
    if failures and issue:
        say("coverage: XFAIL, " + "; ".join(failures) + f" (known issue: {issue})")
        return 0
    if failures:
        say("coverage: FAIL, " + "; ".join(failures))
        return 1
    if issue:
        say(f"coverage: XPASS, listed as known issue: {issue}")
        return 0
    say("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
