#!/usr/bin/env python3
"""Draw one-line RTL faults with shuf and append them to the mutant table."""

import argparse
import os
import random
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

SKIP = re.compile(r"^\s*(//|`include|module|endmodule|input|output|parameter|localparam|wire|reg|for\s*\(|"
                  r"end|begin|else\s*begin|always|generate|endgenerate|genvar|integer|\)|\(|case|endcase|default)")


# Lines that only load a constant are left out, because nearly all of them are reset values. The
# replication count of a zero or ones fill may be a name or a parenthesized expression.
CONSTANT_LOAD = re.compile(r"<=\s*(\{\s*(\w+|\([^{}]*\))\s*\{\s*1'b[01]\s*\}\s*\}|[0-9]*'[bdh][0-9a-fA-F_]+|"
                           r"-?[0-9]+'s?d[0-9]+|[0-9]+)\s*;")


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
                if CONSTANT_LOAD.search(text):
                    continue
                if any(old in text.split("//")[0] for old, _ in OPERATORS):
                    lines.append("%s:%d" % (path, number))
    return lines


def shuf(items, count, seed):
    # Bytes from a seeded generator are the random source, so the draw is reproducible.
    source = "build/mutant_seed_%s.bin" % seed
    generator = random.Random(seed)
    with open(source, "wb") as handle:
        handle.write(bytes(generator.getrandbits(8) for _ in range(1 << 16)))
    result = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source],
                            input="\n".join(items), capture_output=True, text=True, check=True)
    return result.stdout.split()


def assignment_index(code):
    """Index of the nonblocking assignment arrow: the first '<=' outside parentheses."""
    depth = 0
    for index, char in enumerate(code):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and code.startswith("<=", index):
            return index
    return -1


def mutate(text):
    code = text.split("//")[0]
    arrow = assignment_index(code)
    for old, new in OPERATORS:
        start = 0
        while True:
            index = code.find(old, start)
            if index < 0:
                break
            if old in ("<=", "<", " < ") and arrow >= 0 and index <= arrow < index + 2:
                start = index + 1
                continue
            if old == "!" and code.startswith("!=", index):
                start = index + 1
                continue
            return text[:index] + new + text[index + len(old):]
    return None


def catching_tests(path, unit):
    """The unit test folder that owns a file: its build target and its test list."""
    base = os.path.basename(path)
    folder = unit
    if unit == "chz":
        tree = ("gdf_chz_tree", "gdf_chz_meas", "gdf_chz_hb", "gdf_chz_rot")
        folder = "chz_tree" if base.startswith(tree) else "chz_streams"
    return "unit-" + folder, os.path.join("dv/unit", folder, "tests.list")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="gigue-dfe")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--groups", default="control,datapath",
                        help="which halves to draw from; a later draw that replaces rows names one")
    args = parser.parse_args()
    os.makedirs("build", exist_ok=True)

    taken = set()
    last_id = 0
    if os.path.exists(args.table):
        with open(args.table) as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if fields[0] != "id" and len(fields) > 2:
                    last_id = max(last_id, int(fields[0]))
                    taken.add(fields[1] + ":" + fields[2])

    groups = {"control": CONTROL_UNITS, "datapath": DATAPATH_UNITS}
    chosen = [groups[name] for name in args.groups.split(",")]
    rows = []
    for group in chosen:
        pool = []
        for unit in group:
            pool += candidate_lines(unit)
        for place in shuf(pool, 4 * args.count, args.seed + "-" + group[0]):
            path, number = place.rsplit(":", 1)
            if place in taken:
                continue
            with open(path) as handle:
                text = handle.read().splitlines()[int(number) - 1]
            new = mutate(text)
            if new is None or new == text:
                continue
            unit = re.match(r"rtl/gdf_([a-z]+)", path).group(1)
            rows.append((path, number, unit, text.strip(), new.strip()))
            if sum(1 for r in rows if r[2] in group) >= args.count // len(chosen):
                break

    exists = os.path.exists(args.table)
    start = last_id + 1
    with open(args.table, "a") as handle:
        if not exists:
            handle.write("id\tfile\tline\tunit\told\tnew\tbuild\ttest\n")
        for index, (path, number, unit, old, new) in enumerate(rows, start):
            build, test = catching_tests(path, unit)
            handle.write("%d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n" % (index, path, number, unit, old, new, build, test))
    print("drew %d mutants into %s" % (len(rows), args.table))
    return 0


if __name__ == "__main__":
    sys.exit(main())
