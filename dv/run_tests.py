#!/usr/bin/env python3
"""Build and run the self-checking benches, then print one closing count."""

import argparse
import concurrent.futures
import re
import subprocess
import sys
import threading
import time

RESULT_RE = re.compile(r"^TEST\s+(\S+)\s+(PASS|FAIL)\b(.*)$")
CLOSING_RE = re.compile(r"^(\S+):\s+(\d+) passed, (\d+) failed")
BUILT_RE = re.compile(r"^build: (\S+) built$")
LISTED_RE = re.compile(r"^TESTLIST\s+(\S+)\s*$")
RUNNING_RE = re.compile(r"^\S+: running \d+ tests")
SIM_ARGS = ["+verilator+rand+reset+2", "+verilator+seed+1"]

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def load_known(path):
    known = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def bench_command(bench, build, plusargs):
    command = [f"{build}/{bench}/V{bench}"]
    if bench.startswith("tb_"):
        command += SIM_ARGS + plusargs
    return command


def run_once(bench, tag, command):
    """Run one bench process and return (results, closing, exit code)."""
    results = {}
    closing = None
    with subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          text=True, errors="replace") as proc:
        for line in proc.stdout:
            line = line.rstrip("\n")
            say(f"[{tag}] {line}")
            match = RESULT_RE.match(line)
            if match:
                results[f"{bench}.{match.group(1)}"] = match.group(2) == "PASS"
            match = CLOSING_RE.match(line)
            if match:
                closing = (int(match.group(2)), int(match.group(3)))
    return results, closing, proc.returncode


def list_tests(bench, build, plusargs):
    """Ask the bench for its expanded selection. A bench that starts running
    tests instead does not list, and is stopped."""
    names = []
    command = bench_command(bench, build, plusargs + ["+list"])
    with subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          text=True, errors="replace") as proc:
        for line in proc.stdout:
            match = LISTED_RE.match(line)
            if match:
                names.append(match.group(1))
            elif RUNNING_RE.match(line):
                proc.kill()
                return []
    return names if proc.returncode == 0 else []


def run_bench(bench, build, plusargs, shards):
    """Run one built bench, split into up to shards processes, and return
    (results, error)."""
    started = time.time()
    groups = []
    if shards > 1:
        names = list_tests(bench, build, plusargs)
        count = min(shards, len(names))
        groups = [names[index::count] for index in range(count)] if count > 1 else []
    if groups:
        say(f"[{bench}] running {len(names)} tests in {len(groups)} processes")
        rest = [arg for arg in plusargs if not arg.startswith("+test=")]
        runs = [(f"{bench}.{index}", rest + ["+test=" + ",".join(group)], group)
                for index, group in enumerate(groups)]
    else:
        runs = [(bench, plusargs, None)]

    results, errors = {}, []

    def run_part(part):
        tag, args, group = part
        say(f"[{tag}] running {' '.join(args)}".rstrip())
        found, closing, code = run_once(bench, tag, bench_command(bench, build, args))
        if closing is None:
            return found, f"{tag}: no closing count (exit {code})"
        if code != 0 and all(found.values()):
            return found, f"{tag}: exit {code} with no failing test named"
        if group is not None and len(found) != len(group):
            return found, f"{tag}: {len(found)} of {len(group)} tests reported"
        return found, None

    with concurrent.futures.ThreadPoolExecutor(max_workers=len(runs)) as pool:
        for found, error in pool.map(run_part, runs):
            results.update(found)
            if error:
                errors.append(error)
    say(f"[{bench}] finished in {time.time() - started:.0f} s")
    return results, "; ".join(errors) if errors else None


def build_and_run(benches, build, jobs, plusargs, split):
    """Build every bench in one make, and run each as soon as it is built."""
    outcome = {}
    started = time.time()
    command = ["make", "--no-print-directory", "-k", f"-j{jobs}", f"BUILD={build}", f"JOBS={jobs}"]
    command += [f"build-{bench}" for bench in benches]
    say(f"test: building {' '.join(benches)} with {jobs} jobs")
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(benches))) as pool:
        runs = {}
        with subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, errors="replace") as proc:
            for line in proc.stdout:
                line = line.rstrip("\n")
                say(f"[build] {line}")
                match = BUILT_RE.match(line)
                if match and match.group(1) in benches and match.group(1) not in runs:
                    bench = match.group(1)
                    say(f"[{bench}] built after {time.time() - started:.0f} s")
                    shards = jobs if bench in split else 1
                    runs[bench] = pool.submit(run_bench, bench, build, plusargs[bench], shards)
        if proc.returncode != 0:
            say(f"test: make exited {proc.returncode}")
        for bench in benches:
            if bench in runs:
                outcome[bench] = runs[bench].result()
            else:
                outcome[bench] = (None, f"build failed (make exit {proc.returncode})")
    return outcome


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--benches", required=True)
    parser.add_argument("--jobs", type=int, default=2, help="make jobs shared by every build")
    parser.add_argument("--plusargs", default="", help="plusargs for every bench")
    parser.add_argument("--bench-args", nargs=2, action="append", default=[],
                        metavar=("BENCH", "PLUSARGS"), help="extra plusargs for one bench")
    parser.add_argument("--split", default="",
                        help="benches whose selection runs in up to JOBS processes")
    parser.add_argument("--known", required=True)
    args = parser.parse_args()

    known = load_known(args.known)
    benches = args.benches.split()
    passed, failed, known_failed, fixed = [], [], [], []
    start = time.time()

    plusargs = {bench: args.plusargs.split() for bench in benches}
    for bench, more in args.bench_args:
        if bench in plusargs:
            plusargs[bench] += more.split()

    outcome = build_and_run(benches, args.build, args.jobs, plusargs, args.split.split())
    for bench in benches:
        results, error = outcome[bench]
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
