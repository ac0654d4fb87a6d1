#!/usr/bin/env python3
"""Job file of one eqcheck run, written from the reference's findings."""

import argparse
import sys
from pathlib import Path

# Findings after which an x of the reference has to be read as a don't-care
DONT_CARE_KINDS = {"x", "undriven", "full_case", "parallel_case"}

# Findings that stop the check: no reference, or logic that the job cannot compare
REFUSED_KINDS = {"stop", "latch", "async", "z"}


def findings(path):
    kinds = {}
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        kind = line.split()[0].rstrip(":")
        kinds.setdefault(kind, []).append(line)
    return kinds


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--run", required=True, help="run folder, where eqcheck starts")
    parser.add_argument("--top", required=True)
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--clock", action="append", default=[])
    parser.add_argument("--stages", default="")
    parser.add_argument("--wall", type=int, default=3600)
    parser.add_argument("--threads", type=int, default=4)
    args = parser.parse_args()

    run = Path(args.run)
    inputs = run / "in"
    for name in ("ref.v", "net.v", "findings.txt"):
        if not (inputs / name).is_file():
            sys.exit(f"equiv job: {inputs / name} is missing")
    if not args.clock:
        sys.exit("equiv job: no clock given")

    kinds = findings(inputs / "findings.txt")
    refused = sorted(set(kinds) & REFUSED_KINDS)
    if refused:
        for kind in refused:
            print("\n".join(kinds[kind]))
        sys.exit(f"equiv job: the reference has findings the check cannot take: {refused}")
    dont_care = sorted(set(kinds) & DONT_CARE_KINDS)

    lines = [
        "input_paths:",
        "  - ['in/ref.v']",
        "  - ['in/net.v']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted(args.lib)}",
        "mode: replace",
        f"golden_x: {'dont_care' if dont_care else 'free'}",
        "coarse_cells: true",
        f"clock: {quoted(args.clock)}",
        f"budget_wall_s: {args.wall}",
        f"threads: {args.threads}",
        "report_json: report.json",
        "log_file: eqcheck_detail.log",
    ]
    if args.stages:
        lines.append("hints: ['in/stages']")
    (run / "job.yaml").write_text("\n".join(lines) + "\n")

    # Record of what the job lets off, for the summary
    with open(run / "job_notes.txt", "w") as notes:
        for kind in dont_care:
            notes.write(f"golden_x dont_care: {len(kinds[kind])} {kind} findings\n")
        for kind in sorted(set(kinds) - DONT_CARE_KINDS):
            notes.write(f"finding {kind}: {len(kinds[kind])}\n")


if __name__ == "__main__":
    main()
