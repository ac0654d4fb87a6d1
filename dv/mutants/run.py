#!/usr/bin/env python3
"""Run the mutant table's rows of the enabled units, each on its own copy of the repository."""

import argparse
import collections
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
from jobslots import JobSlots, start_all  # noqa: E402

COPIED = ["Makefile", "tools", "syn", "rtl", "dv", "sw", "formal"]
COLUMNS = ["id", "unit", "file", "line", "old", "new", "operator", "kind", "target", "waiver"]
WAIVER_LIMIT = 2
BASELINE_LIMIT = 1800

# A compiler diagnostic in the usual FILE:LINE: error: form
BUILD_ERROR = r"^\S+:\d+(:\d+)?: error:"


def read_table(path):
    rows = []
    with open(path, newline="") as table:
        lines = [line for line in table if line.strip() and not line.startswith("#")]
    reader = csv.reader(lines, delimiter="\t", quoting=csv.QUOTE_NONE)
    header = next(reader, None)
    if header != COLUMNS:
        sys.exit(f"run.py: {path}: header is {header}, expected {COLUMNS}")
    for fields in reader:
        if len(fields) != len(COLUMNS):
            sys.exit(f"run.py: {path}: row {fields[0]} has {len(fields)} fields, expected {len(COLUMNS)}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def copy_tree(destination):
    shutil.rmtree(destination, ignore_errors=True)
    destination.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, destination / name, ignore=shutil.ignore_patterns("__pycache__"))
        elif source.exists():
            shutil.copy2(source, destination / name)


def make(directory, target, limit, build_error):
    """Run one target in a copy and return its outcome and wall time."""
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    log_path = directory / "mutant.log"
    start = time.monotonic()
    # The run gets a process group of its own, so that a time-out ends all of it, but stays in
    # the caller's session, where the kernel shares the cores among CI's jobs one by one.
    with open(log_path, "w") as log:
        process = subprocess.Popen(["make", "BUILD=build", target], cwd=directory, stdout=log,
                                   stderr=subprocess.STDOUT, env=environment,
                                   process_group=0)
        try:
            code = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "time-out", time.monotonic() - start
    seconds = time.monotonic() - start
    if code == 0:
        return "survived", seconds

    # A failed compile shows near the top of the make output or of a log in the copy's build.
    # Only the first megabyte is read because a failing testbench can log a gigabyte.
    pattern = re.compile(build_error, re.MULTILINE)
    for log in [log_path, *sorted((directory / "build").rglob("*.log"))]:
        with open(log, errors="replace") as text:
            if pattern.search(text.read(1 << 20)):
                return "no-build", seconds
    return "killed", seconds


class Unanchored(Exception):
    """The row's line cannot be told from other lines that hold its old text."""


# Neighbours compared on each side of a row's line
CONTEXT = 8


def git(*arguments):
    try:
        result = subprocess.run(["git", "-C", str(ROOT), *arguments], capture_output=True, text=True)
    except OSError as error:
        raise Unanchored(f"git cannot run: {error}")
    if result.returncode != 0:
        raise Unanchored(f"git {arguments[0]} failed: {result.stderr.strip() or result.returncode}")
    return result.stdout


def drawn_lines(row, table):
    """The row's file as it was drawn on, and the place of the row's line in it.

    We take the newest version, in the commits that brought the row into the table or in their
    parents, that holds the old text at the row's line or within CONTEXT lines of it. Rows that
    came in with a merge need the parents, and rows drawn on an uncommitted tree need the margin."""
    try:
        table_path = table.resolve().relative_to(ROOT).as_posix()
    except ValueError:
        raise Unanchored(f"the table {table} is outside the repository, so it has no history")

    # Rows may be renumbered when branches merge, so the row is known by its fields after the id,
    # without the waiver, which is added after a run
    fields = [row[column] for column in COLUMNS[1:-1]]
    text = "\t".join(fields)
    old = row["old"].rstrip()
    line = int(row["line"]) - 1
    commits = list(dict.fromkeys(git("log", "-m", "--format=%H", "-S", text, "--", table_path).split()))
    for commit in commits:
        table_rows = [entry.split("\t")[1:len(COLUMNS) - 1]
                      for entry in git("show", f"{commit}:{table_path}").splitlines()]
        if fields not in table_rows:
            continue
        for version in [commit, *git("log", "-1", "--format=%P", commit).split()]:
            lines = git("show", f"{version}:{row['file']}").split("\n")
            near = sorted((abs(place - line), place) for place, entry in enumerate(lines)
                          if entry.rstrip() == old and abs(place - line) <= CONTEXT)
            if near and (len(near) == 1 or near[0][0] < near[1][0]):
                return lines, near[0][1]
    if not commits:
        raise Unanchored("no commit of the table holds the row, so its neighbours are unknown")
    raise Unanchored(f"no commit that brought the row in holds the old text near line {row['line']}")


