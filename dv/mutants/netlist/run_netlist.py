#!/usr/bin/env python3
"""Prove a mutant equivalent by comparing the optimized netlists of gdf_top with and without it."""

import argparse
import filecmp
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "scripts"))
from run_mutant import apply_row, load_row  # noqa: E402

BUILDS = (4, 1)
TOP = "gdf_top"


def netlist(rtl, chains, out, log):
    # Unused wires are purged, so that only logic that reaches a port or a register is compared.
    script = ("read_slang -I {rtl}/include -f {files} --top {top} -G NUM_CHAINS={chains}; "
              "prep -top {top}; opt_clean -purge; write_verilog -noattr {out}").format(
                  rtl=rtl, files=rtl + ".f", top=TOP, chains=chains, out=out)
    env = dict(os.environ, TMPDIR="/tmp")
    with open(log, "w") as handle:
        run = subprocess.run(["yosys", "-q", "-p", script], stdout=handle, stderr=subprocess.STDOUT,
                             env=env)
    return run.returncode == 0 and os.path.exists(out)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("id")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    args = parser.parse_args()
    name = "mutant-" + args.id

    row = load_row(args.table, args.id)
    if row is None:
        print("FAIL %s: no such row" % name)
        return 1

    # MUTATED COPY
    work = os.path.abspath(os.path.join("build", "mutant-verif", "netlist", args.id))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    gold = os.path.join(work, "gold")
    gate = os.path.join(work, "gate")
    shutil.copytree("rtl", gold)
    shutil.copytree("rtl", gate)
    # The row names its file from the repository root, and the copies hold rtl/ alone.
    relative = row["file"][len("rtl/"):]
    if not apply_row(dict(row, file=relative), gate, name):
        return 1
    if filecmp.cmp(os.path.join(gold, relative), os.path.join(gate, relative), shallow=False):
        print("FAIL %s: the mutated copy does not differ from the product" % name)
        return 1

    # File lists of both copies, in the order of rtl/gdf.f
    for copy in (gold, gate):
        with open("rtl/gdf.f") as source, open(copy + ".f", "w") as target:
            for line in source:
                target.write(line.replace("rtl/", copy + "/"))

    # NETLISTS
    status = 0
    with ThreadPoolExecutor(max_workers=1) as pool:
        for chains in BUILDS:
            outputs = {}
            futures = {}
            for side, copy in (("gold", gold), ("gate", gate)):
                out = os.path.join(work, "%s_%d.v" % (side, chains))
                log = os.path.join(work, "%s_%d.log" % (side, chains))
                outputs[side] = out
                futures[side] = pool.submit(netlist, copy, chains, out, log)
            if not all(future.result() for future in futures.values()):
                print("FAIL %s: yosys did not elaborate %s at NUM_CHAINS=%d, see %s" %
                      (name, TOP, chains, work))
                return 1
            if filecmp.cmp(outputs["gold"], outputs["gate"], shallow=False):
                print("%s: %s netlists identical at NUM_CHAINS=%d" % (name, TOP, chains))
            else:
                print("%s: %s netlists differ at NUM_CHAINS=%d" % (name, TOP, chains))
                status = 1

    if status:
        print("FAIL %s: no proof, the netlists differ" % name)
        return 1
    print("PASS %s: proved equivalent, %s netlists identical at NUM_CHAINS %s" %
          (name, TOP, " and ".join(str(chains) for chains in BUILDS)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
