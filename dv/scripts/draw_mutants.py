#!/usr/bin/env python3
"""Draw one-line RTL faults with shuf and append them to the mutant table."""

import argparse
import os
import re
import subprocess
import sys

CONTROL_UNITS = ["evt", "gcl", "fsm", "cca", "csr"]
DATAPATH_UNITS = ["adc", "chz", "pwr", "ofd", "dss"]

# Fixed operator list, tried in this order on a drawn line.
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    (">=", ">"),
    ("<=", "<"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("~", ""),
    ("!", ""),
    (" & ", " | "),
    (" | ", " & "),
]

SKIP = re.compile(r"^\s*(//|`include|module|endmodule|input|output|parameter|localparam|wire|reg|"
                  r"end|begin|else\s*begin|always|generate|endgenerate|genvar|integer|\)|\(|case|endcase|default)")


def candidate_lines(unit):
    lines = []
    for name in sorted(os.listdir("rtl")):
        if not (name == "gdf_%s.v" % unit or name.startswith("gdf_%s_" % unit)):
            continue
        path = os.path.join("rtl", name)
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                if SKIP.match(text) or "<=" not in text and "=" not in text and "?" not in text:
                    continue
                if any(old in text.split("//")[0] for old, _ in OPERATORS):
                    lines.append("%s:%d" % (path, number))
    return lines


def shuf(items, count, seed):
    # A repeated seed string is the random source, so the draw is reproducible.
    source = "build/mutant_seed_%s.txt" % seed
    with open(source, "w") as handle:
        handle.write((seed + "\n") * 65536)
    result = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source],
                            input="\n".join(items), capture_output=True, text=True, check=True)
    return result.stdout.split()


def mutate(text):
    code = text.split("//")[0]
    for old, new in OPERATORS:
        if old in code:
            index = code.index(old)
            if old == "<=" and re.match(r"^\s*\w[\w\[\]:+\-*]*\s*<=", code):
                # A nonblocking assignment, not a compare.
                later = code.find("<=", index + 2)
                if later < 0:
                    continue
                index = later
            return text[:index] + new + text[index + len(old):]
    return None


def catching_test(path, unit):
    """The unit test folder that owns a file, and its first test."""
    base = os.path.basename(path)
    folder = unit
    if unit == "chz":
        tree = ("gdf_chz_tree", "gdf_chz_meas", "gdf_chz_hb", "gdf_chz_rot")
        folder = "chz_tree" if base.startswith(tree) else "chz"
    list_path = os.path.join("dv/unit", folder, "tests.list")
    with open(list_path) as handle:
        first = next(line.split()[0] for line in handle if line.strip() and not line.startswith("#"))
    return "unit-" + folder, first


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="gigue-dfe")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    args = parser.parse_args()
    os.makedirs("build", exist_ok=True)

    rows = []
    for group in (CONTROL_UNITS, DATAPATH_UNITS):
        pool = []
        for unit in group:
            pool += candidate_lines(unit)
        for place in shuf(pool, 4 * args.count, args.seed + "-" + group[0]):
            path, number = place.rsplit(":", 1)
            with open(path) as handle:
                text = handle.read().splitlines()[int(number) - 1]
            new = mutate(text)
            if new is None or new == text:
                continue
            unit = re.match(r"rtl/gdf_([a-z]+)", path).group(1)
            rows.append((path, number, unit, text.strip(), new.strip()))
            if sum(1 for r in rows if r[2] in group) >= args.count // 2:
                break

    exists = os.path.exists(args.table)
    start = 1
    if exists:
        with open(args.table) as handle:
            start = sum(1 for line in handle if line.strip() and not line.startswith("id\t"))  + 1
    with open(args.table, "a") as handle:
        if not exists:
            handle.write("id\tfile\tline\tunit\told\tnew\tbuild\ttest\n")
        for index, (path, number, unit, old, new) in enumerate(rows, start):
            build, test = catching_test(path, unit)
            handle.write("%d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n" % (index, path, number, unit, old, new, build, test))
    print("drew %d mutants into %s" % (len(rows), args.table))
    return 0


if __name__ == "__main__":
    sys.exit(main())
