#!/usr/bin/env python3
"""Apply each deliberate test bug of the bound checkers to a copy of the RTL and run its test."""

import argparse
import csv
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def read_rows(path):
    with open(path) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE))


def run_row(args, row):
    work = os.path.abspath(os.path.join(args.out, row["id"]))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for folder in ("rtl", "dv", "formal"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(work, folder))

    # The fault must replace exactly one occurrence, or the row no longer applies
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        text = handle.read()
    if text.count(row["old"]) != 1:
        return "does not apply", 0.0
    with open(target, "w") as handle:
        handle.write(text.replace(row["old"], row["new"]))

    out = os.path.join(work, "run")
    os.makedirs(out)
    command = shlex.split(args.sim) + [f"+test={row['test']}", f"+seed={row['seed']}",
                                       f"+out={out}"]
    start = time.time()
    with open(os.path.join(work, "sim.log"), "w") as log:
        try:
            subprocess.run(command, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                           timeout=args.timeout)
        except subprocess.TimeoutExpired:
            return "time-out", time.time() - start
    seconds = time.time() - start
    with open(os.path.join(work, "sim.log")) as log:
        text = log.read()
    fired = re.search(r"u_props\.(\w+\[\d+\]\.)?" + re.escape(row["assertion"]) + r"\b", text)
    return ("caught" if fired else "missed"), seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True,
                        help="simulation command of the top-level testbench, without plusargs")
    parser.add_argument("--table", default=os.path.join(ROOT, "formal/sva/bugs.tsv"))
    parser.add_argument("--out", default=os.path.join(ROOT, "build/sva_bugs"))
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per run")
    parser.add_argument("ids", nargs="*", help="rows to run, all by default")
    args = parser.parse_args()

    rows = [row for row in read_rows(args.table) if not args.ids or row["id"] in args.ids]
    failed = 0
    for row in rows:
        outcome, seconds = run_row(args, row)
        if outcome != "caught":
            failed += 1
        print(f"{row['id']} {row['property']}: {row['test']} seed {row['seed']}, "
              f"{row['assertion']} {outcome} ({seconds:.0f} s)")
        sys.stdout.flush()
    print(f"sva bugs: {len(rows) - failed} caught, {failed} not caught")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
