#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs applied to a copy)."""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "dv", "tests"))
from tests import UNIT_KNOWN_ISSUES  # noqa: E402

TABLE = "dv/mutants/mutants.tsv"
# Exit code of scripts/unit.sh when only the run from random initial state fails
RANDOM_STATE_FAILED = 3
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]
TOTAL = 30
SEED = "icterine-psk mutants"

# Units, their RTL folders and the unit tests that exercise them
UNITS = {
    "ingress": ("rtl/ingress", "ingress lane_row"),
    "decimator": ("rtl/decim", "decimator"),
    "timing": ("rtl/timing", "timing_front timing_back"),
    "carrier_front": ("rtl/carrier/ipk_carrier_front.v", "carrier_front"),
    "carrier_back": ("rtl/carrier/ipk_carrier_back", "carrier_back carrier_mailbox"),
    "matched_filter": ("rtl/mfilt", "matched_filter"),
    "frame_sync": ("rtl/fsync", "frame_sync"),
    "demapper": ("rtl/demap", "demapper"),
    "output": ("rtl/output", "output"),
    "control": ("rtl/ctrl", "control"),
    "common": ("rtl/common", "ctx_pipe carrier_front"),
}

# Fault operators, tried in order; the first that applies to a line is used
CONTROL_OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", None),
    (r"\bif \(!", "if ("),
    (r"\bif \(", "if (!"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
]
DATA_OPERATORS = [
    (r"(?<=[\w\)\]]) \+ (?=[\w\(\{~-])", " - "),
    (r"(?<=[\w\)\]]) - (?=[\w\(\{~])", " + "),
    (r">>>", ">>"),
    (r"<<<", ">>>"),
    (r" >> ", " << "),
    (r" << ", " >> "),
    (r" \^ ", " | "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"~", ""),
    (r"\[(\d+)\]", None),
]

CONTROL_HINT = re.compile(r"\b(if|case|else)\b|==|!=|&&|\|\||_valid|_state|_fresh|epoch|full|empty|count")
SKIP = re.compile(r"^\s*(//|`|localparam|parameter|input|output|wire\s|reg\s|module|endmodule|end\b|begin\b|genvar|integer|\);|\)|\()")


def rtl_files(path):
    if os.path.isfile(path):
        return [path]
    if os.path.isdir(path):
        return sorted(os.path.join(path, name) for name in os.listdir(path) if name.endswith(".v"))
    folder, prefix = os.path.split(path)
    return sorted(os.path.join(folder, name) for name in os.listdir(folder)
                  if name.startswith(prefix) and name.endswith(".v"))


def is_zero_constant(rhs):
    # Reset values such as {CH_W{1'b0}} are mostly unobservable, so skip them
    squeezed = re.sub(r"[\s{}()]|\b[A-Z_][A-Z_0-9]*\b", "", rhs)
    return re.fullmatch(r"((\d*'[bdh])?0+)+;", squeezed) is not None


def changed_lines(since):
    """Return the (file, line) pairs of RTL lines added or changed since a revision."""
    diff = subprocess.run(["git", "diff", "--unified=0", since, "--", "rtl"],
                          capture_output=True, text=True, check=True).stdout
    changed = set()
    name = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            name = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and name:
            match = re.search(r"\+(\d+)(?:,(\d+))?", text)
            first, count = int(match.group(1)), int(match.group(2) or "1")
            changed.update((name, str(number)) for number in range(first, first + count))
    return changed


def candidate_lines(since=None):
    changed = changed_lines(since) if since else None
    lines = []
    for unit, (path, _tests) in UNITS.items():
        for name in rtl_files(path):
            with open(name, encoding="ascii") as handle:
                for number, text in enumerate(handle, start=1):
                    if changed is not None and (name, str(number)) not in changed:
                        continue
                    body = text.split("//")[0].rstrip()
                    if not body.strip() or SKIP.match(body) or body.lstrip().startswith("for ("):
                        continue
                    assignment = re.search(r"(<=|=)(.*)$", body)
                    if not assignment or is_zero_constant(assignment.group(2).strip()):
                        continue
                    kind = "control" if CONTROL_HINT.search(body) else "data"
                    lines.append(f"{unit}\t{kind}\t{name}\t{number}")
    return lines


def mutate(text, kind):
    operators = CONTROL_OPERATORS + DATA_OPERATORS if kind == "control" else DATA_OPERATORS + CONTROL_OPERATORS
    code, comment = (text.split("//", 1) + [""])[:2]
    for pattern, replacement in operators:
        match = re.search(pattern, code)
        if not match:
            continue
        # Leave replication counts alone, because a width change rarely builds
        head = code[: match.start()]
        if head.rfind("{(") > head.rfind(")"):
            continue
        if pattern.startswith("<="):
            if not re.match(r"\s*(if|assign|else)", code) and "(" not in code[: match.start()]:
                continue
            new_code = code[: match.start()] + "<" + code[match.end():]
        elif pattern.startswith(r"\[(\d+)\]"):
            value = int(match.group(1))
            new_code = code[: match.start()] + f"[{value + 1 if value == 0 else value - 1}]" + code[match.end():]
        else:
            new_code = code[: match.start()] + replacement + code[match.end():]
        if new_code != code:
            return new_code + ("//" + comment if comment else "")
    return None


