#!/usr/bin/env python3
"""Summarize a hierarchical yosys synth_stat.txt by module: cells, flops, macros, arithmetic cells."""

import re
import sys

MODULE = re.compile(r"^=== (.+) ===$")
CELL = re.compile(r"^\s+(\d+)\s+(\S+)\s+([A-Za-z_$\\][\w$\\]*)\s*$")
INSTANCE = re.compile(r"^\s+(\d+)\s+(\S+)\s+(?:\$paramod\S*|\\?gdf_\S+)\s*$")


def kind(cell):
    if cell.startswith("fake"):
        return "macro"
    if cell.startswith(("DFF", "ASYNC_DFF", "SDF", "DHL", "DLL", "ICG")):
        return "flop"
    if cell.startswith(("XOR", "XNOR", "MAJ", "FA", "HA")):
        return "arith"
    if cell.startswith(("BUF", "INV", "HB", "TIE")):
        return "buffer"
    return "logic"


def main():
    if len(sys.argv) != 2:
        print("usage: stat_summary.py synth_stat.txt")
        return 2
    modules = {}
    current = None
    with open(sys.argv[1]) as handle:
        for line in handle:
            match = MODULE.match(line.rstrip())
            if match:
                current = modules.setdefault(match.group(1), {})
                continue
            if current is None or "Chip area" in line or "cells" in line.split()[-1:]:
                continue
            match = CELL.match(line)
            if match and "_ASAP7_" in match.group(3) or (match and match.group(3).startswith("fake")):
                group = kind(match.group(3))
                current[group] = current.get(group, 0) + int(match.group(1))
                area = float(match.group(2)) if match.group(2) != "-" else 0.0
                current[group + "_area"] = current.get(group + "_area", 0.0) + area
    if not modules:
        print("FAIL no module statistics in " + sys.argv[1])
        return 1
    print("%-60s %8s %7s %6s %7s %7s %6s" % ("module (own cells, submodules excluded)", "cells",
                                             "flops", "macros", "arith", "logic", "flop%"))
    for name, counts in sorted(modules.items(), key=lambda item: -sum(
            value for key, value in item[1].items() if not key.endswith("_area"))):
        cells = sum(value for key, value in counts.items() if not key.endswith("_area"))
        area = sum(value for key, value in counts.items() if key.endswith("_area"))
        flop_share = 100.0 * counts.get("flop_area", 0.0) / area if area else 0.0
        print("%-60s %8d %7d %6d %7d %7d %5.0f%%" % (
            name[:60], cells, counts.get("flop", 0), counts.get("macro", 0),
            counts.get("arith", 0), counts.get("logic", 0) + counts.get("buffer", 0), flop_share))
    return 0


if __name__ == "__main__":
    sys.exit(main())
