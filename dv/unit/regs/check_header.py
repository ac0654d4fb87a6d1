#!/usr/bin/env python3
"""Compare the C register header with the register map package and the counter enum."""
import re
import sys

# RTL names that the header must carry, with IMC_ in front
HEADER_PREFIXES = ("REG_", "TENANT_", "TREG_", "COUNTER_", "CTRL_", "STATUS_", "IRQ_", "WMARK_")
HEADER_NAMES = ("ID_VALUE", "MAP_BASE_RESET", "REC_BASE_RESET", "CTRL_BASE_RESET",
                "DATA_BASE_RESET", "DATA_LIMIT_RESET", "BG_SHARE_RESET", "BG_SHARE_MIN",
                "WEIGHT_RESET", "TRK_CAP_RESET", "TRK_CAP_MAX", "DEMOTE_TOKENS_RESET")
# RTL constants that only the RTL uses
RTL_ONLY = ("PAGE_W", "LIMIT_W", "TRK_CAP_W", "TOKEN_W", "NUM_IRQS")


def sv_number(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'([hdb])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(3), {"h": 16, "d": 10, "b": 2}[match.group(2)])
    if re.fullmatch(r"\d+", text):
        return int(text)
    raise ValueError(f"cannot read SystemVerilog number {text!r}")


def read_package(path):
    values = {}
    pattern = re.compile(r"^\s*localparam\s+(?:logic\s*\[[^\]]*\]|int)\s+(\w+)\s*=\s*([^;]+);")
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            match = pattern.match(line)
            if match and match.group(1) not in RTL_ONLY:
                values[match.group(1)] = sv_number(match.group(2))
            elif match:
                # Widths may be expressions, and only plain numbers are kept
                try:
                    values[match.group(1)] = sv_number(match.group(2))
                except ValueError:
                    values[match.group(1)] = None
    return values


def read_counters(path):
    values = {}
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    body = re.search(r"typedef enum logic \[\d+:0\] \{(.*?)\} counter_e;", text, re.S)
    if not body:
        raise ValueError("counter_e not found in " + path)
    for name, value in re.findall(r"(CNT_\w+)\s*=\s*([^,\s]+)", body.group(1)):
        values[name] = sv_number(value)
    count = re.search(r"localparam int NUM_COUNTERS = (\d+);", text)
    if not count:
        raise ValueError("NUM_COUNTERS not found in " + path)
    values["NUM_COUNTERS"] = int(count.group(1))
    return values


def read_header(path):
    values = {}
    problems = []
    continued = False
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            stripped = line.strip()
            if continued:
                continued = stripped.endswith("\\")
                continue
            if not stripped or stripped.startswith("/*") or stripped in ("#endif",):
                continue
            if stripped in ("#ifndef IMC_REGS_H", "#define IMC_REGS_H"):
                continue
            function_like = re.match(r"#define\s+IMC_\w+\(", stripped)
            if function_like:
                continued = stripped.endswith("\\")
                continue
            match = re.fullmatch(r"#define\s+IMC_(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?", stripped)
            if not match:
                problems.append(f"{path}:{number}: line not understood: {stripped}")
                continue
            values[match.group(1)] = int(match.group(2), 0)
    return values, problems


def main():
    if len(sys.argv) != 4:
        print("usage: check_header.py HEADER REGS_PKG IMC_PKG", file=sys.stderr)
        return 2
    header, problems = read_header(sys.argv[1])
    package = read_package(sys.argv[2])
    counters = read_counters(sys.argv[3])
    expected = {}
    for name, value in package.items():
        if name.startswith(HEADER_PREFIXES) or name in HEADER_NAMES:
            expected[name] = value
        elif name not in RTL_ONLY:
            problems.append(f"{sys.argv[2]}: {name} is neither in the header list nor RTL only")
    expected.update(counters)
    # IRQ_ENABLE holds exactly one enable per interrupt bit
    irq_bits = sorted(value for name, value in package.items() if name.startswith("IRQ_"))
    if irq_bits != list(range(package.get("NUM_IRQS", -1))):
        problems.append(f"IRQ bits {irq_bits} do not fill NUM_IRQS = {package.get('NUM_IRQS')}")
    status_bits = sorted(value for name, value in package.items() if name.startswith("STATUS_"))
    if len(set(status_bits)) != len(status_bits) or status_bits[-1] > 31:
        problems.append(f"STATUS bits {status_bits} overlap or pass bit 31")
    matched = 0
    for name, value in expected.items():
        if name not in header:
            problems.append(f"IMC_{name} missing from the header")
        elif header[name] != value:
            problems.append(f"IMC_{name} is {header[name]:#x} in the header, {value:#x} in the RTL")
        else:
            matched += 1
    for name in header:
        if name not in expected:
            problems.append(f"IMC_{name} in the header has no RTL counterpart")
    for problem in problems:
        print(problem)
    print(f"{matched} passed, {len(problems)} failed")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
