#!/usr/bin/env python3
"""Apply each deliberate test fault of dv/formal/faults.tsv to a copy of the tree and run its proof."""

import argparse
import csv
import os
import shutil
import subprocess
import sys


def run_fault(row, root, timeout):
    copy = os.path.join(root, "build", "formal_faults", row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(os.path.join(copy, "dv"))
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(copy, "rtl"))
    shutil.copytree(os.path.join(root, "dv", "formal"), os.path.join(copy, "dv", "formal"))

    # The recorded line, or the nearest line with the same text.
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    matches = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return "not applied, the line is gone"
    recorded = int(row["line"]) - 1
    index = min(matches, key=lambda n: abs(n - recorded))
    lines[index] = lines[index].replace(row["old"], row["new"])
    with open(path, "w") as handle:
        handle.write("\n".join(lines))

    work = os.path.join(copy, "dv", "formal")
    out = os.path.join(copy, "proof")
    env = dict(os.environ, TMPDIR="/tmp")
    try:
        subprocess.run(["sby", "-f", "-d", out, row["job"] + ".sby"], cwd=work, env=env,
                       stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "time-out, not a catch"
    status_path = os.path.join(out, "status")
    if not os.path.exists(status_path):
        return "no status, the proof did not run"
    with open(status_path) as handle:
        status = handle.read().split()
    if status and status[0] == "FAIL":
        failed = set()
        with open(os.path.join(out, "logfile.txt")) as handle:
            for line in handle:
                if "failed assertion" in line:
                    failed.add(line.split("failed assertion")[1].split()[0].split(".")[-1])
        return "caught" + (" by " + ", ".join(sorted(failed)) if failed else "")
    return "missed (%s)" % (status[0] if status else "empty status")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/formal/faults.tsv")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    root = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))

    with open(os.path.join(root, args.table)) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]

    caught = 0
    for row in rows:
        outcome = run_fault(row, root, args.timeout)
        caught += outcome.startswith("caught")
        print("fault %-3s %-10s %-22s %s" % (row["id"], row["job"], row["file"], outcome))
        sys.stdout.flush()
    print("%d of %d faults caught" % (caught, len(rows)))
    return 0 if caught == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
