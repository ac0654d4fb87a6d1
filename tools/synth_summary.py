#!/usr/bin/env python3
"""Summary of one gatesyn run and of the second timing of its netlist, in summary.txt."""

import re
import sys
from pathlib import Path

MACRO_PREFIXES = ("fakeram", "fakeregfile")
WORST_PATHS = 10

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$")
CELL_LINE = re.compile(r"^\s*(\d+)\s+([0-9.]+)\s+(\S+)$")
ESTIMATE_MET = re.compile(r"FLOW-040\].*the clock of (\d+) ps is met with (\d+) ps to spare")
ESTIMATE_MISSED = re.compile(r"FLOW-040\].*the clock of (\d+) ps is missed by (\d+) ps")
WARNING = re.compile(r"^Warning: \[([A-Z]+-[0-9]+)\]")

RESULT_KEYS = ("cells", "registers", "area", "worst slack", "total negative slack", "cpu",
               "peak memory")
# The note that gatesyn adds under the slacks when one is negative
RESULT_NOTE = "slacks are by ideal clocks and wires by fan-out alone"
CELL_OTHER = re.compile(r"^(=== \S+ ===|\s*\d+\s+- (ports|port bits)|\s*\d+\s+[0-9.]+\s+cells"
                        r"|\s*Chip area for module .*|\s*of which used for sequential elements: .*)$")


class ReportError(Exception):
    pass


