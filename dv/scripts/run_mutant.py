#!/usr/bin/env python3
"""Apply one mutant of the table to a copy of the tree and run the test that should catch it."""

import argparse
import csv
import os
import shutil
import subprocess
import sys


def load_row(table, row_id):
    """The row of the table with this id, or None."""
    with open(table) as handle:
        rows = {row["id"]: row for row in csv.DictReader(handle, delimiter="\t")}
    return rows.get(row_id)


def apply_row(row, root, name):
    """Apply the fault of a row to the copy of the tree under root, and say if it was applied."""
    path = os.path.join(root, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    # The recorded line, or the one line with the same text if edits above it moved it. Text that
    # stands on several other lines cannot be told apart, so that row's line counts as gone.
    recorded = int(row["line"]) - 1
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    if recorded in matches:
        index = recorded
    elif len(matches) == 1:
        index = matches[0]
    else:
        print("FAIL %s: the line is gone from %s" % (name, row["file"]))
        return False
    if index != recorded:
        print("%s: line moved from %d to %d" % (name, recorded + 1, index + 1))
    lines[index] = lines[index].replace(row["old"], row["new"])
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("id")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    name = "mutant-" + args.id

    row = load_row(args.table, args.id)
    if row is None:
        print("FAIL %s: no such row" % name)
        return 1

    copy = os.path.abspath(os.path.join("build", "mutants", args.id))
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in ("rtl", "dv", "scripts", "syn", "Makefile"):
        if os.path.isdir(item):
            shutil.copytree(item, os.path.join(copy, item))
        elif os.path.exists(item):
            shutil.copy(item, copy)

    if not apply_row(row, copy, name):
        return 1

    known = set()
    if os.path.exists("dv/known_failures.txt"):
        with open("dv/known_failures.txt") as handle:
            known = {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}

    # A test that already fails on the unchanged design cannot count as a catch.
    tests = []
    with open(os.path.join(copy, row["test"])) as handle:
        for line in handle:
            test, _, command = line.strip().partition(" ")
            if test and not test.startswith("#") and test not in known:
                tests.append((test, command))
    if not tests:
        print("FAIL %s: no tests in %s" % (name, row["test"]))
        return 1

    # Prefer a build-only target where the unit's fragment has one, so a build is told from a test.
    target = row["build"]
    folder = row["test"].rsplit("/", 1)[0]
    with open(os.path.join(copy, folder, "unit.mk")) as handle:
        if (target + "-build:") in handle.read():
            target += "-build"
    # Copies share the compiler cache of the tree. Generated files that name a
    # source path still differ from copy to copy and are compiled again.
    env = dict(os.environ, ROOT=copy)
    env.setdefault("CCACHE_DIR", os.path.abspath(os.path.join("build", "ccache")))
    env.setdefault("CCACHE_BASEDIR", os.getcwd())
    build = subprocess.run(["make", "-s", "-C", copy, target], env=env,
                           capture_output=True, text=True, timeout=args.timeout)
    if build.returncode != 0:
        print(build.stdout[-2000:] + build.stderr[-2000:])
        print("FAIL %s: mutant does not build, so it is not a kill" % name)
        return 1
    for test, command in tests:
        try:
            run = subprocess.run(command, shell=True, cwd=copy, env=env,
                                 capture_output=True, text=True, timeout=args.timeout)
        except subprocess.TimeoutExpired:
            print("%s: wall-clock time-out, not a kill" % test)
            continue
        last = (run.stdout.strip().splitlines() or [""])[-1]
        if run.returncode != 0 or not last.startswith("PASS"):
            print("%s:%s caught by %s: %s" % (row["file"], row["line"], test, last))
            print("PASS " + name)
            return 0
    print("FAIL %s: survived every test of %s" % (name, row["test"]))
    return 1


if __name__ == "__main__":
    sys.exit(main())
