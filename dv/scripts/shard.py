#!/usr/bin/env python3
"""Run one top-level test in seeded shards in parallel and merge their records."""

import argparse
import concurrent.futures
import os
import subprocess
import sys
import tempfile


def run_shard(binary, test, seed, shard, shards, extra, timeout):
    command = [binary, "--test", test, "--seed", str(seed + shard), "--shard", str(shard),
               "--shards", str(shards)] + extra
    try:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                timeout=timeout)
        return shard, result.returncode, result.stdout
    except subprocess.TimeoutExpired as error:
        return shard, "timeout", (error.stdout or b"").decode() if isinstance(error.stdout, bytes) else (error.stdout or "")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--bin", required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--shards", type=int, default=4)
    parser.add_argument("--jobs", type=int, default=0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=3000)
    parser.add_argument("extra", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    extra = [word for word in args.extra if word != "--"]
    # keep to the job count of the test runner when there is one
    jobs = args.jobs or min(args.shards, int(os.environ.get("GDF_JOBS") or args.shards))

    if not os.path.exists(args.bin):
        print("FAIL %s: missing %s" % (args.name, args.bin))
        return 1

    records = []
    failures = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_shard, args.bin, args.test, args.seed, shard, args.shards, extra,
                               args.timeout) for shard in range(args.shards)]
        results = sorted(future.result() for future in futures)
    for shard, code, output in results:
        lines = output.splitlines()
        print("shard %d seed %d exit %s" % (shard, args.seed + shard, code))
        for line in lines:
            if line.startswith(("ERROR", "cycles", "FAIL", "MISS")):
                print("  " + line)
        records += [line for line in lines if line.startswith("REC ")]
        last = lines[-1] if lines else ""
        if code != 0 or not last.startswith("PASS "):
            failures.append("shard %d: %s" % (shard, last or "no output"))

    with tempfile.NamedTemporaryFile("w", suffix=".rec", delete=False) as handle:
        handle.write("\n".join(records) + "\n")
        path = handle.name
    merged = subprocess.run([args.bin, "--test", args.test, "--name", args.name, "--merge", path] + extra,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    os.unlink(path)
    lines = merged.stdout.splitlines()
    for line in lines[:-1]:
        print(line)
    verdict = lines[-1] if lines else ""
    if failures:
        print("FAIL %s: %s" % (args.name, "; ".join(failures)))
        return 1
    if merged.returncode != 0 or not verdict.startswith("PASS "):
        print(verdict if verdict.startswith("FAIL ") else "FAIL %s: merge step failed" % args.name)
        return 1
    print("PASS %s" % args.name)
    return 0


if __name__ == "__main__":
    sys.exit(main())