def report_lines(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    lines = [line.rstrip("\n") for line in path.read_text().splitlines()]
    lines = [line for line in lines if line.strip() and not line.startswith("# generated-by")]
    if not lines:
        raise ReportError(f"{path} is empty")
    return lines


def read_results(path):
    results = {}
    for number, line in enumerate(report_lines(path), 1):
        keys = [key for key in RESULT_KEYS if line.startswith(key + " ")]
        if keys:
            key = max(keys, key=len)
            results[key] = line[len(key) + 1:].strip()
        elif not line.startswith(RESULT_NOTE):
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    for key in RESULT_KEYS:
        if key not in results:
            raise ReportError(f"{path}: no '{key}' line")
    if results["worst slack"] == "none":
        raise ReportError(f"{path}: no path was timed, so the constraints did not apply")
    return results


def read_macros(path):
    # One flat module is expected: a second section would mean kept hierarchy, counted twice.
    lines = report_lines(path)
    sections = [line for line in lines if line.startswith("===")]
    if len(sections) != 1:
        raise ReportError(f"{path}: expected one module section, found {len(sections)}")
    macros = {}
    for number, line in enumerate(lines, 1):
        if CELL_OTHER.match(line):
            continue
        match = CELL_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        if match.group(3).startswith(MACRO_PREFIXES):
            name = match.group(3)
            macros[name] = macros.get(name, 0) + int(match.group(1))
    return macros


def read_endpoints(path):
    endpoints = []
    for number, line in enumerate(report_lines(path), 1):
        match = ENDPOINT.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        endpoints.append((float(match.group(2)), match.group(3), match.group(1)))
    return sorted(endpoints, key=lambda item: item[0])


def read_estimate(path):
    lines = [line for line in report_lines(path) if "FLOW-040]" in line]
    if len(lines) != 1:
        raise ReportError(f"{path}: expected one FLOW-040 note, found {len(lines)}")
    met = ESTIMATE_MET.search(lines[0])
    if met:
        return int(met.group(2))
    missed = ESTIMATE_MISSED.search(lines[0])
    if missed:
        return -int(missed.group(2))
    raise ReportError(f"{path}: unparsed FLOW-040 note: {lines[0]}")


def read_warnings(path):
    warnings = {}
    for line in report_lines(path):
        match = WARNING.match(line)
        if match:
            warnings[match.group(1)] = warnings.get(match.group(1), 0) + 1
    return warnings


def register_name(pin):
    # u_x.count_r[3]$_SDFFE_PP0P_/D -> u_x.count_r[3]
    return re.sub(r"\$_[A-Za-z0-9_]+/[A-Za-z]+$", "", pin)


def check_worst(path, endpoints, results):
    worst = endpoints[0][0]
    reported = float(results["worst slack"])
    if abs(worst - reported) > 0.1:
        raise ReportError(f"{path}: worst endpoint {worst} ps disagrees with the result "
                          f"{reported} ps")


def failing_count(endpoints):
    return sum(1 for item in endpoints if item[0] < 0)


def main():
    if len(sys.argv) != 3:
        print("usage: synth_summary.py BUILD_DIR SOURCE_LIST", file=sys.stderr)
        return 2
    folder = Path(sys.argv[1])
    top = folder.name

    try:
        results = read_results(folder / "results.txt")
        macros = read_macros(folder / "cells.txt")
        endpoints = read_endpoints(folder / "endpoints.txt")
        bare = read_endpoints(folder / "endpoints_no_wires.txt")
        estimate = read_estimate(folder / "synth.log")
        warnings = read_warnings(folder / "synth.log")
        netlist_results = read_results(folder / "netlist_results.txt")
        netlist = read_endpoints(folder / "netlist_endpoints.txt")
        netlist_bare = read_endpoints(folder / "netlist_endpoints_no_wires.txt")
        netlist_warnings = read_warnings(folder / "netlist_timing.log")
        for name in ("timing.txt", "estimate.txt", "netlist_timing.txt"):
            report_lines(folder / name)
        if not (folder / f"{top}.v").is_file():
            raise ReportError(f"{folder}/{top}.v: no netlist")
        check_worst(folder / "endpoints.txt", endpoints, results)
        check_worst(folder / "netlist_endpoints.txt", netlist, netlist_results)
        # Every timing must see the same endpoints, or one of them hides a path.
        names = {end for _, _, end in endpoints}
        for path, timing in (("endpoints_no_wires.txt", bare),
                             ("netlist_endpoints.txt", netlist),
                             ("netlist_endpoints_no_wires.txt", netlist_bare)):
            if {end for _, _, end in timing} != names:
                raise ReportError(f"{folder}/{path}: its endpoints differ from those of "
                                  f"endpoints.txt")
    except ReportError as error:
        print(f"synthesis summary of {top}: {error}", file=sys.stderr)
        return 2

    # Each endpoint at its lowest slack of the four timings
    lowest = {}
    for timing in (endpoints, bare, netlist, netlist_bare):
        for slack, start, end in timing:
            if end not in lowest or slack < lowest[end][0]:
                lowest[end] = (slack, start, end)
    merged = sorted(lowest.values(), key=lambda item: item[0])
    worst = merged[0][0]
    failing = failing_count(merged)
    all_warnings = dict(warnings)
    for code, count in netlist_warnings.items():
        all_warnings[code] = all_warnings.get(code, 0) + count

    lines = [
        f"top                      {top}",
        f"source list              {sys.argv[2]}",
        f"cells                    {results['cells']}",
        f"registers                {results['registers']}",
        f"macros                   {sum(macros.values())}"
        + "".join(f"  {name} x{count}" for name, count in sorted(macros.items())),
        f"area (um2)               {results['area']}",
        f"worst setup slack (ps)   {worst:.1f}",
        f"failing endpoints        {failing} of {len(merged)}",
        f"synthesis report (ps)    {endpoints[0][0]:.1f}, {failing_count(endpoints)} failing, "
        f"total {float(results['total negative slack']):.1f}",
        f"  without wires (ps)     {bare[0][0]:.1f}, {failing_count(bare)} failing",
        f"netlist timed (ps)       {netlist[0][0]:.1f}, {failing_count(netlist)} failing, "
        f"total {float(netlist_results['total negative slack']):.1f}",
        f"  without wires (ps)     {netlist_bare[0][0]:.1f}, {failing_count(netlist_bare)} failing",
        f"layout estimate (ps)     {estimate}",
        f"run time                 {results['cpu']} of CPU, {results['peak memory']} peak",
        f"warnings in logs         {sum(all_warnings.values())}"
        + "".join(f"  {code} x{count}" for code, count in sorted(all_warnings.items())),
        "",
        f"{'slack':>8}  start -> end",
    ]
    for slack, start, end in merged[:WORST_PATHS]:
        lines.append(f"{slack:8.1f}  {register_name(start)} -> {register_name(end)}")
    text = "\n".join(lines) + "\n"
    (folder / "summary.txt").write_text(text)
    print(text, end="")

    if failing:
        print(f"timing of {top}: {failing} failing endpoints, worst {worst:.1f} ps")
        return 1
    print(f"timing of {top}: met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
