#!/usr/bin/env python3
"""Flatten dv/tests/cases/chz_coef.json into one line per stage for the testbench."""

import json
import sys

with open(sys.argv[1]) as src:
    doc = json.load(src)
with open(sys.argv[2], "w") as out:
    for name, stage in doc["stages"].items():
        if stage.get("kind") == "fir":
            values = stage["taps_int"]
        else:
            values = stage["side_int"]
        out.write("%s %d %d %s\n" % (name, len(values), stage["gain"], " ".join(str(v) for v in values)))