def anchor(row, lines, matches, table):
    """Find the row's line among the lines that hold its old text.

    Text that stood once in the drawn file and stands once now needs nothing more. Otherwise we
    pick the line that keeps most of the drawn line's neighbours, counting only neighbours that
    stand once in the drawn file, because lines such as "end" match anywhere. The winner must
    keep more of them than any other line does now, and more than any other copy of the text
    kept in the drawn file, so that a near copy is not taken for a line that is gone."""
    drawn, index = drawn_lines(row, table)
    old = row["old"].rstrip()
    copies = [place for place, text in enumerate(drawn) if text.rstrip() == old and place != index]
    if not copies and len(matches) == 1:
        return matches[0]
    counts = collections.Counter(text.strip() for text in drawn)

    def sides(text, place):
        return ([line.strip() for line in text[max(0, place - CONTEXT):place]],
                [line.strip() for line in text[place + 1:place + 1 + CONTEXT]])

    reference = [[line for line in side if counts[line] == 1] for side in sides(drawn, index)]
    wanted = len(reference[0]) + len(reference[1])
    if not wanted:
        raise Unanchored(f"no line within {CONTEXT} of the drawn line stands once in its file")

    def kept(text, place):
        candidate = [set(side) for side in sides(text, place)]
        return sum(line in candidate[number] for number in (0, 1) for line in reference[number])

    needed = max((kept(drawn, place) for place in copies), default=0) + 1
    scores = sorted(((kept(lines, place), place) for place in matches), key=lambda score: (-score[0], score[1]))
    listed = ", ".join(f"line {place + 1} keeps {count}" for count, place in scores)
    if len(scores) > 1 and scores[0][0] == scores[1][0]:
        raise Unanchored(f"ambiguous, {len(matches)} lines hold the old text and keep as many of its "
                         f"{wanted} neighbours ({listed})")
    if scores[0][0] < needed:
        raise Unanchored(f"no line holding the old text keeps {needed} of its {wanted} neighbours ({listed})")
    return scores[0][1]


