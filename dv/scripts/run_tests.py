#!/usr/bin/env python3
"""Run the test lists in parallel and print one summary line."""

import argparse
import concurrent.futures
import glob
import os
import subprocess
import sys
import time


def read_list(path):
    tests = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, command = line.partition(" ")
            tests.append((name, command.strip(), path))
    return tests


def read_known(path):
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip()
    return known


def run_one(test, log_dir, timeout):
    name, command, _ = test
    log_path = os.path.join(log_dir, name + ".log")
    start = time.time()
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(command, shell=True, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=timeout)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    with open(log_path) as log:
        lines = log.read().splitlines()
    last = lines[-1] if lines else ""
    passed = code == 0 and last.startswith("PASS " + name)
    return name, passed, code, last, time.time() - start, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="*")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--log-dir", default="build/logs")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--only", default="")
    parser.add_argument("--first", action="append", default=[],
                        help="list run to completion before the others, such as builds")
    args = parser.parse_args()

    lists = args.lists or sorted(glob.glob("dv/unit/*/tests.list")) + sorted(glob.glob("dv/tb/*.list"))
    tests = []
    for path in lists:
        if not os.path.exists(path):
            print("FAIL missing test list " + path)
            print("0 passed, 1 failed")
            return 1
        tests += read_list(path)
    if args.only:
        tests = [t for t in tests if args.only in t[0]]
    names = [t[0] for t in tests]
    duplicates = sorted({n for n in names if names.count(n) > 1})
    if duplicates:
        print("FAIL duplicate test names: " + " ".join(duplicates))
        print("0 passed, 1 failed")
        return 1
    if not tests:
        print("FAIL no tests found")
        print("0 passed, 1 failed")
        return 1

    first = []
    for path in args.first:
        first += read_list(path)

    known = read_known(args.known)
    os.makedirs(args.log_dir, exist_ok=True)
    counts = {"passed": 0, "failed": 0, "known": 0}

    def report(result):
        name, ok, code, last, seconds, log_path = result
        if ok:
            counts["passed"] += 1
            note = "  (listed as a known failure, now passes)" if name in known else ""
            print("PASS   %-40s %7.1fs%s" % (name, seconds, note))
        elif name in known:
            counts["known"] += 1
            print("KNOWN  %-40s %7.1fs  %s  [%s]" % (name, seconds, known[name], log_path))
        else:
            counts["failed"] += 1
            print("FAIL   %-40s %7.1fs  exit %s: %s  [%s]" % (name, seconds, code, last, log_path))
        sys.stdout.flush()

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for stage in (first, tests):
            futures = [pool.submit(run_one, t, args.log_dir, args.timeout) for t in stage]
            for future in concurrent.futures.as_completed(futures):
                report(future.result())

    passed, failed, expected = counts["passed"], counts["failed"], counts["known"]
    print("%d known failures ran and failed as listed in dv/known_failures.txt" % expected)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
