#!/usr/bin/env python3
"""Run the formal proofs and cover runs, and check that every deliberate test bug of formal/bugs.tsv
fails its proof."""

import argparse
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

ROOT = Path(__file__).resolve().parents[1]
FORMAL = ROOT / "formal"
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
from jobslots import JobSlots, start_all  # noqa: E402

# Proof name: .sby file, task, wall-clock limit in seconds. A name ending in -cover is a cover run.
PROOFS = {
    "responses": ("ingress.sby", "responses", 900),
    "locks": ("ingress.sby", "locks", 900),
    "responses-cover": ("ingress.sby", "responses_cover", 900),
    "locks-cover": ("ingress.sby", "locks_cover", 900),
    "ownership": ("alloc.sby", "reset", 900),
    "ownership-cover": ("alloc.sby", "reset_cover", 900),
    "grant": ("memport.sby", "small_any", 600),
    "grant-cover": ("memport.sby", "small_cover", 600),
}

# sby return codes
SBY_OUTCOME = {0: "PASS", 2: "FAIL", 4: "UNKNOWN", 8: "TIMEOUT", 16: "ERROR"}


def sby_copy(sby, directory, rtl):
    """Copy a .sby file into directory with its [files] pointing at absolute paths."""
    text = (FORMAL / sby).read_text()
    section = None
    lines = []
    for line in text.splitlines():
        if line.startswith("["):
            section = line.strip()
        elif section == "[files]" and line.strip():
            fields = line.split()
            if fields[0] == "rtl":
                line = f"rtl {rtl}"
            else:
                line = str(FORMAL / fields[0])
        lines.append(line)
    directory.mkdir(parents=True, exist_ok=True)
    path = directory / sby
    path.write_text("\n".join(lines) + "\n")
    return path


def run_sby(name, sby, task, limit, directory, rtl):
    shutil.rmtree(directory, ignore_errors=True)
    path = sby_copy(sby, directory, rtl)
    command = ["sby", "-f", path.name] + ([task] if task else [])
    start = time.monotonic()
    # The run gets a session of its own, so that a time-out ends all of it. The kernel shares the
    # cores between sessions first, so the run keeps its share however many jobs of CI run in the
    # caller's session. Its limit is wall-clock time and needs that share.
    with open(directory / "sby.log", "w") as log:
        process = subprocess.Popen(command, cwd=directory, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=limit)
            outcome = SBY_OUTCOME.get(code, f"ERROR {code}")
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            outcome = "TIMEOUT"
    seconds = time.monotonic() - start
    step = ""
    text = (directory / "sby.log").read_text(errors="replace")
    found = re.findall(r"(?:Checking assertions in step|Reached induction step) (\d+)", text)
    if found:
        step = found[-1]
    return name, outcome, seconds, step


def read_known(path):
    """Proofs and bugs listed as known issues: name or bug id, then the reason, after a tab."""
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, reason = line.split("\t", 1)
                known[name] = reason
    return known


def read_bugs(path):
    with open(path, newline="") as table:
        lines = [line for line in table if line.strip() and not line.startswith("#")]
    reader = csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE)
    return list(reader)


def unescape(text):
    return text.replace("\\n", "\n").replace("\\t", "\t")


def apply_bug(bug, build):
    """Copy the RTL and apply one bug's replacement, which must match exactly once."""
    rtl = build / "bugs" / bug["id"] / "rtl"
    shutil.rmtree(rtl.parent, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", rtl)
    target = rtl.parent / bug["file"]
    text = target.read_text()
    old = unescape(bug["old"])
    if text.count(old) != 1:
        return None
    target.write_text(text.replace(old, unescape(bug["new"])))
    return rtl


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1,
                        help="runs at once, within make's jobserver when there is one")
    parser.add_argument("--bugs", default=str(FORMAL / "bugs.tsv"))
    parser.add_argument("--only", nargs="*", help="proofs to run, all when absent")
    parser.add_argument("--no-bugs", action="store_true")
    parser.add_argument("--bugs-only", action="store_true")
    parser.add_argument("--known", default=str(FORMAL / "known_issues.txt"))
    args = parser.parse_args()
    known = read_known(Path(args.known))
    build = Path(args.build).resolve()
    names = args.only or list(PROOFS)

    jobs = []
    for name in [] if args.bugs_only else names:
        sby, task, limit = PROOFS[name]
        kind = "cover" if name.endswith("-cover") else "proof"
        jobs.append((kind, name, sby, task, limit, build / name, ROOT / "rtl"))
    failed = []
    if not args.no_bugs:
        for bug in read_bugs(args.bugs):
            if bug["proof"] not in names:
                continue
            sby, task, limit = PROOFS[bug["proof"]]
            rtl = apply_bug(bug, build)
            if rtl is None:
                failed.append(f"bug {bug['id']}: its old text does not match once in {bug['file']}")
                continue
            jobs.append(("bug", bug["id"], sby, task, limit, rtl.parent / "run", rtl))

    # Longest limit first, a proof ahead of a bug with the same limit
    jobs.sort(key=lambda job: (-job[4], job[0] == "bug"))
    futures = start_all(JobSlots(args.jobs), lambda job: run_sby(*job[1:]), jobs)
    kinds = {future: job[0] for future, job in zip(futures, jobs)}
    for future in concurrent.futures.as_completed(futures):
        kind = kinds[future]
        name, outcome, seconds, step = future.result()
        wanted = "FAIL" if kind == "bug" else "PASS"
        if outcome == wanted:
            verdict = "ok"
        elif name in known:
            verdict = f"known issue: {known[name]}"
        else:
            verdict = "FAILED"
            failed.append(f"{kind} {name}: {outcome}, expected {wanted}")
        where = f", step {step}" if step else ""
        print(f"formal: {kind} {name}: {outcome} in {seconds:.0f} s{where} ({verdict})",
              flush=True)

    for line in failed:
        print(f"formal: {line}")
    print(f"formal: {len(jobs)} runs, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