def apply(row, directory, table):
    """Put the row's fault into the copy. Return why it cannot be applied, or None, and a note.

    A row whose line still holds the only copy of its old text is applied there. Otherwise the
    line is found by its neighbours in the file the row was drawn on, because line numbers go
    stale as the file changes and the same text can stand on several lines."""
    path = directory / row["file"]
    if not path.is_file():
        return "line gone", "file missing"
    lines = path.read_text().split("\n")
    old = row["old"].rstrip()
    matches = [number for number, text in enumerate(lines) if text.rstrip() == old]
    if not matches:
        return "line gone", "no line holds the old text"
    if matches == [int(row["line"]) - 1]:
        index = matches[0]
    else:
        try:
            index = anchor(row, lines, matches, table)
        except Unanchored as reason:
            return "unanchored", str(reason)
    note = "" if index == int(row["line"]) - 1 else f"moved to line {index + 1}"
    lines[index] = row["new"]
    path.write_text("\n".join(lines))
    return None, note


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="*", default=os.environ.get("MUTANT_UNITS", "").split())
    parser.add_argument("--table", default=ROOT / "dv/mutants/mutants.tsv", type=Path)
    parser.add_argument("--build", default=ROOT / "build/mutants", type=Path)
    parser.add_argument("--jobs", default=int(os.environ.get("MUTANT_JOBS", os.cpu_count() or 1)),
                        type=int, help="mutants run at once, within make's jobserver when there is one")
    parser.add_argument("--timeout", type=float,
                        help="seconds per mutant (default: 120 plus twenty times the unchanged run)")
    parser.add_argument("--rows", nargs="+", default=[], help="run only these rows of the units")
    parser.add_argument("--build-error", default=BUILD_ERROR,
                        help="regular expression of a compile error in the simulator's log")
    args = parser.parse_args()

    if not args.units:
        sys.exit("run.py: no unit enabled (MUTANT_UNITS is empty)")
    if not args.table.is_file():
        sys.exit(f"run.py: no mutant table at {args.table}")
    table = read_table(args.table)
    rows = [row for row in table if row["unit"] in args.units]
    for unit in args.units:
        if not any(row["unit"] == unit for row in rows):
            sys.exit(f"run.py: the table has no row of unit {unit}")
    if args.rows:
        missing = sorted(set(args.rows) - {row["id"] for row in rows})
        if missing:
            sys.exit(f"run.py: no row {' '.join(missing)} in units {' '.join(args.units)}")
        rows = [row for row in rows if row["id"] in args.rows]

    # Waivers, the first two of the table
    waived = [row["id"] for row in table if row["waiver"].strip()]
    honoured = set(waived[:WAIVER_LIMIT])
    for name in waived[WAIVER_LIMIT:]:
        print(f"{name}: waiver not honoured, only {WAIVER_LIMIT} are allowed")

    # Unchanged copy of each target, which must pass and sets the time limit
    def unchanged(target):
        directory = args.build / f"base-{target}"
        copy_tree(directory)
        return make(directory, target, BASELINE_LIMIT, args.build_error)

    slots = JobSlots(args.jobs)
    targets = sorted({row["target"] for row in rows})
    futures = start_all(slots, unchanged, targets)
    baseline = {target: future.result() for target, future in zip(targets, futures)}
    for target, (outcome, seconds) in baseline.items():
        verdict = "passed" if outcome == "survived" else f"FAILED ({outcome})"
        print(f"unchanged {target}: {verdict} in {seconds:.1f} s")

    def run(row):
        target = row["target"]
        if baseline[target][0] != "survived":
            return row, "unresolved", 0.0, f"{target} fails without the fault"
        directory = args.build / row["id"]
        copy_tree(directory)
        skipped, note = apply(row, directory, args.table)
        if skipped:
            return row, skipped, 0.0, note
        limit = args.timeout or 120 + 20 * baseline[target][1]
        outcome, seconds = make(directory, target, limit, args.build_error)
        if outcome == "killed":
            shutil.rmtree(directory / "build", ignore_errors=True)
        if outcome == "survived" and row["id"] in honoured:
            outcome, note = "waived", row["waiver"]
        return row, outcome, seconds, note

    # Mutants, several at a time, those of the slowest targets first
    results = []
    start = time.monotonic()
    order = sorted(rows, key=lambda row: -baseline[row["target"]][1])
    for future in concurrent.futures.as_completed(start_all(slots, run, order)):
        row, outcome, seconds, note = future.result()
        results.append((row, outcome, seconds))
        place = f"{row['file']}:{row['line']}"
        extra = f", {note}" if note else ""
        print(f"{row['id']} {row['unit']} {place} {row['operator']} {row['kind']}: "
              f"{outcome} ({seconds:.1f} s{extra})", flush=True)
    wall = time.monotonic() - start

    # Timings for sizing the CI run
    with open(args.build / "results.tsv", "w") as record:
        record.write("id\tunit\ttarget\toutcome\tseconds\n")
        for row, outcome, seconds in sorted(results, key=lambda result: result[0]["id"]):
            record.write(f"{row['id']}\t{row['unit']}\t{row['target']}\t{outcome}\t{seconds:.1f}\n")

    # Summary
    def named(*outcomes):
        return sorted(row["id"] for row, outcome, _ in results if outcome in outcomes)

    passed = named("killed")
    failed = named("survived", "time-out", "unresolved", "unanchored")
    leaving = named("no-build", "line gone")
    timed = [seconds for _, outcome, seconds in results if seconds > 0]
    print(f"units: {' '.join(args.units)}, {len(rows)} rows, {args.jobs} jobs, {wall:.0f} s in all")
    if timed:
        print(f"time per mutant: mean {sum(timed) / len(timed):.1f} s, longest {max(timed):.1f} s")
    for label, names in [("survived", named("survived")), ("time-out", named("time-out")),
                         ("unresolved", named("unresolved")), ("unanchored", named("unanchored")),
                         ("waived", named("waived")),
                         ("leave the table (no-build or line gone)", leaving)]:
        if names:
            print(f"{label}: {' '.join(names)}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
