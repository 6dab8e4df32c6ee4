#!/usr/bin/env python3
"""Run the coverage build of tb_top one test per process, merge the data and report it."""

import argparse
import collections
import concurrent.futures
import glob
import os
import re
import subprocess
import sys
import time

SIM_ARGS = ["+verilator+rand+reset+2", "+verilator+seed+1"]
# Line-buffer the bench's output, so that a crash does not lose its last lines
LINE_BUFFERED = ["stdbuf", "-oL"]
RESULT_RE = re.compile(r"^TEST\s+(\S+)\s+(PASS|FAIL)\b")
CLOSING_RE = re.compile(r"^tb_top:\s+(\d+) passed, (\d+) failed")
LISTED_RE = re.compile(r"^TESTLIST\s+(\S+)\s*$")
POINT_RE = re.compile(r"^C '(.*)' (\d+)$")
NOTE_RE = re.compile(r"^tb_top:\s+cover (\S+)\s*$")
COVERGROUPS = ["cg_format", "cg_iterations", "cg_action", "cg_error", "cg_corner"]
LINE_TARGET = 90.0


def load_known(path):
    known = set()
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                known.add(line.split()[0])
    return known


def list_tests(binary, plusargs, out_dir):
    # Send the listing run's own coverage data to the build, not to the working directory
    data = os.path.join(out_dir, "list.dat")
    out = subprocess.run(LINE_BUFFERED + [binary] + SIM_ARGS + plusargs +
                         ["+list", f"+verilator+coverage+file+{data}"],
                         capture_output=True,
                         text=True, errors="replace", check=False)
    if os.path.exists(data):
        os.remove(data)
    return [m.group(1) for m in map(LISTED_RE.match, out.stdout.splitlines()) if m]


def run_test(binary, out_dir, name):
    """Run one test in its own process and return (passed or None, log path)."""
    data = os.path.join(out_dir, f"{name}.dat")
    log = os.path.join(out_dir, f"{name}.log")
    for path in (data, log):
        if os.path.exists(path):
            os.remove(path)
    command = LINE_BUFFERED + [binary] + SIM_ARGS + [f"+test={name}",
                                                     f"+verilator+coverage+file+{data}"]
    passed = None
    closing = False
    started = time.time()
    with open(log + ".part", "w", encoding="utf-8") as handle, subprocess.Popen(
            command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
            errors="replace") as proc:
        for line in proc.stdout:
            handle.write(line)
            match = RESULT_RE.match(line)
            if match and match.group(1) == name:
                passed = match.group(2) == "PASS"
            if CLOSING_RE.match(line):
                closing = True
    os.replace(log + ".part", log)
    if not closing or not os.path.exists(data):
        passed = None
    state = {True: "PASS", False: "FAIL", None: "no result"}[passed]
    print(f"[cov] {name} {state} in {time.time() - started:.0f} s", flush=True)
    return passed


def run(args):
    binary = args.binary or os.path.join(args.build, "tb_top", "Vtb_top")
    if not os.path.exists(binary):
        print(f"coverage: no coverage build at {binary}")
        return 1
    out_dir = os.path.join(args.build, "tests")
    os.makedirs(out_dir, exist_ok=True)
    names = list_tests(binary, args.plusargs.split(), args.build)
    if not names:
        print("coverage: the bench listed no test")
        return 1
    for path in glob.glob(os.path.join(out_dir, "*.dat")) + glob.glob(os.path.join(out_dir, "*.log")):
        os.remove(path)
    print(f"coverage: running {len(names)} tests, {args.jobs} at a time", flush=True)
    started = time.time()
    errors = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = dict(zip(names, pool.map(lambda name: run_test(binary, out_dir, name), names)))
    known = load_known(args.known)
    failed = sorted(name for name, passed in results.items() if passed is False)
    for name, passed in results.items():
        if passed is None:
            errors.append(f"test {name} gave no result or no coverage data")
        elif not passed and f"tb_top.{name}" not in known:
            errors.append(f"test {name} failed")
    print(f"coverage: {sum(1 for p in results.values() if p)} passed, {len(failed)} failed"
          f" ({sum(1 for n in failed if f'tb_top.{n}' in known)} known)"
          f" in {(time.time() - started) / 60:.1f} minutes", flush=True)
    for error in errors:
        print(f"coverage: {error}")
    return 1 if errors else 0


def merge(args):
    """Merge the data of every finished test and return the tests merged."""
    out_dir = os.path.join(args.build, "tests")
    data = sorted(glob.glob(os.path.join(out_dir, "*.dat")))
    merged = os.path.join(args.build, "coverage.dat")
    if os.path.exists(merged):
        os.remove(merged)
    if data:
        subprocess.run(["verilator_coverage", "--write", merged] + data, check=True)
    return [os.path.basename(path)[:-4] for path in data]


def attribution(args):
    """Tests that hit each bin, from the bench's cover lines."""
    tests = collections.defaultdict(list)
    for log in sorted(glob.glob(os.path.join(args.build, "tests", "*.log"))):
        name = os.path.basename(log)[:-4]
        with open(log, encoding="utf-8", errors="replace") as handle:
            for line in handle:
                match = NOTE_RE.match(line)
                if match:
                    tests[match.group(1)].append(name)
    return tests


def parse_point(key):
    fields = {}
    for item in key.split("\x01"):
        if not item:
            continue
        name, sep, value = item.partition("\x02")
        if not sep:
            raise ValueError(f"field without a value: {item!r}")
        fields[name] = value
    return fields


