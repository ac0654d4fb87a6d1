#!/usr/bin/env python3
"""Line and branch coverage of rtl/ and the test plan's cover points, from the Verilator runs."""

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

TARGET = 90.0


def read_exclusions(path):
    """Lines 'FILE:LINE reason' or 'FILE:FIRST-LAST reason'; every exclusion needs a reason."""
    excluded = collections.defaultdict(set)
    if not path or not os.path.exists(path):
        return excluded
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            place, _, reason = text.partition(" ")
            name, _, lines = place.rpartition(":")
            if not name or not reason.strip():
                sys.exit(f"coverage: {path}:{number}: an exclusion needs FILE:LINE and a reason")
            first, _, last = lines.partition("-")
            excluded[name].update(range(int(first), int(last or first) + 1))
    return excluded


def parse_info(path, root, excluded):
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    name = None
    with open(path) as handle:
        for text in handle:
            text = text.strip()
            if text.startswith("SF:"):
                name = os.path.relpath(os.path.abspath(text[3:]), root)
            elif name is None or not name.startswith("rtl/") or name.startswith("rtl/macros/"):
                continue
            elif text.startswith("DA:"):
                line, hits = text[3:].split(",")[:2]
                if int(line) not in excluded[name]:
                    lines[name][int(line)] = max(lines[name].get(int(line), 0), int(hits))
            elif text.startswith("BRDA:"):
                line, block, branch, hits = text[5:].split(",")
                if int(line) not in excluded[name]:
                    key = (int(line), block, branch)
                    taken = 0 if hits == "-" else int(hits)
                    branches[name][key] = max(branches[name].get(key, 0), taken)
            elif text == "end_of_record":
                name = None
    return lines, branches


def read_cover_points(points_path, files):
    """Hits of each cover point, summed over the logs of the runs that wrote the coverage files.

    Returns the points and their hits, or an error. The testbench prints only the points a test
    reached, so a log counts only when it holds the testbench's RESULT line."""
    if not points_path or not os.path.exists(points_path):
        return None, f"no cover point list at {points_path}"
    with open(points_path) as handle:
        points = [" ".join(text.split()) for text in handle if text.strip() and not text.startswith("#")]
    if not points:
        return None, f"{points_path} lists no cover point"
    hits = dict.fromkeys(points, 0)
    for data in files:
        log_path = os.path.join(os.path.dirname(data), "sim.log")
        if not os.path.exists(log_path):
            return None, f"no sim.log next to {data}"
        with open(log_path, errors="replace") as handle:
            text = handle.read()
        if not re.search(r"^RESULT: (PASS|FAIL)", text, re.M):
            return None, f"{log_path} has no RESULT line, so its cover points are unknown"
        # Verilator pads a string picked by ?: to the longer choice ("same-ID  reads"), so names
        # are compared with their runs of spaces collapsed
        for match in re.finditer(r"^cover: (.*) = (\d+)$", text, re.M):
            name = " ".join(match.group(1).split())
            if name in hits:
                hits[name] += int(match.group(2))
    return hits, None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", nargs="+", required=True, help="coverage.dat files or globs")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--exclusions", default="", help="excluded lines, each with a reason")
    parser.add_argument("--known", default="", help="known-issues list")
    parser.add_argument("--cover-points", required=True,
                        help="cover points of the test plan, read from the sim.log of each run")
    parser.add_argument("--runs", nargs="*", default=[],
                        help="NAME:SEED[:random] of every run that must have left coverage data")
    args = parser.parse_args()

    root = os.getcwd()
    files = sorted({f for pattern in args.data for f in glob.glob(pattern)})
    if not files:
        print("coverage: FAILED, no coverage data found")
        return 1
    folders = {os.path.basename(os.path.dirname(f)) for f in files}
    absent = [run for run in args.runs if "_".join(run.split(":")[:2]) not in folders]
    if absent:
        print(f"coverage: FAILED, no coverage data from {' '.join(absent)}")
        return 1
    os.makedirs(args.out, exist_ok=True)
    # Lines from the line points, branches from the if/else and case arms
    infos = {}
    for kind in ("line", "branch"):
        infos[kind] = os.path.join(args.out, f"{kind}.info")
        result = subprocess.run(["verilator_coverage", "--filter-type", kind, "--write-info",
                                 infos[kind]] + files, capture_output=True, text=True)
        if result.returncode != 0 or not os.path.exists(infos[kind]):
            print(result.stdout + result.stderr)
            print("coverage: FAILED, verilator_coverage could not merge the data")
            return 1

    excluded = read_exclusions(args.exclusions)
    lines, _ = parse_info(infos["line"], root, excluded)
    _, branches = parse_info(infos["branch"], root, excluded)
    if not lines:
        print("coverage: FAILED, the data holds no line of rtl/")
        return 1

    # Per unit folder, then the total
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for name in set(lines) | set(branches):
        unit = os.path.dirname(name)
        units[unit][0] += sum(1 for hits in lines[name].values() if hits)
        units[unit][1] += len(lines[name])
        units[unit][2] += sum(1 for hits in branches[name].values() if hits)
        units[unit][3] += len(branches[name])
    total = [sum(column) for column in zip(*units.values())]

    def percent(hit, count):
        return 100.0 * hit / count if count else 100.0

    report = [f"{'unit':<16} {'lines':>16} {'branches':>16}"]
    for unit in sorted(units) + ["total"]:
        hit_lines, all_lines, hit_branches, all_branches = total if unit == "total" else units[unit]
        report.append(f"{unit:<16} {hit_lines:>6}/{all_lines:<6} {percent(hit_lines, all_lines):5.1f}%"
                      f" {hit_branches:>5}/{all_branches:<5} {percent(hit_branches, all_branches):5.1f}%")
    with open(os.path.join(args.out, "coverage.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report))

    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    known = set()
    if args.known and os.path.exists(args.known):
        with open(args.known) as handle:
            known = {text.split()[0] for text in handle if text.strip() and not text.startswith("#")}
    status = 0
    for what, value in (("lines", line_percent), ("branches", branch_percent)):
        if value >= TARGET:
            print(f"coverage: {what} {value:.1f}% meets the {TARGET:.0f}% target")
        elif f"coverage_{what}" in known:
            print(f"coverage: {what} {value:.1f}% misses the {TARGET:.0f}% target "
                  f"[known issue: coverage_{what}]")
        else:
            print(f"coverage: {what} {value:.1f}% misses the {TARGET:.0f}% target")
            status = 1

    # Every cover point of the test plan must be reached in these runs
    hits, error = read_cover_points(args.cover_points, files)
    if error:
        print(f"coverage: FAILED, {error}")
        return 1
    missed = [point for point, count in hits.items() if not count]
    with open(os.path.join(args.out, "cover.txt"), "w") as handle:
        for point, count in hits.items():
            handle.write(f"{count:8d}  {point}\n")
    for point in missed:
        print(f"coverage: cover point not reached: {point}")
    if missed:
        print(f"coverage: cover points {len(hits) - len(missed)} of {len(hits)} reached, FAILED")
        status = 1
    else:
        print(f"coverage: cover points {len(hits)} of {len(hits)} reached in {len(files)} runs")
    return status


if __name__ == "__main__":
    sys.exit(main())
