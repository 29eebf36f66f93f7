#!/usr/bin/env python3
"""Build the coverage models, run the coverage tests, merge and check the figures."""

import argparse
import glob
import hashlib
import os
import re
import resource
import shutil
import subprocess
import sys
import time

UNITS = [
    ("gdf_adc", r"gdf_adc\.v"),
    ("gdf_chz", r"gdf_chz.*\.v"),
    ("gdf_pwr", r"gdf_pwr.*\.v"),
    ("gdf_evt", r"gdf_evt\.v"),
    ("gdf_ofd", r"gdf_ofd.*\.v"),
    ("gdf_dss", r"gdf_dss.*\.v"),
    ("gdf_gcl", r"gdf_gcl.*\.v"),
    ("gdf_fsm", r"gdf_fsm\.v"),
    ("gdf_cca", r"gdf_cca\.v"),
    ("gdf_csr", r"gdf_csr.*\.v"),
    ("wrappers", r"gdf_(ram_.*|reset_sync)\.v"),
    ("gdf_top", r"gdf_top\.v"),
]

TREE_LINKS = ["rtl", "dv", "scripts", "sw", "syn", "Makefile"]
COVER_FILE = "gdf_cover.sv"


# TEST LISTS
def read_list(path):
    tests = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, command = line.partition(" ")
                tests.append((name, command.strip()))
    return tests


def read_names(path):
    names = []
    with open(path) as handle:
        for line in handle:
            word = line.split("#", 1)[0].strip()
            if word:
                names.append(word)
    return names


def read_known(path):
    known = set()
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                known.add(line.split()[0])
    return known


# EXCLUSIONS
def read_exclusions(path):
    entries = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 4 or not fields[3]:
                raise SystemExit("FAIL %s:%d: expected 'file | kind | text | reason'" % (path, number))
            entries.append({"file": fields[0], "kind": fields[1], "text": fields[2],
                            "reason": fields[3], "line": number, "used": 0})
    return entries


# A "function" entry takes every line from the matching line to its endfunction.
def function_lines(entries, base, text):
    lines = set()
    for entry in entries:
        if entry["kind"] != "function" or entry["file"] != base:
            continue
        inside = False
        for number, source in enumerate(text, 1):
            if not inside and entry["text"] in source:
                inside = True
                entry["used"] += 1
            if inside:
                lines.add(number)
                if "endfunction" in source:
                    inside = False
    return lines


def excluded(entries, base, kind, source, cover_name=None):
    for entry in entries:
        if entry["kind"] == "function":
            continue
        if entry["kind"] == "cover":
            pattern = "^" + ".*".join(re.escape(part) for part in entry["text"].split("*")) + "$"
            if cover_name is not None and entry["file"] == base and re.match(pattern, cover_name):
                entry["used"] += 1
                return entry
            continue
        if cover_name is not None or entry["file"] != base:
            continue
        if entry["kind"] not in ("line", "branch", kind) and not (entry["kind"] == "all"):
            continue
        if entry["kind"] == "line" and kind != "line":
            continue
        if entry["kind"] == "branch" and kind == "line":
            continue
        if entry["text"] in source:
            entry["used"] += 1
            return entry
    return None


# COVERAGE DATA
def parse_info(path):
    files = {}
    current = None
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("SF:"):
                current = files.setdefault(line[3:], {"lines": {}})
            elif line.startswith("DA:") and current is not None:
                number, count = line[3:].split(",")[:2]
                number = int(number)
                current["lines"][number] = max(current["lines"].get(number, 0), int(count))
            elif line == "end_of_record":
                current = None
    return files


# Points of one file, line, column and kind are summed over every instance and
# every parameter set of the module (Verilator keeps one page per set).
def parse_points(path):
    user = {}
    branches = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as handle:
        for line in handle:
            match = pattern.match(line.strip())
            if not match:
                continue
            fields = dict(re.findall(r"\x01([a-zA-Z]+)\x02([^\x01]*)", match.group(1)))
            base = os.path.basename(fields.get("f", ""))
            kind = fields.get("o", "")
            count = int(match.group(2))
            if fields.get("t") == "user":
                user[(base, kind)] = user.get((base, kind), 0) + count
            elif fields.get("t") in ("line", "branch") and kind != "block":
                key = (base, int(fields.get("l", "0")), int(fields.get("n", "0")), kind)
                branches[key] = branches.get(key, 0) + count
    return user, branches


