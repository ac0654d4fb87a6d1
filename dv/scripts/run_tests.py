#!/usr/bin/env python3
"""Run top-level tests in a simulator, check each DRAM image, and summarize."""

import argparse
import os
import re
import shlex
import subprocess
import sys
import time

from jobslots import JobSlots, start_all

HERE = os.path.dirname(os.path.abspath(__file__))


def known_issues(path):
    issues = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for text in handle:
                text = text.strip()
                if text and not text.startswith("#"):
                    name, _, reason = text.partition(" ")
                    issues[name] = reason.strip()
    return issues


def run_one(args, test, seed, random_state):
    out = os.path.join(args.out, f"{test}_{seed}")
    os.makedirs(out, exist_ok=True)
    for name in os.listdir(out):
        if name.endswith(".img"):
            os.remove(os.path.join(out, name))
    command = shlex.split(args.sim.replace("{out}", out))
    command += [f"+test={test}", f"+seed={seed}", f"+out={out}"]
    if random_state:
        command += shlex.split(args.random_state.format(seed=seed))
    start = time.time()
    with open(os.path.join(out, "sim.log"), "w") as log:
        try:
            code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=args.timeout).returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    seconds = time.time() - start
    with open(os.path.join(out, "sim.log")) as log:
        text = log.read()
    result = re.search(r"^RESULT: (PASS|FAIL).*$", text, re.M)
    # Runs of spaces collapsed, because Verilator pads a string picked by ?: to the longer choice
    covers = {" ".join(m.group(1).split()): int(m.group(2))
              for m in re.finditer(r"^cover: (.*) = (\d+)$", text, re.M)}
    lines = [m.group(0) for m in re.finditer(r"^(\S[^\n]*: .*(PASS|FAIL).*)$", text, re.M)
             if not m.group(0).startswith("RESULT")]
    notes = []
    passed = code == 0 and result is not None and result.group(1) == "PASS"
    if code != 0:
        notes.append(f"simulator exit {code}")
    if result is None:
        notes.append("no RESULT line")
    elif result.group(1) != "PASS":
        notes.append(result.group(0))

    # Image check after every test, also when the simulation failed, for the record
    dram = os.path.join(out, "dram.img")
    model = os.path.join(out, "model.img")
    checks = []
    if os.path.exists(dram) and os.path.exists(model):
        checks.append(([dram, model], []))
        for name in sorted(os.listdir(out)):
            if name.startswith("dram_flush") and name.endswith(".img"):
                checks.append(([os.path.join(out, name), model], ["--no-data"]))
            if name.startswith("dram_error") and name.endswith(".img"):
                checks.append(([os.path.join(out, name), model], ["--no-data", "--after-errors"]))
    else:
        passed = False
        notes.append("no DRAM or model image")
    for (dram_path, model_path), extra in checks:
        checker = subprocess.run([sys.executable, os.path.join(HERE, "check_image.py"),
                                  "--dram", dram_path, "--model", model_path] + extra,
                                 capture_output=True, text=True)
        with open(os.path.join(out, "check.log"), "a") as log:
            log.write(checker.stdout + checker.stderr)
        line = checker.stdout.strip().splitlines()[-1] if checker.stdout.strip() else ""
        if checker.returncode != 0:
            passed = False
            notes.append(f"{os.path.basename(dram_path)}: {line or 'checker crashed'}")
    return passed, notes, lines, seconds, covers


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True,
                        help="simulation command, without plusargs; {out} is the test's folder")
    parser.add_argument("--random-state", default="",
                        help="arguments for a random start state, {seed} is replaced")
    parser.add_argument("--out", default="build/dv", help="output folder")
    parser.add_argument("--known", default="", help="known-issues list")
    parser.add_argument("--cover", default="", help="cover points to report")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1,
                        help="tests run at once, within make's jobserver when there is one")
    parser.add_argument("tests", nargs="+", help="NAME:SEED or NAME:SEED:random")
    args = parser.parse_args()

    issues = known_issues(args.known)
    passed = failed = known = 0
    totals = {}
    specs = []
    for spec in args.tests:
        parts = spec.split(":")
        specs.append((parts[0], int(parts[1]) if len(parts) > 1 else 1,
                      len(parts) > 2 and parts[2] == "random"))
    futures = start_all(JobSlots(args.jobs), lambda spec: run_one(args, *spec), specs)
    for (test, seed, _), future in zip(specs, futures):
        ok, notes, lines, seconds, covers = future.result()
        for name, hits in covers.items():
            totals[name] = totals.get(name, 0) + hits
        for line in lines:
            print(f"    {line}")
        if ok:
            passed += 1
            print(f"PASS {test} seed {seed} ({seconds:.0f} s)")
        elif test in issues:
            known += 1
            print(f"KNOWN {test} seed {seed} ({seconds:.0f} s): {'; '.join(notes)} "
                  f"[known issue: {issues[test]}]")
        else:
            failed += 1
            print(f"FAIL {test} seed {seed} ({seconds:.0f} s): {'; '.join(notes)}")
        sys.stdout.flush()
    if args.cover:
        with open(args.cover) as handle:
            points = [" ".join(t.split()) for t in handle if t.strip() and not t.startswith("#")]
        missed = [p for p in points if not totals.get(p)]
        with open(os.path.join(args.out, "cover.txt"), "w") as handle:
            for point in points:
                handle.write(f"{totals.get(point, 0):8d}  {point}\n")
        print(f"cover points: {len(points) - len(missed)} of {len(points)} reached "
              f"(list in {os.path.join(args.out, 'cover.txt')})")
        for point in missed:
            print(f"    not reached: {point}")
    if known:
        print(f"{known} known issues failed as listed")
    print(f"top: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
