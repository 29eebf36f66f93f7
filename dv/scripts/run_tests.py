#!/usr/bin/env python3
"""Run the test lists in parallel and print one summary line."""

import argparse
import concurrent.futures
import glob
import os
import re
import resource
import signal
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


# A listed test fails in one known way. Its line gives the name, then after
# "expect:" a regular expression that every failure line of its log must
# match, then after "reason:" the reason. Any other failure is a failure.
KNOWN_LINE = re.compile(r"^(\S+)\s+expect:\s*(.+?)\s+reason:\s*(.+)$")


def read_known(path):
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                match = KNOWN_LINE.match(line)
                if not match:
                    raise SystemExit("FAIL %s:%d: expected 'name  expect: <regex>  reason: <text>'"
                                     % (path, number))
                name, expect, reason = match.groups()
                try:
                    known[name] = (re.compile(expect), reason)
                except re.error as error:
                    raise SystemExit("FAIL %s:%d: bad expect pattern: %s" % (path, number, error))
    return known


# Lines that report a failure: checker errors, simulator errors and
# assertions, and the verdict. The verdict "N errors, first: X" repeats the
# first error, so only X is matched.
FAILURE_LINE = re.compile(r"^(ERROR |FAIL )|%Error|%Fatal|Assertion failed")


def failure_lines(log_path):
    lines = []
    with open(log_path, errors="replace") as log:
        for line in log.read().splitlines():
            line = line.strip()
            if not FAILURE_LINE.search(line):
                continue
            if line.startswith("ERROR "):
                line = line[len("ERROR "):]
            elif line.startswith("FAIL "):
                line = re.sub(r"^FAIL \S+: (\d+ errors, first: )?", "", line)
            lines.append(line)
    return lines


# A listed test is taken as known only when it exited with the benches'
# failure code and every failure line matches its pattern. A time-out, a
# crash or a message outside the pattern is a failure.
def known_mismatch(result, expect):
    _name, _ok, code, _last, _seconds, _cpu, log_path = result
    if code == "timeout":
        return "timed out"
    if code != 1:
        return "exit %s, not the failure exit 1" % code
    if not os.path.exists(log_path):
        return "no log"
    lines = failure_lines(log_path)
    if not lines:
        return "no failure line in the log"
    for line in lines:
        if not expect.search(line):
            return "failure outside its listed one: " + line
    return ""


def read_names(path):
    names = set()
    with open(path) as handle:
        for line in handle:
            word = line.split("#", 1)[0].strip()
            if word:
                names.add(word)
    return names


# Results of another run of the same tests, such as the coverage run, by name.
def read_results(path):
    results = {}
    if not os.path.exists(path):
        return results
    pattern = re.compile(r"^(PASS|FAIL|KNOWN)\s+(\S+)\s+([\d.]+)s(?:\s+cpu\s+([\d.]+)s)?\s*(.*)$")
    with open(path) as handle:
        for line in handle:
            match = pattern.match(line.rstrip("\n"))
            if match:
                status, name, seconds, cpu, rest = match.groups()
                results[name] = (status, float(seconds), float(cpu or 0.0), rest)
    return results


# Make targets that build the benches of the given tests. A bench whose tests
# build under a lock is left to its tests.
def build_targets(tests):
    targets = []
    for path in sorted(glob.glob("dv/unit/*/unit.mk")):
        folder = os.path.dirname(path)
        commands = [command for _name, command, list_path in tests
                    if os.path.dirname(list_path) == folder]
        if not commands or all("flock" in command for command in commands):
            continue
        unit = "unit-" + os.path.basename(folder)
        with open(path) as handle:
            text = handle.read()
        targets.append(unit + "-build" if re.search(r"^%s-build\s*:" % re.escape(unit), text, re.M)
                       else unit)
    if any("Vgdf_top" in command for _name, command, _path in tests):
        targets.append("tb-top")
    return targets


# Long runs start first, so that no long test is left alone at the end: the
# sharded top-level runs, then other top-level runs, the mutants, the rest.
def weight(test):
    command = test[1]
    if "shard.py" in command:
        return 0
    if "Vgdf_top" in command:
        return 1
    if "run_mutant" in command:
        return 2
    return 3