# Units whose make target also runs their tests have a separate build target.
def build_targets(names, selected):
    targets = []
    for path in sorted(glob.glob("dv/unit/*/unit.mk")):
        folder = os.path.dirname(path)
        chosen = [command for name, command in read_list(os.path.join(folder, "tests.list"))
                  if name in names]
        # benches whose tests build under a lock are left to their tests
        if not chosen or all("flock" in command for command in chosen):
            continue
        unit = "unit-" + os.path.basename(folder)
        with open(path) as handle:
            text = handle.read()
        targets.append(unit + "-build" if re.search(r"^%s-build\s*:" % re.escape(unit), text, re.M)
                       else unit)
    if any("Vgdf_top" in command for name, command in selected if name in names):
        targets.append("tb-top")
    return targets


def source_lines(path, cache={}):
    if path not in cache:
        with open(path, errors="replace") as handle:
            cache[path] = handle.read().splitlines()
    return cache[path]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--tests", default="dv/coverage/tests.list")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--tree", default="build/cov-tree")
    parser.add_argument("--line-target", type=float, default=90.0)
    parser.add_argument("--branch-target", type=float, default=90.0)
    parser.add_argument("--skip-run", action="store_true", help="report on the data of the last run")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--resume", action="store_true",
                        help="keep the builds and results of an interrupted run, run the rest")
    args = parser.parse_args()

    root = os.getcwd()
    for tool in ("verilator", "verilator_coverage"):
        if not shutil.which(tool):
            print("FAIL coverage: %s not found" % tool)
            return 1

    # SETUP
    tree = os.path.join(root, args.tree)
    out = os.path.join(root, args.out)
    data_dir = os.path.join(out, "data")
    os.makedirs(tree, exist_ok=True)
    for name in TREE_LINKS:
        link = os.path.join(tree, name)
        if not os.path.islink(link):
            os.symlink(os.path.relpath(os.path.join(root, name), tree), link)

    lists = sorted(glob.glob("dv/unit/*/tests.list")) + sorted(glob.glob("dv/tb/*.list"))
    commands = {}
    for path in lists:
        for name, command in read_list(path):
            commands[name] = command
    names = read_names(args.tests)
    missing = [name for name in names if name not in commands]
    if missing:
        print("FAIL coverage: tests not in any list: " + " ".join(missing))
        return 1
    known = read_known(args.known)
    entries = read_exclusions(args.exclusions)
    start = time.time()

    env = dict(os.environ)
    env["PATH"] = os.path.join(root, "dv/coverage/bin") + os.pathsep + env["PATH"]
    env["TMPDIR"] = env.get("TMPDIR", "/tmp")

    done = set()
    if args.resume and os.path.exists(os.path.join(out, "run.txt")):
        with open(os.path.join(out, "run.txt")) as handle:
            done = {line.split()[1] for line in handle if line.split()[:1] in (["PASS"], ["FAIL"], ["KNOWN"])}
    if not args.skip_run:
        # BUILD
        if not args.resume:
            shutil.rmtree(data_dir, ignore_errors=True)
        os.makedirs(data_dir, exist_ok=True)

        # The unit makefiles do not know the wrapper or the cover file, so a
        # change to either starts the coverage builds from scratch.
        digest = hashlib.sha1()
        for path in ("dv/coverage/bin/verilator", "dv/coverage/cov_dump.cpp", "dv/sva/" + COVER_FILE):
            with open(path, "rb") as handle:
                digest.update(handle.read())
        stamp = os.path.join(tree, "build", "coverage.stamp")
        if not os.path.exists(stamp) or open(stamp).read() != digest.hexdigest():
            shutil.rmtree(os.path.join(tree, "build"), ignore_errors=True)
            os.makedirs(os.path.join(tree, "build"))
            with open(stamp, "w") as handle:
                handle.write(digest.hexdigest())
        children = resource.getrusage(resource.RUSAGE_CHILDREN)
        build = subprocess.run(["make", "-s", "-j%d" % max(1, min(args.jobs, 4))] + build_targets(names, commands.items()),
                               cwd=tree, env=env)
        if build.returncode != 0:
            print("FAIL coverage: coverage build failed")
            return 1
        after = resource.getrusage(resource.RUSAGE_CHILDREN)
        print("coverage build %.0f s, cpu %.0f s" % (
            time.time() - start, after.ru_utime + after.ru_stime - children.ru_utime - children.ru_stime))

        # RUN
        list_path = os.path.join(out, "run.list")
        with open(list_path, "w") as handle:
            for name in names:
                if name in done:
                    continue
                directory = os.path.join(data_dir, name)
                shutil.rmtree(directory, ignore_errors=True)
                handle.write("%s mkdir -p %s && export GDF_COVERAGE_DIR=%s && %s\n"
                             % (name, directory, directory, commands[name]))
        run = subprocess.Popen([sys.executable, os.path.join(root, "dv/scripts/run_tests.py"),
                                "--jobs", str(args.jobs), "--timeout", str(args.timeout),
                                "--log-dir", os.path.join(out, "logs"),
                                "--known", os.path.join(root, args.known), list_path],
                               cwd=tree, env=env, stdout=subprocess.PIPE, text=True)
        with open(os.path.join(out, "run.txt"), "a" if args.resume else "w") as handle:
            for line in run.stdout:
                sys.stdout.write(line)
                sys.stdout.flush()
                handle.write(line)
                handle.flush()
        run.wait()
        print("coverage build and tests %.0f s" % (time.time() - start))

    with open(os.path.join(out, "run.txt")) as handle:
        results = {}
        for line in handle:
            words = line.split()
            if len(words) >= 2 and words[0] in ("PASS", "FAIL", "KNOWN"):
                results[words[1]] = words[0]

    problems = []
    data_files = []
    for name in names:
        status = results.get(name)
        files = sorted(glob.glob(os.path.join(data_dir, name, "*.dat")))
        if status is None:
            problems.append("%s has no result" % name)
        elif status == "FAIL":
            problems.append("%s failed in the coverage build" % name)
        elif status == "PASS":
            if not files:
                problems.append("%s passed but wrote no coverage data" % name)
            data_files += files
    if not data_files:
        print("FAIL coverage: no coverage data")
        return 1

    # MERGE
    merged = os.path.join(out, "merged.dat")
    info = os.path.join(out, "merged.info")
    for command in (["verilator_coverage", "--write", merged] + data_files,
                    ["verilator_coverage", "--write-info", info, merged]):
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if result.returncode != 0:
            print(result.stdout)
            print("FAIL coverage: %s failed" % command[0])
            return 1

    # FIGURES
    shipped = {}
    with open("rtl/gdf.f") as handle:
        for line in handle:
            line = line.strip()
            if line.endswith(".v"):
                shipped[os.path.basename(line)] = line
    files = parse_info(info)
    points, branch_points = parse_points(merged)
    # Benches name a file by a relative or an absolute path, so records are
    # joined by file name.
    by_base = {}
    for path, record in files.items():
        base = os.path.basename(path)
        if base in shipped:
            joined = by_base.setdefault(base, {"lines": {}})
            for number, count in record["lines"].items():
                joined["lines"][number] = max(joined["lines"].get(number, 0), count)

    sources = {base: "\n".join(source_lines(path)) for base, path in shipped.items()}
    notes = []

    totals = {}
    holes = []
    for base in sorted(shipped):
        unit = next((unit for unit, pattern in UNITS if re.fullmatch(pattern, base)), None)
        if unit is None:
            problems.append("%s belongs to no unit" % base)
            continue
        counts = totals.setdefault(unit, [0, 0, 0, 0, 0, 0])
        record = by_base.get(base)
        if record is None:
            module = base[:-2]
            used = any(re.search(r"^\s*%s\b" % re.escape(module), text, re.M)
                       for other, text in sources.items() if other != base)
            if not used and module != "gdf_top":
                notes.append("%s is listed in rtl/gdf.f but no shipped module instantiates it" % base)
            elif not re.search(r"\b(always|initial)\b", sources[base]):
                notes.append("%s has no procedural code, so it carries no points" % base)
            else:
                problems.append("%s has no coverage points (not run)" % base)
            continue
        text = source_lines(shipped[base])
        constant = function_lines(entries, base, text)
        for number, count in sorted(record["lines"].items()):
            source = text[number - 1] if number <= len(text) else ""
            if number in constant or excluded(entries, base, "line", source):
                counts[4] += 1
                continue
            counts[1] += 1
            if count > 0:
                counts[0] += 1
            else:
                holes.append("%s:%d line: %s" % (base, number, source.strip()))
        for (point_base, number, _column, comment), count in sorted(branch_points.items()):
            if point_base != base:
                continue
            source = text[number - 1] if number <= len(text) else ""
            if number in constant or excluded(entries, base, comment, source):
                counts[5] += 1
                continue
            counts[3] += 1
            if count > 0:
                counts[2] += 1
            else:
                holes.append("%s:%d %s: %s" % (base, number, comment, source.strip()))

    report = []
    report.append("%-10s %18s %8s %18s %8s %6s" % ("unit", "lines", "%", "branches", "%", "excl"))
    failed_units = []
    grand = [0, 0, 0, 0, 0, 0]
    for unit, _pattern in UNITS:
        counts = totals.get(unit)
        if counts is None:
            continue
        grand = [a + b for a, b in zip(grand, counts)]
        if counts[1] == 0 and counts[3] == 0:
            report.append("%-10s %18s %8s %18s %8s %6s" % (unit, "no points", "", "", "", ""))
            continue
        line_pct = 100.0 * counts[0] / counts[1] if counts[1] else 100.0
        branch_pct = 100.0 * counts[2] / counts[3] if counts[3] else 100.0
        mark = ""
        if line_pct < args.line_target or branch_pct < args.branch_target:
            failed_units.append(unit)
            mark = "  below target"
        report.append("%-10s %8d / %7d %7.1f%% %8d / %7d %7.1f%% %6d%s" % (
            unit, counts[0], counts[1], line_pct, counts[2], counts[3], branch_pct,
            counts[4] + counts[5], mark))
    line_pct = 100.0 * grand[0] / grand[1] if grand[1] else 0.0
    branch_pct = 100.0 * grand[2] / grand[3] if grand[3] else 0.0
    mark = ""
    if line_pct < args.line_target or branch_pct < args.branch_target:
        failed_units.append("design")
        mark = "  below target"
    report.append("%-10s %8d / %7d %7.1f%% %8d / %7d %7.1f%% %6d%s" % (
        "design", grand[0], grand[1], line_pct, grand[2], grand[3], branch_pct,
        grand[4] + grand[5], mark))

    # COVER POINTS
    cover_lines = []
    misses = []
    cover_total = 0
    for (base, name), count in sorted(points.items()):
        if base != COVER_FILE:
            continue
        cover_total += 1
        entry = excluded(entries, base, "cover", "", cover_name=name)
        if count > 0:
            cover_lines.append("hit    %8d  %s" % (count, name))
        elif entry:
            cover_lines.append("excl   %8d  %s  (%s)" % (count, name, entry["reason"]))
        else:
            cover_lines.append("MISS   %8d  %s" % (count, name))
            misses.append(name)
    if cover_total == 0:
        problems.append("no cover points of %s in the data" % COVER_FILE)

    for entry in entries:
        if entry["used"] == 0:
            problems.append("exclusion on line %d matches nothing: %s | %s"
                            % (entry["line"], entry["file"], entry["text"]))

    with open(os.path.join(out, "holes.txt"), "w") as handle:
        handle.write("\n".join(holes) + "\n")
    with open(os.path.join(out, "cover.txt"), "w") as handle:
        handle.write("\n".join(cover_lines) + "\n")
    summary = "\n".join(report)
    with open(os.path.join(out, "report.txt"), "w") as handle:
        handle.write(summary + "\n")
    print(summary)
    print("cover points: %d of %d hit, %d excluded, %d missed (list in %s)" % (
        sum(1 for line in cover_lines if line.startswith("hit")), cover_total,
        sum(1 for line in cover_lines if line.startswith("excl")), len(misses),
        os.path.join(args.out, "cover.txt")))
    for name in misses:
        print("MISS cover point " + name)
    print("holes listed in %s" % os.path.join(args.out, "holes.txt"))
    for note in notes:
        print("NOTE " + note)
    for problem in problems:
        print("ERROR " + problem)
    print("coverage total %.0f s" % (time.time() - start))

    if failed_units or misses or problems:
        print("FAIL coverage: %d units below target, %d cover points missed, %d errors" % (
            len(failed_units), len(misses), len(problems)))
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