def rtl_module(fields):
    """Unit of a point, named after its RTL file, so that every parameter set of a module and
    every instance count as one."""
    match = re.search(r"(^|/)rtl/(wp_\w+)\.v$", fields.get("f", ""))
    return match.group(2) if match else None


def report(args):
    merged_tests = merge(args)
    merged = os.path.join(args.build, "coverage.dat")
    errors = []
    if not os.path.exists(merged):
        print(f"coverage: no merged data at {merged}")
        return 1

    # Points by kind, with the instances of one module merged
    lines = collections.defaultdict(dict)
    toggles = collections.defaultdict(dict)
    bins = {}
    with open(merged, encoding="utf-8", errors="replace") as handle:
        header = handle.readline().rstrip("\n")
        if not header.startswith("# SystemC::Coverage"):
            errors.append(f"unexpected header {header!r}")
        for number, line in enumerate(handle, start=2):
            line = line.rstrip("\n")
            match = POINT_RE.match(line)
            if not match:
                errors.append(f"line {number} not parsed: {line[:80]!r}")
                continue
            try:
                fields = parse_point(match.group(1))
            except ValueError as error:
                errors.append(f"line {number}: {error}")
                continue
            hits = int(match.group(2))
            kind = fields.get("t", "")
            if kind == "covergroup":
                bins[fields.get("h", "")] = bins.get(fields.get("h", ""), 0) + hits
                continue
            module = rtl_module(fields)
            if module is None:
                continue
            place = (fields.get("f"), fields.get("l"), fields.get("n"), fields.get("o"),
                     fields.get("S"))
            table = lines if kind in ("line", "branch") else toggles if kind == "toggle" else None
            if table is None:
                continue
            table[module][place] = table[module].get(place, 0) + hits

    if not lines:
        errors.append("no line coverage section")
    if not toggles:
        errors.append("no toggle coverage section")
    if not bins:
        errors.append("no covergroup section")
    for group in COVERGROUPS:
        if not any(name.startswith(group + ".") for name in bins):
            errors.append(f"covergroup {group} missing")

    # Per-unit table
    out = []
    out.append(f"{'unit':<24} {'lines':>13} {'line %':>7} {'toggles':>15} {'toggle %':>8}")
    total = [0, 0, 0, 0]
    below = []
    uncovered = []
    for module in sorted(set(lines) | set(toggles)):
        line_points = lines.get(module, {})
        toggle_points = toggles.get(module, {})
        line_hit = sum(1 for hits in line_points.values() if hits > 0)
        toggle_hit = sum(1 for hits in toggle_points.values() if hits > 0)
        line_pct = 100.0 * line_hit / len(line_points) if line_points else 100.0
        toggle_pct = 100.0 * toggle_hit / len(toggle_points) if toggle_points else 100.0
        total[0] += line_hit
        total[1] += len(line_points)
        total[2] += toggle_hit
        total[3] += len(toggle_points)
        if line_pct < LINE_TARGET:
            below.append(module)
        out.append(f"{module:<24} {line_hit:>6}/{len(line_points):<6} {line_pct:>7.1f}"
                   f" {toggle_hit:>7}/{len(toggle_points):<7} {toggle_pct:>8.1f}")
        for place, hits in sorted(line_points.items(), key=lambda item: int(item[0][1] or 0)):
            if hits == 0:
                uncovered.append(f"{place[0]}:{place[1]} {module} {place[3] or ''}".rstrip())
    out.append(f"{'total':<24} {total[0]:>6}/{total[1]:<6} {100.0 * total[0] / max(1, total[1]):>7.1f}"
               f" {total[2]:>7}/{total[3]:<7} {100.0 * total[2] / max(1, total[3]):>8.1f}")
    out.append(f"units below {LINE_TARGET:.0f}% of lines: {len(below)}"
               + (f" ({', '.join(below)})" if below else ""))
    out.append("")
    out.append("cover point hits and the tests that hit them")
    hitters = attribution(args)
    for name in sorted(bins):
        short = name.replace(".cp_action.", ".").replace(".cp_error.", ".").replace(
            ".cp_corner.", ".")
        who = sorted(set(hitters.get(name, [])))
        shown = ", ".join(who[:4]) + (f" and {len(who) - 4} more" if len(who) > 4 else "")
        out.append(f"{short:<58} {bins[name]:>7}  {shown}".rstrip())
    missed = sorted(name for name, hits in bins.items() if hits == 0)
    out.append(f"cover points hit: {len(bins) - len(missed)} of {len(bins)}")

    out.insert(0, f"tests merged: {len(merged_tests)}")
    text = "\n".join(out) + "\n"
    with open(os.path.join(args.build, "coverage_report.txt"), "w", encoding="utf-8") as handle:
        handle.write(text)
    with open(os.path.join(args.build, "uncovered_lines.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(uncovered) + "\n")
    for line in out:
        print(f"coverage: {line}")
    print(f"coverage: report in {args.build}/coverage_report.txt, "
          f"{len(uncovered)} uncovered line points in {args.build}/uncovered_lines.txt")
    for error in errors:
        print(f"coverage: {error}")
    return 1 if errors else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/cov")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--plusargs", default="+test=all")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--binary", help="bench binary, by default the one in the build")
    parser.add_argument("--report-only", action="store_true")
    args = parser.parse_args()
    status = 0
    if not args.report_only:
        status = run(args)
    status |= report(args)
    print(f"coverage: {'FAIL' if status else 'done'}")
    return status


if __name__ == "__main__":
    sys.exit(main())
