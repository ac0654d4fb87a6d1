#!/usr/bin/env python3
"""Print the layout figures of each unit folder given (build/pnr/<unit>) and fail on a miss."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text().splitlines()


def read_signoff(path):
    figures = {}
    patterns = [
        (r"cells (\d+)", lambda m: {"cells": int(m[1])}),
        (r"area_um2 ([\d.]+)", lambda m: {"area": float(m[1])}),
        (r"core_um2 ([\d.]+)", lambda m: {"core": float(m[1])}),
        (r"utilization_percent ([\d.]+)", lambda m: {"utilization": float(m[1])}),
        (r"slack (WC|BC) (setup|hold) (-?[\d.]+) failing (\d+)",
         lambda m: {(m[1], m[2]): float(m[3]), (m[1], m[2], "failing"): int(m[4])}),
        (r"unrouted_nets (\d+)", lambda m: {"unrouted": int(m[1])}),
    ]
    for line in read_lines(path):
        if not line.strip():
            continue
        for pattern, take in patterns:
            match = re.fullmatch(pattern, line.strip())
            if match:
                figures.update(take(match))
                break
        else:
            raise ReportError(f"{path}: cannot parse '{line}'")
    needed = ["cells", "area", "core", "utilization", "unrouted"]
    needed += [(corner, check) for corner in CORNERS for check in CHECKS]
    for key in needed:
        if key not in figures:
            raise ReportError(f"{path}: no line for {key}")
    return figures


# The router's report lists each violation as a header line and its place below it
def count_drc(path):
    count = 0
    for line in read_lines(path):
        text = line.strip()
        if not text:
            continue
        if text.startswith("violation type:"):
            count += 1
        elif not re.match(r"(srcs:|bbox\s*=|layer\s|comment:|cutLayer|\(|[A-Za-z0-9_/\[\]\\.]+\s)", text):
            raise ReportError(f"{path}: cannot parse '{line}'")
    return count


def read_unit(folder):
    size = read_lines(folder / "size.txt")
    match = re.fullmatch(r"layout: (\S+), parameters: (.+)", size[0].strip()) if size else None
    if not match:
        raise ReportError(f"{folder / 'size.txt'}: cannot parse its first line")
    top, parameters = match[1], match[2]
    wall = read_lines(folder / "wall_clock.txt")
    match = re.fullmatch(r"wall_clock_s (\d+)", wall[0].strip()) if wall else None
    if not match:
        raise ReportError(f"{folder / 'wall_clock.txt'}: cannot parse its first line")
    reports = folder / "reports" / "asap7" / top / "base"
    figures = read_signoff(reports / "6_signoff.rpt")
    figures["drc"] = count_drc(reports / "5_route_drc.rpt")
    figures.update(top=top, parameters=parameters, wall=int(match[1]))
    return figures


def main(folders):
    failed = False
    header = ("Unit", "Cells", "Area um2", "Util %", "WC setup", "WC hold", "BC setup", "BC hold",
              "DRC", "Unrouted", "Minutes", "Result")
    rows = []
    for folder in map(Path, folders):
        try:
            unit = read_unit(folder)
        except ReportError as error:
            rows.append((folder.name, *["-"] * 10, "no figures"))
            print(f"layout summary: {error}", file=sys.stderr)
            failed = True
            continue
        met = (all(unit[(corner, check)] >= 0 for corner in CORNERS for check in CHECKS)
               and unit["drc"] == 0 and unit["unrouted"] == 0)
        failed |= not met
        rows.append((unit["top"], f"{unit['cells']:,}", f"{unit['area']:,.0f}",
                     f"{unit['utilization']:.1f}",
                     *[f"{unit[(corner, check)]:+.1f}" for corner in CORNERS for check in CHECKS],
                     str(unit["drc"]), str(unit["unrouted"]), f"{unit['wall'] / 60:.0f}",
                     "met" if met else "not met"))
        if unit["parameters"] != "shipped":
            print(f"{unit['top']}: built with {unit['parameters']}")
    widths = [max(len(row[i]) for row in [header, *rows]) for i in range(len(header))]
    for row in [header, *rows]:
        print("  ".join(text.rjust(width) for text, width in zip(row, widths)))
    return 1 if failed else 0


if __name__ == "__main__":
    if len(sys.argv) < 2:
        sys.exit("usage: summary.py UNIT_FOLDER..")
    sys.exit(main(sys.argv[1:]))
