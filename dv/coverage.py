#!/usr/bin/env python3
"""Run a coverage build of tb_top one test per process, merge the data and report it."""

import argparse
import collections
import concurrent.futures
import glob
import itertools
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
ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
EXCLUSION_FIELDS = 5
RUN_RECORD = "coverage_run.txt"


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


def git_revision():
    """Revision of the tree, marked when the RTL or the benches differ from it."""
    try:
        revision = subprocess.run(["git", "-C", ROOT, "rev-parse", "--short", "HEAD"],
                                  capture_output=True, text=True, check=True).stdout.strip()
        changes = subprocess.run(["git", "-C", ROOT, "status", "--porcelain", "--", "rtl", "dv"],
                                 capture_output=True, text=True, check=True).stdout.strip()
    except (OSError, subprocess.CalledProcessError):
        return "unknown"
    return revision + (" with local changes to rtl or dv" if changes else "")


def write_run_record(args, tests):
    with open(os.path.join(args.build, RUN_RECORD), "w", encoding="utf-8") as handle:
        handle.write(f"revision {git_revision()}\n")
        for name in tests:
            handle.write(f"test {name}\n")


def read_run_record(args):
    """Revision and tests of the run that wrote the merged data, or None without a record."""
    path = os.path.join(args.build, RUN_RECORD)
    if not os.path.exists(path):
        return None
    record = {"revision": None, "tests": []}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            key, _, value = line.strip().partition(" ")
            if key == "revision":
                record["revision"] = value
            elif key == "test":
                record["tests"].append(value)
            elif key:
                raise ValueError(f"{path}: cannot read {line.strip()!r}")
    return record


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", lambda match: re.sub(r"[^\n]", " ", match.group(0)), text,
                  flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def braced(text, start):
    """Text inside the brace at start and its match, and the position after the match."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "{":
            depth += 1
        elif text[index] == "}":
            depth -= 1
            if depth == 0:
                return text[start + 1:index], index + 1
    raise ValueError("unbalanced braces")


def bench_bins(path):
    """Every bin that the bench's covergroups define, named as Verilator names it in the data.

    Only explicit single bins and plain crosses of them are read. Any other covergroup syntax
    raises ValueError, so a new construct fails the report instead of dropping its bins."""
    with open(path, encoding="utf-8") as handle:
        text = strip_comments(handle.read())
    label_re = re.compile(r"\s*(\w+)\s*:\s*(coverpoint|cross)\b")
    bins_re = re.compile(r"bins\s+(\w+)\s*=\s*\{[^{}]*\}", flags=re.S)
    names = []
    for group in re.finditer(r"\bcovergroup\s+(\w+)\b(.*?)\bendgroup\b", text, flags=re.S):
        group_name, body = group.group(1), group.group(2)
        body = body[body.index(";") + 1:]
        points = {}
        position = 0
        while body[position:].strip():
            match = label_re.match(body, position)
            if not match:
                raise ValueError(f"{group_name}: cannot read {body[position:].strip()[:60]!r}")
            label, kind = match.group(1), match.group(2)
            if kind == "coverpoint":
                brace = body.find("{", match.end())
                semicolon = body.find(";", match.end())
                if brace < 0 or 0 <= semicolon < brace:
                    raise ValueError(f"{group_name}.{label}: coverpoint without explicit bins")
                inner, position = braced(body, brace)
                points[label] = []
                for statement in (item.strip() for item in inner.split(";")):
                    if not statement:
                        continue
                    bin_match = bins_re.fullmatch(statement)
                    if not bin_match:
                        raise ValueError(f"{group_name}.{label}: cannot read {statement[:60]!r}")
                    points[label].append(bin_match.group(1))
                names.extend(f"{group_name}.{label}.{name}" for name in points[label])
            else:
                semicolon = body.find(";", match.end())
                operands = [item.strip() for item in body[match.end():semicolon].split(",")]
                if semicolon < 0 or any(item not in points for item in operands):
                    raise ValueError(f"{group_name}.{label}: cannot read the cross")
                for combination in itertools.product(*(points[item] for item in operands)):
                    names.append(f"{group_name}.{label}." + "_x_".join(combination))
                position = semicolon + 1
    repeated = sorted(name for name, count in collections.Counter(names).items() if count > 1)
    if repeated:
        raise ValueError(f"bins defined twice: {', '.join(repeated)}")
    return names


def load_exclusions(path, cover_source, defined_bins):
    """Rows of the exclusion list, each line point resolved to its line in the RTL file.

    A row names its point by the text of the line, which must occur on exactly one line of
    the file, so that the list follows lines that move and fails when a line changes."""
    rows = []
    errors = []
    seen = set()
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            where = f"{path}:{number}"
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in line.rstrip("\n").split("\t")]
            if len(fields) != EXCLUSION_FIELDS or not all(fields):
                errors.append(f"{where}: not {EXCLUSION_FIELDS} tab-separated fields")
                continue
            unit, source, point, anchor, reason = fields
            row = {"where": where, "unit": unit, "file": source, "point": point,
                   "anchor": anchor, "reason": reason, "line": None, "matched": False}
            if (unit, source, point, anchor) in seen:
                errors.append(f"{where}: repeats an earlier row")
                continue
            seen.add((unit, source, point, anchor))

            # Bins are named as the data names them
            if point == "bin":
                if source != cover_source:
                    errors.append(f"{where}: bins are defined in {cover_source}, not {source}")
                elif not anchor.startswith(unit + "."):
                    errors.append(f"{where}: bin {anchor} is not in covergroup {unit}")
                elif anchor not in defined_bins:
                    errors.append(f"{where}: the bench defines no bin {anchor}")
                else:
                    rows.append(row)
                continue

            # Line points are found by their text
            if rtl_module({"f": source}) != unit:
                errors.append(f"{where}: {source} is not the file of unit {unit}")
                continue
            try:
                with open(os.path.join(ROOT, source), encoding="utf-8") as rtl:
                    found = [index for index, text in enumerate(rtl, start=1) if anchor in text]
            except OSError as error:
                errors.append(f"{where}: {error}")
                continue
            if len(found) != 1:
                errors.append(f"{where}: {anchor!r} is on {len(found)} lines of {source},"
                              " not exactly one")
                continue
            row["line"] = str(found[0])
            rows.append(row)
    return rows, errors


def listed_units(path):
    """Units of the design's file list, each named after its RTL file."""
    units = set()
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            module = rtl_module({"f": line.split("#", 1)[0].strip()})
            if module:
                units.add(module)
    return units


