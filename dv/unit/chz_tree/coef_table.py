#!/usr/bin/env python3
"""Flatten the data tree stages and the measurement bank prototype into one line each for the testbench."""

import json
import sys

with open(sys.argv[1]) as src:
    tree = json.load(src)
with open(sys.argv[2]) as src:
    bank = json.load(src)
with open(sys.argv[3], "w") as out:
    for name in ("A", "B", "C", "D"):
        stage = tree["stages"][name]
        values = stage["side_int"]
        out.write("%s %d %d %s\n" % (name, len(values), stage["gain"], " ".join(str(v) for v in values)))
    out.write("BANK %d %d %s\n" % (len(bank["coef"]), bank["coef_scale_log2"], " ".join(str(v) for v in bank["coef"])))