def run_one(test, log_dir, timeout):
    name, command, _ = test
    log_path = os.path.join(log_dir, name + ".log")
    start = time.time()
    cpu = 0.0
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, shell=True, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        # wait4 returns the CPU time of the command and of every process it waited for
        code = None
        while code is None:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid == process.pid:
                code = os.waitstatus_to_exitcode(status)
                cpu = usage.ru_utime + usage.ru_stime
                process.returncode = code
            elif time.time() - start > timeout:
                os.killpg(process.pid, signal.SIGKILL)
                _pid, _status, usage = os.wait4(process.pid, 0)
                cpu = usage.ru_utime + usage.ru_stime
                process.returncode = -signal.SIGKILL
                code = "timeout"
            else:
                time.sleep(0.1)
    with open(log_path) as log:
        lines = log.read().splitlines()
    last = lines[-1] if lines else ""
    passed = code == 0 and last.startswith("PASS " + name)
    return name, passed, code, last, time.time() - start, cpu, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="*")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--first-timeout", type=int, default=0,
                        help="time-out of each check of the first stage, if longer than --timeout")
    parser.add_argument("--log-dir", default="build/logs")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--only", default="")
    parser.add_argument("--first", action="append", default=[],
                        help="list run to completion before the others, such as builds")
    parser.add_argument("--reuse", default="",
                        help="results file of a run of the same tests and benches made by the first "
                             "stage (the coverage run); a test with a result there is not run again")
    parser.add_argument("--build-targets", action="store_true",
                        help="print the make targets that the tests need, then stop")
    parser.add_argument("--except-tests", default="",
                        help="with --build-targets, leave out the tests named in this file")
    args = parser.parse_args()

    lists = args.lists or sorted(glob.glob("dv/unit/*/tests.list")) + sorted(glob.glob("dv/tb/*.list"))
    tests = []
    for path in lists:
        if not os.path.exists(path):
            print("FAIL missing test list " + path)
            print("0 passed, 1 failed")
            return 1
        tests += read_list(path)

    if args.build_targets:
        skipped = read_names(args.except_tests) if args.except_tests else set()
        print(" ".join(build_targets([test for test in tests if test[0] not in skipped])))
        return 0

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

    # A results file left by an earlier run must never stand for this one.
    if args.reuse and os.path.exists(args.reuse):
        os.remove(args.reuse)

    # The children see the job count, so that the sharded runs keep to it.
    os.environ["GDF_JOBS"] = str(args.jobs)

    known = read_known(args.known)
    os.makedirs(args.log_dir, exist_ok=True)
    counts = {"passed": 0, "failed": 0, "known": 0}
    totals = {"cpu": 0.0, "reused": 0}
    mutants = {"caught": 0, "proved": 0, "waived": 0, "survived": 0}

    def report(result, note=""):
        name, ok, code, last, seconds, cpu, log_path = result
        totals["cpu"] += cpu
        # A mutant passes when a test catches it or a proof holds, and one listed as known is waived.
        if name.startswith("mutant-"):
            if ok:
                mutants["proved" if "proved" in last else "caught"] += 1
            else:
                mutants["waived" if name in known else "survived"] += 1
        times = "%7.1fs  cpu %7.1fs" % (seconds, cpu)
        if ok:
            counts["passed"] += 1
            if name in known:
                note += "  (listed as a known failure, now passes)"
            print("PASS   %-40s %s%s" % (name, times, note))
        elif name in known and not known_mismatch(result, known[name][0]):
            counts["known"] += 1
            print("KNOWN  %-40s %s  %s  [%s]%s" % (name, times, known[name][1], log_path, note))
        else:
            if name in known:
                last = "listed as a known failure, but %s. %s" % (known_mismatch(result, known[name][0]),
                                                                  last)
            counts["failed"] += 1
            print("FAIL   %-40s %s  exit %s: %s  [%s]%s" % (name, times, code, last, log_path, note))
        sys.stdout.flush()

    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for number, stage in enumerate((first, tests)):
            if number == 1 and args.reuse:
                # The first stage has made the reused run, so its results are final here.
                reused = read_results(args.reuse)
                kept = []
                for test in stage:
                    if test[0] not in reused:
                        kept.append(test)
                        continue
                    status, seconds, cpu, rest = reused[test[0]]
                    log_path = os.path.join(os.path.dirname(args.reuse), "logs", test[0] + ".log")
                    last = rest
                    match = re.search(r"exit (\S+): (.*)  \[", rest)
                    code = match.group(1) if match else (0 if status == "PASS" else 1)
                    if match:
                        last = match.group(2)
                    # The CPU time was counted once in the run that made it.
                    report((test[0], status == "PASS", code, last, seconds, 0.0, log_path),
                           "  (coverage run)")
                    totals["reused"] += 1
                stage = kept
                # Tests that the reused run left without a result need their
                # ordinary benches, which the first stage does not build.
                targets = build_targets(stage)
                if targets:
                    before = resource.getrusage(resource.RUSAGE_CHILDREN)
                    began = time.time()
                    build = subprocess.run(["make", "-s", "-j%d" % args.jobs] + targets,
                                           stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
                    after = resource.getrusage(resource.RUSAGE_CHILDREN)
                    cpu = after.ru_utime + after.ru_stime - before.ru_utime - before.ru_stime
                    totals["cpu"] += cpu
                    print("build for the test stage %.0f s, cpu %.0f s" % (time.time() - began, cpu))
                    if build.returncode != 0:
                        counts["failed"] += 1
                        print(build.stdout[-3000:])
                        print("FAIL   build of %s for the test stage" % " ".join(targets))
            stage = sorted(stage, key=weight)
            limit = max(args.timeout, args.first_timeout) if number == 0 else args.timeout
            futures = [pool.submit(run_one, t, args.log_dir, limit) for t in stage]
            for future in concurrent.futures.as_completed(futures):
                report(future.result())

    passed, failed, expected = counts["passed"], counts["failed"], counts["known"]
    if args.reuse:
        print("%d results taken from the coverage run, not run again" % totals["reused"])
    print("wall %.0f s, cpu %.0f s" % (time.time() - start, totals["cpu"]))
    print("%d known failures ran and failed as listed in dv/known_failures.txt" % expected)
    if sum(mutants.values()):
        print("mutants: %d caught, %d proved, %d waived, %d survived" %
              (mutants["caught"], mutants["proved"], mutants["waived"], mutants["survived"]))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
