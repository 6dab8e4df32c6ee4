#!/usr/bin/env python3
"""Build and run the self-checking benches, then print one closing count."""

import argparse
import re
import subprocess
import sys
import time

RESULT_RE = re.compile(r"^TEST\s+(\S+)\s+(PASS|FAIL)\b(.*)$")
CLOSING_RE = re.compile(r"^(\S+):\s+(\d+) passed, (\d+) failed")


def load_known(path):
    known = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def run_bench(bench, build, plusargs):
    target = f"{build}/{bench}/V{bench}"
    print(f"[{bench}] building", flush=True)
    built = subprocess.run(["make", "--no-print-directory", f"BUILD={build}", f"build-{bench}"])
    if built.returncode != 0:
        return None, f"build failed (exit {built.returncode})"

    print(f"[{bench}] running {' '.join(plusargs)}".rstrip(), flush=True)
    command = [target]
    if bench.startswith("tb_"):
        command += ["+verilator+rand+reset+2", "+verilator+seed+1"] + plusargs
    results = {}
    closing = None
    with subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          text=True, errors="replace") as proc:
        for line in proc.stdout:
            line = line.rstrip("\n")
            print(f"[{bench}] {line}", flush=True)
            match = RESULT_RE.match(line)
            if match:
                results[f"{bench}.{match.group(1)}"] = match.group(2) == "PASS"
            match = CLOSING_RE.match(line)
            if match:
                closing = (int(match.group(2)), int(match.group(3)))
    if closing is None:
        return results, f"no closing count (exit {proc.returncode})"
    counted_fail = sum(1 for ok in results.values() if not ok)
    if proc.returncode != 0 and counted_fail == 0:
        return results, f"exit {proc.returncode} with no failing test named"
    return results, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--benches", required=True)
    parser.add_argument("--plusargs", default="", help="plusargs for every bench")
    parser.add_argument("--bench-args", nargs=2, action="append", default=[],
                        metavar=("BENCH", "PLUSARGS"), help="extra plusargs for one bench")
    parser.add_argument("--known", required=True)
    args = parser.parse_args()

    known = load_known(args.known)
    plusargs = args.plusargs.split()
    passed, failed, known_failed, fixed = [], [], [], []
    start = time.time()

    extra = {}
    for bench, more in args.bench_args:
        extra[bench] = extra.get(bench, []) + more.split()

    for bench in args.benches.split():
        results, error = run_bench(bench, args.build, plusargs + extra.get(bench, []))
        if error:
            print(f"[{bench}] FAIL: {error}", flush=True)
            failed.append(f"{bench} ({error})")
        for name, ok in sorted((results or {}).items()):
            if ok:
                passed.append(name)
                if name in known:
                    fixed.append(name)
            elif name in known:
                known_failed.append(name)
            else:
                failed.append(name)

    print(f"test: wall time {time.time() - start:.0f} s")
    for name in known_failed:
        print(f"test: known failure {name}: {known[name]}")
    for name in fixed:
        print(f"test: {name} passes but is listed as a known failure")
    for name in failed:
        print(f"test: unexpected failure {name}")
    print(f"test: {len(known_failed)} known failures listed in the known issues")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