def same_file(data_file, source):
    return data_file == source or data_file.endswith("/" + source)


def pct(hit, count):
    return 100.0 * hit / max(1, count)


def report(args):
    merged = os.path.join(args.build, "coverage.dat")
    errors = []
    out = []
    if args.report_only:
        out.append(f"report only: {merged} read again, with no build and no test run")
        try:
            record = read_run_record(args)
        except ValueError as error:
            errors.append(str(error))
            record = None
        if record is None:
            logs = len(glob.glob(os.path.join(args.build, "tests", "*.log")))
            out.append(f"tests merged: not recorded with the data ({logs} test logs read"
                       " for the cover notes)")
            out.append("revision of the data: not recorded, so the data cannot be tied to"
                       " this tree")
        else:
            out.append(f"tests merged: {len(record['tests'])}")
            out.append(f"revision of the data: {record['revision']}, this tree:"
                       f" {git_revision()}")
    else:
        merged_tests = merge(args)
        write_run_record(args, merged_tests)
        out.append(f"tests merged: {len(merged_tests)}")
    if not os.path.exists(merged):
        print(f"coverage: no merged data at {merged}")
        return 1

    # Bins the bench defines, and the excluded points
    cover_source = os.path.relpath(os.path.abspath(args.cover_source), ROOT)
    try:
        defined_bins = bench_bins(args.cover_source)
    except (OSError, ValueError) as error:
        errors.append(f"{args.cover_source}: {error}")
        defined_bins = []
    if not defined_bins:
        errors.append(f"no covergroup bin read from {args.cover_source}")
    try:
        exclusions, exclusion_errors = load_exclusions(args.exclusions, cover_source,
                                                       set(defined_bins))
    except OSError as error:
        exclusions, exclusion_errors = [], [str(error)]
    errors.extend(exclusion_errors)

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
    if args.lines_only and toggles:
        errors.append("toggle points in data that should hold lines only")
    if not args.lines_only and not toggles:
        errors.append("no toggle coverage section")
    if not args.lines_only and not bins:
        errors.append("no covergroup section")
    for group in [] if args.lines_only else COVERGROUPS:
        if not any(name.startswith(group + ".") for name in bins):
            errors.append(f"covergroup {group} missing")

    # Name the units of the file list that have no line point, which a build with
    # toggles shows with toggle points alone
    try:
        absent = sorted(listed_units(args.file_list) - set(lines))
    except OSError as error:
        absent = []
        errors.append(str(error))

    # Bins of the bench and of the data must agree
    if args.lines_only:
        defined_bins = []
    missing_bins = [name for name in defined_bins if name not in bins]
    undefined_bins = sorted(name for name in bins if defined_bins and name not in defined_bins)
    if missing_bins:
        errors.append(f"bins of the bench missing from the data, which an older bench wrote:"
                      f" {', '.join(missing_bins)}")
    if undefined_bins:
        errors.append(f"bins of the data that the bench does not define:"
                      f" {', '.join(undefined_bins)}")

    # Match every exclusion to exactly one unhit point
    excluded_places = {}
    excluded_bins = {}
    for row in exclusions:
        if row["point"] == "bin" and args.lines_only:
            continue
        if row["point"] == "bin":
            if row["anchor"] not in bins:
                errors.append(f"{row['where']}: bin {row['anchor']} is not in the data")
            elif bins[row["anchor"]] > 0:
                errors.append(f"{row['where']}: excluded bin {row['anchor']} was hit"
                              f" {bins[row['anchor']]} times, so its reason does not hold")
            else:
                excluded_bins[row["anchor"]] = row
                row["matched"] = True
            continue
        matches = [place for place in lines.get(row["unit"], {})
                   if same_file(place[0] or "", row["file"]) and place[1] == row["line"]
                   and place[3] == row["point"]]
        label = f"{row['file']}:{row['line']} {row['point']}"
        if not matches:
            errors.append(f"{row['where']}: no {label} point in the data")
        elif len(matches) > 1:
            errors.append(f"{row['where']}: {label} names {len(matches)} points of the data")
        elif lines[row["unit"]][matches[0]] > 0:
            errors.append(f"{row['where']}: excluded point {label} was hit"
                          f" {lines[row['unit']][matches[0]]} times, so its reason does not hold")
        else:
            excluded_places[(row["unit"], matches[0])] = row
            row["matched"] = True

    # Per-unit table, raw and with the exclusions taken out
    toggle_head = "" if args.lines_only else f" {'toggles':>15} {'toggle %':>8}"
    out.append(f"{'unit':<24} {'lines':>13} {'line %':>7} {'excl':>5} {'counted':>13}"
               f" {'line %':>7}{toggle_head}")
    total = collections.Counter()
    below_raw = []
    below = []
    below_figures = {}
    uncovered = []
    for module in sorted(set(lines) | set(toggles)):
        line_points = lines.get(module, {})
        toggle_points = toggles.get(module, {})
        line_hit = sum(1 for hits in line_points.values() if hits > 0)
        excluded = sum(1 for place in line_points if (module, place) in excluded_places)
        counted = len(line_points) - excluded
        toggle_hit = sum(1 for hits in toggle_points.values() if hits > 0)
        line_pct = 100.0 * line_hit / len(line_points) if line_points else 100.0
        counted_pct = 100.0 * line_hit / counted if counted else 100.0
        toggle_pct = 100.0 * toggle_hit / len(toggle_points) if toggle_points else 100.0
        total.update(line_hit=line_hit, lines=len(line_points), excluded=excluded,
                     counted=counted, toggle_hit=toggle_hit, toggles=len(toggle_points))
        if line_pct < LINE_TARGET:
            below_raw.append(module)
        if counted_pct < LINE_TARGET:
            below.append(module)
            below_figures[module] = (line_hit, counted)
        toggle_text = "" if args.lines_only else (f" {toggle_hit:>7}/{len(toggle_points):<7}"
                                                   f" {toggle_pct:>8.1f}")
        out.append(f"{module:<24} {line_hit:>6}/{len(line_points):<6} {line_pct:>7.1f}"
                   f" {excluded:>5} {line_hit:>6}/{counted:<6} {counted_pct:>7.1f}{toggle_text}")
        for place, hits in sorted(line_points.items(), key=lambda item: int(item[0][1] or 0)):
            if hits == 0:
                mark = " excluded" if (module, place) in excluded_places else ""
                uncovered.append(f"{place[0]}:{place[1]} {module} {place[3] or ''}".rstrip()
                                 + mark)
    toggle_text = "" if args.lines_only else (f" {total['toggle_hit']:>7}/{total['toggles']:<7}"
                                               f" {pct(total['toggle_hit'], total['toggles']):>8.1f}")
    out.append(f"{'total':<24} {total['line_hit']:>6}/{total['lines']:<6}"
               f" {pct(total['line_hit'], total['lines']):>7.1f} {total['excluded']:>5}"
               f" {total['line_hit']:>6}/{total['counted']:<6}"
               f" {pct(total['line_hit'], total['counted']):>7.1f}{toggle_text}")
    out.append(f"units below {LINE_TARGET:.0f}% of lines: {len(below)} with the exclusions"
               + (f" ({', '.join(below)})" if below else "")
               + f", {len(below_raw)} raw" + (f" ({', '.join(below_raw)})" if below_raw else ""))
    if absent:
        out.append(f"units of {os.path.relpath(args.file_list, ROOT)} without a line point:"
                   f" {', '.join(absent)}")
    if args.fail_below and below:
        errors.append(f"units below {LINE_TARGET:.0f}% of lines with the exclusions: "
                      + ", ".join(f"{module} {pct(*below_figures[module]):.1f}%"
                                  for module in below))
    out.append("")

    # Bins with their hits and the tests that hit them
    if args.lines_only:
        out.append("cover points: not reported, because the run checks lines only")
    else:
        out.extend(bin_report(args, defined_bins, bins, excluded_bins, missing_bins,
                              undefined_bins))
    out.append("")

    # Exclusions with their reasons
    out.append(f"exclusions from {args.exclusions}: line points {len(excluded_places)},"
               f" bins {len(excluded_bins)}")
    for row in (row for row in exclusions if row["matched"]):
        if row["point"] == "bin":
            out.append(f"  {row['anchor']} bin: {row['reason']}")
        else:
            out.append(f"  {row['file']}:{row['line']} {row['point']} ({row['unit']}):"
                       f" {row['reason']}")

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


