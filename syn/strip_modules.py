#!/usr/bin/env python3
"""Copy a yosys netlist without the named modules, so that their timing models take their place."""

import sys


def main():
    if len(sys.argv) < 4:
        print("usage: strip_modules.py in.v out.v module...")
        return 2
    names = set(sys.argv[3:])
    found = set()
    skip = False
    pending = []
    with open(sys.argv[1]) as source, open(sys.argv[2], "w") as target:
        for line in source:
            # Attribute lines belong to the module that follows them.
            if not skip and line.startswith("(*"):
                pending.append(line)
                continue
            if line.startswith("module "):
                name = line.split()[1].split("(")[0]
                skip = name in names
                if skip:
                    found.add(name)
            if not skip:
                target.writelines(pending)
                target.write(line)
            pending = []
            if skip and line.startswith("endmodule"):
                skip = False
        target.writelines(pending)
    missing = names - found
    if missing:
        print("FAIL strip_modules: not in the netlist: " + " ".join(sorted(missing)))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