def shuffled(lines):
    # Draw with shuf from a fixed random source so the draw can be repeated
    source = subprocess.run(["bash", "-c", f"yes '{SEED}' | head -c 1000000"], capture_output=True, check=True).stdout
    with open("build/mutants/random_source", "wb") as handle:
        handle.write(source)
    result = subprocess.run(["shuf", "--random-source=build/mutants/random_source"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def draw(args):
    os.makedirs("build/mutants", exist_ok=True)
    existing = read_table()
    taken = {(row["file"], row["line"]) for row in existing}
    have = {kind: sum(row["kind"] == kind for row in existing) for kind in ("control", "data")}
    # Take the shuffled lines unit by unit in turn, so every unit gets its share
    if args.since:
        # Extra rows on lines changed since a revision, one of each kind
        want = {kind: have[kind] + args.extra // 2 + (args.extra % 2 if kind == "control" else 0)
                for kind in have}
    else:
        want = {"control": TOTAL // 2, "data": TOTAL - TOTAL // 2}
    queues = {}
    for entry in shuffled(candidate_lines(args.since)):
        unit, kind, name, number = entry.split("\t")
        queues.setdefault((unit, kind), []).append((name, number))
    picks = []
    while any(have[kind] < want[kind] for kind in want) and any(queues.values()):
        for unit in UNITS:
            for kind in ("control", "data"):
                queue = queues.get((unit, kind), [])
                while queue and have[kind] < want[kind]:
                    name, number = queue.pop(0)
                    if (name, number) in taken:
                        continue
                    with open(name, encoding="ascii") as handle:
                        text = handle.readlines()[int(number) - 1].rstrip("\n")
                    new = mutate(text, kind)
                    if new is None:
                        continue
                    picks.append({"unit": unit, "kind": kind, "file": name, "line": number,
                                  "old": text.strip(), "new": new.strip(), "test": UNITS[unit][1]})
                    have[kind] += 1
                    break
    # Number new rows after the highest id ever drawn, so ids stay stable
    last = max([int(row["id"][1:]) for row in existing] + [0])
    for index, row in enumerate(picks, start=last + 1):
        row["id"] = f"M{index:02d}"
    rows = existing + picks
    write_table(rows)
    print(f"mutants: table holds {len(rows)} rows")


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, encoding="ascii") as handle:
        rows = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(rows, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", encoding="ascii", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is applied to a copy of the RTL, never to the product\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        for row in rows:
            writer.writerow({key: row[key] for key in FIELDS})


def apply_to_copy(row, work):
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    for folder in ("rtl", "dv", "scripts"):
        shutil.copytree(folder, os.path.join(work, folder))
    target = os.path.join(work, row["file"])
    with open(target, encoding="ascii") as handle:
        lines = handle.readlines()
    # Follow the line if edits above it moved it; it is gone only when its text is
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(target, "w", encoding="ascii") as handle:
        handle.writelines(lines)
    return True


def run_one(row):
    work = os.path.join("build/mutants", row["id"])
    if not apply_to_copy(row, work):
        return row["id"], "line gone"
    outcome = "survived"
    for test in row["test"].split():
        print(f"mutants: {row['id']} {row['file']}:{row['line']} against {test}", flush=True)
        proc = subprocess.run(["bash", "scripts/unit.sh", test], cwd=work, capture_output=True, text=True)
        if "build failed" in proc.stdout:
            outcome = "does not build"
            break
        # A unit that fails from random state without a mutant kills only from zero state
        if proc.returncode == RANDOM_STATE_FAILED and test in UNIT_KNOWN_ISSUES:
            continue
        if proc.returncode != 0:
            outcome = f"killed by {test}"
            break
    shutil.rmtree(work, ignore_errors=True)
    return row["id"], outcome


def run(args):
    rows = read_table()
    if not rows:
        print("mutants: table is empty")
        return 1
    units = set(args.units.split(",")) if args.units else set(UNITS)
    chosen = [row for row in rows if row["unit"] in units and (not args.only or row["id"] in args.only.split(","))]
    os.makedirs("build/mutants", exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(run_one, chosen))
    waived = waivers()
    killed = 0
    failed = 0
    for mutant, outcome in results:
        note = ""
        if outcome.startswith("killed"):
            killed += 1
        elif mutant in waived:
            note = "  waived: " + waived[mutant]
        else:
            failed += 1
        print(f"{mutant}\t{outcome}{note}")
    print(f"{killed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def waivers():
    path = "dv/mutants/waivers.tsv"
    if not os.path.exists(path):
        return {}
    with open(path, encoding="ascii") as handle:
        return dict(line.rstrip("\n").split("\t", 1) for line in handle if line.strip() and not line.startswith("#"))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--since", default="",
                             help="draw only from RTL lines changed since this revision")
    draw_parser.add_argument("--extra", type=int, default=2,
                             help="rows to add with --since")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--only", default="")
    run_parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
