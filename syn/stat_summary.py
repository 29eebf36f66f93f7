#!/usr/bin/env python3
"""Summarize a hierarchical yosys synth_stat.txt by module: cells, flops, macros, arithmetic cells."""

import re
import sys

MODULE = re.compile(r"^=== (.+) ===$")
CELL = re.compile(r"^\s+(\d+)\s+(\S+)\s+([A-Za-z_$\\][\w$\\]*)\s*$")
SUBMODULE = re.compile(r"^\s+(\d+)\s+-\s+(\$paramod\S*|\\?gdf_\S+)\s*$")
GROUPS = ("flop", "macro", "arith", "logic", "buffer")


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


def totals(modules, name, cache):
    """Counts of a module with every submodule instance included."""
    if name not in cache:
        own = modules.get(name, {})
        result = {group: own.get(group, 0) for group in GROUPS}
        for child, count in own.get("children", {}).items():
            child_totals = totals(modules, child.lstrip("\\"), cache)
            for group in GROUPS:
                result[group] += count * child_totals[group]
        cache[name] = result
    return cache[name]


def print_units(modules, parent=None):
    """Each module instantiated by the top (or by parent), with its submodules and instance count."""
    children = set()
    for counts in modules.values():
        children.update(child.lstrip("\\") for child in counts.get("children", {}))
    tops = [name for name in modules if name not in children and modules[name].get("children")]
    if parent:
        tops = [name for name in modules if parent in name and modules[name].get("children")][:1]
    cache = {}
    print("%-60s %5s %8s %7s %6s %7s" % ("submodule of " + (tops[0][:20] if tops else "?") +
                                         " (all instances, submodules included)",
                                         "inst", "cells", "flops", "macros", "arith"))
    for top in tops:
        for child, count in sorted(modules[top]["children"].items(),
                                   key=lambda item: -item[1] * sum(
                                       totals(modules, item[0].lstrip("\\"), cache).values())):
            result = totals(modules, child.lstrip("\\"), cache)
            print("%-60s %5d %8d %7d %6d %7d" % (
                child.lstrip("\\")[:60], count, count * sum(result.values()), count * result["flop"],
                count * result["macro"], count * result["arith"]))
        result = totals(modules, top, cache)
        print("%-60s %5d %8d %7d %6d %7d" % (top[:60], 1, sum(result.values()), result["flop"],
                                              result["macro"], result["arith"]))


def main():
    if len(sys.argv) not in (2, 3):
        print("usage: stat_summary.py synth_stat.txt [module whose submodules are listed]")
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
            match = SUBMODULE.match(line)
            if match:
                children = current.setdefault("children", {})
                children[match.group(2)] = children.get(match.group(2), 0) + int(match.group(1))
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
    print_units(modules, sys.argv[2] if len(sys.argv) == 3 else None)
    print()
    print("%-60s %8s %7s %6s %7s %7s %6s" % ("module (own cells, submodules excluded)", "cells",
                                             "flops", "macros", "arith", "logic", "flop%"))
    for name, counts in sorted(modules.items(), key=lambda item: -sum(
            item[1].get(group, 0) for group in GROUPS)):
        cells = sum(counts.get(group, 0) for group in GROUPS)
        area = sum(counts.get(group + "_area", 0.0) for group in GROUPS)
        flop_share = 100.0 * counts.get("flop_area", 0.0) / area if area else 0.0
        print("%-60s %8d %7d %6d %7d %7d %5.0f%%" % (
            name[:60], cells, counts.get("flop", 0), counts.get("macro", 0),
            counts.get("arith", 0), counts.get("logic", 0) + counts.get("buffer", 0), flop_share))
    return 0


if __name__ == "__main__":
    sys.exit(main())
