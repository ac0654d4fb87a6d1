#!/usr/bin/env python3
"""Copy of a netlist for eqcheck, without the cells of layout that have no pins."""

import re
import sys
from pathlib import Path

# Tap, fill and decap cells have no Liberty function and no connection, so they are left out
PHYSICAL = re.compile(r"^\s*(TAPCELL|FILLER|DECAP)\w*\s+\\?\S+\s*\(\s*\)\s*;\s*$", re.M)


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: equiv_netlist.py NETLIST COPY")
    source, copy = Path(sys.argv[1]), Path(sys.argv[2])
    text = source.read_text()
    text, dropped = PHYSICAL.subn("", text)
    copy.write_text(text)
    if dropped:
        print(f"equiv: {dropped} tap, fill and decap cells left out of the copy of {source}")


if __name__ == "__main__":
    main()