def bin_report(args, defined_bins, bins, excluded_bins, missing_bins, undefined_bins):
    """Lines of the report that give every bin with its hits and the tests that hit it."""
    out = ["cover point hits and the tests that hit them"]
    hitters = attribution(args)
    for name in sorted(set(defined_bins) | set(bins)):
        short = name.replace(".cp_action.", ".").replace(".cp_error.", ".").replace(
            ".cp_corner.", ".")
        if name not in bins:
            out.append(f"{short:<58} {'-':>7}  missing from the data")
            continue
        if name in excluded_bins:
            out.append(f"{short:<58} {bins[name]:>7}  excluded")
            continue
        who = sorted(set(hitters.get(name, [])))
        shown = ", ".join(who[:4]) + (f" and {len(who) - 4} more" if len(who) > 4 else "")
        state = "  not defined by the bench" if name in undefined_bins else ""
        out.append(f"{short:<58} {bins[name]:>7}  {shown}{state}".rstrip())
    hit = sum(1 for name in defined_bins if bins.get(name, 0) > 0)
    counted_bins = len(defined_bins) - len(excluded_bins)
    out.append(f"cover points hit: {hit} of {len(defined_bins)} raw, {hit} of {counted_bins}"
               f" with {len(excluded_bins)} excluded"
               + (f", {len(missing_bins)} missing from the data" if missing_bins else ""))
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/cov")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--plusargs", default="+test=all")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--binary", help="bench binary, by default the one in the build")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--cover-source", default="dv/tb_top/tb_cover.svh",
                        help="bench file that defines the covergroups")
    parser.add_argument("--report-only", action="store_true",
                        help="report the merged data of an earlier run again")
    parser.add_argument("--lines-only", action="store_true",
                        help="the build counts lines without toggles, and bins are not reported")
    parser.add_argument("--fail-below", action="store_true",
                        help=f"fail when a unit is below {LINE_TARGET:.0f}%% of its lines"
                             " with the exclusions taken out")
    parser.add_argument("--file-list", default=os.path.join(ROOT, "rtl", "wp_top.f"),
                        help="file list whose every unit must have line points")
    args = parser.parse_args()
    status = 0
    if not args.report_only:
        status = run(args)
    status |= report(args)
    print(f"coverage: {'FAIL' if status else 'done'}")
    return status


if __name__ == "__main__":
    sys.exit(main())
