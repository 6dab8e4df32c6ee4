#!/usr/bin/env python3
# Mutant runner
"""Apply each row of the mutant table to a copy of the tree and run its bench.

A row is killed when its bench reports a failure that the unmutated bench does
not: a test that passed now fails, a bound checker fires, or the cycle
watchdog expires. A build error, a crash or the wall-clock limit is never a
kill. A surviving row listed in proofs.txt passes only if its equivalence
proof passes and its controls are rejected in the same run.
"""

import argparse
import concurrent.futures
import errno
import os
import re
import shutil
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))

# Share the bench output format and the note parser with the test runner
sys.path.insert(0, os.path.dirname(HERE))
from run_tests import CLOSING_RE, RESULT_RE, load_known  # noqa: E402
COLUMNS = ["id", "unit", "kind", "file", "module", "operator", "bench", "plusargs", "old", "new"]
TREE_PARTS = ["Makefile", "rtl", "dv", "sw", "tests", "syn"]
WHOLE_DESIGN = {"tb_top", "tb_sova"}
# Checks that run as scripts of the tree and need no build. The RAM check runs the single-port
# shapes alone, because its one mutant row is in that wrapper and the wide register files take
# minutes each.
SCRIPT_BENCHES = {"ram_macros": ["python3", "syn/eqy/ram_macros.py", "build/ram_macros",
                                 "--only", "wp_ram_sp"]}
SIM_ARGS = ["+verilator+rand+reset+2", "+verilator+seed+1"]

CHECKER_RE = re.compile(r"Assertion failed|watchdog", re.IGNORECASE)

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def read_rows(path):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != len(COLUMNS):
                raise SystemExit(f"mutants: cannot parse table line: {line.rstrip()}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_notes(path):
    """Read 'Mxx reason' lines (waivers or proofs)."""
    return load_known(path) if os.path.exists(path) else {}


def read_known(path):
    known = {}
    for name, reason in read_notes(path).items():
        if name.startswith("mutants."):
            known[name.split(".", 1)[1]] = reason
    return known


def module_spans(lines):
    """Map each line index to the module that encloses it."""
    owner = []
    module = None
    for line in lines:
        found = re.match(r"\s*module\s+([A-Za-z_]\w*)", line)
        if found:
            module = found.group(1)
        owner.append(module)
        if re.match(r"\s*endmodule\b", line):
            module = None
    return owner


def locate(tree, row):
    """Find the row's line in the tree. It follows the line if the module moved files."""
    rtl = os.path.join(tree, "rtl")
    hits = []
    for name in sorted(os.listdir(rtl)):
        if not name.endswith(".v"):
            continue
        path = os.path.join(rtl, name)
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().split("\n")
        owners = module_spans(lines)
        for index, line in enumerate(lines):
            if line.strip() == row["old"]:
                hits.append((f"rtl/{name}", index, owners[index]))
    in_module = [hit for hit in hits if hit[2] == row["module"]]
    in_file = [hit for hit in in_module if hit[0] == row["file"]]
    for choice in (in_file, in_module, hits):
        if len(choice) == 1:
            return choice[0]
        if len(choice) > 1:
            return None
    return None


def copy_tree(source, tree):
    if os.path.exists(tree):
        shutil.rmtree(tree)
    os.makedirs(tree)
    for part in TREE_PARTS:
        origin = os.path.join(source, part)
        if os.path.isdir(origin):
            shutil.copytree(origin, os.path.join(tree, part))
        else:
            shutil.copy2(origin, os.path.join(tree, part))


def newest_source(root):
    """Return the latest modification time of the files that a copy takes."""
    latest = 0.0
    for part in TREE_PARTS:
        origin = os.path.join(root, part)
        if os.path.isfile(origin):
            latest = max(latest, os.path.getmtime(origin))
            continue
        for folder, folders, names in os.walk(origin):
            # Skip Python's byte code, which this runner itself writes
            folders[:] = [name for name in folders if name != "__pycache__"]
            for name in names:
                latest = max(latest, os.path.getmtime(os.path.join(folder, name)))
    return latest


def reuse_binary(build_dir, bench, tree):
    """Copy a bench binary built from this tree into the base copy, if it is newer
    than every source file. Returns True when it was taken."""
    if not build_dir or bench in SCRIPT_BENCHES:
        return False
    binary = os.path.join(build_dir, bench, f"V{bench}")
    if not os.path.exists(binary) or os.path.getmtime(binary) < newest_source(ROOT):
        return False
    target = os.path.join(tree, "build", bench)
    os.makedirs(target, exist_ok=True)
    # Link rather than copy where possible, because a write handle of this
    # process can leak into a child that another worker forks, and the binary
    # then cannot be started
    try:
        os.link(binary, os.path.join(target, f"V{bench}"))
    except OSError:
        shutil.copy2(binary, target)
    return True


def build(tree, bench, jobs, log, heavy, wrapper):
    if bench in SCRIPT_BENCHES:
        with open(log, "w", encoding="utf-8") as handle:
            handle.write(f"{bench} is a script and needs no build\n")
        return True
    command = ["make", "--no-print-directory", "-C", tree, "BUILD=build", f"JOBS={jobs}",
               f"build-{bench}"]
    queued = time.time()
    with open(log, "w", encoding="utf-8") as handle:
        if bench in WHOLE_DESIGN:
            with heavy:
                start = time.time()
                done = subprocess.run(wrapper + command, stdout=handle, stderr=subprocess.STDOUT)
        else:
            start = time.time()
            done = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT)
        handle.write(f"build: {bench} make took {time.time() - start:.0f} s after "
                     f"{start - queued:.0f} s in the queue\n")
    return done.returncode == 0


def simulate(tree, bench, plusargs, timeout, log, stop=None):
    """Run a bench and return (outcome, tests, closing, checker lines). Where
    stop is given, the run ends at the first output line for which it is true."""
    if bench in SCRIPT_BENCHES:
        command = SCRIPT_BENCHES[bench] + plusargs
    else:
        command = [os.path.join(tree, "build", bench, f"V{bench}")] + SIM_ARGS + plusargs
    for attempt in range(5):
        # Wait out a binary still held open for writing by a forked child
        try:
            proc = subprocess.Popen(command, cwd=tree, stdout=subprocess.PIPE,
                                    stderr=subprocess.STDOUT, text=True, errors="replace")
            break
        except OSError as error:
            if error.errno != errno.ETXTBSY or attempt == 4:
                raise
            time.sleep(1)
    expired = threading.Event()

    # Kill the run at the wall-clock limit
    def expire():
        expired.set()
        proc.kill()

    timer = threading.Timer(timeout, expire)
    timer.start()
    lines, stopped = [], False
    with proc:
        for line in proc.stdout:
            lines.append(line)
            if stop is not None and not stopped and stop(line.rstrip("\n")):
                stopped = True
                proc.kill()
    timer.cancel()
    code = proc.returncode
    output = "".join(lines)
    with open(log, "w", encoding="utf-8") as handle:
        handle.write(output)
    tests, closing, checker = {}, None, []
    for line in output.splitlines():
        match = RESULT_RE.match(line)
        if match:
            tests[match.group(1)] = match.group(2) == "PASS"
        match = CLOSING_RE.match(line)
        if match:
            closing = (int(match.group(2)), int(match.group(3)))
        if CHECKER_RE.search(line):
            checker.append(line.strip())
    if stopped:
        outcome = "stopped at the first new failure"
    elif expired.is_set():
        outcome = "timeout"
    elif code < 0:
        outcome = f"signal {-code}"
    else:
        outcome = f"exit {code}"
    return outcome, tests, closing, checker


def first_kill(base):
    """Return a test of a mutant run's output line that is true where the line
    shows a failure that the unmutated run did not have."""
    passed = {name for name, ok in base[1].items() if ok}
    seen = {re.sub(r"\d+", "N", line) for line in base[3]}

    def stop(line):
        match = RESULT_RE.match(line)
        if match:
            return match.group(2) == "FAIL" and match.group(1) in passed
        if CHECKER_RE.search(line):
            return re.sub(r"\d+", "N", line.strip()) not in seen
        return False

    return stop


def judge(base, mutant):
    """Decide a mutant run against the unmutated run of the same bench."""
    outcome, tests, closing, checker = mutant
    if outcome == "timeout":
        return "timeout", "wall-clock limit reached"
    if outcome.startswith("signal"):
        return "crash", outcome
    # A run stopped early ends on a failure the checks below name
    newly_failed = [name for name, ok in tests.items() if not ok and base[1].get(name, False)]
    if newly_failed:
        return "killed", "failed " + ",".join(sorted(newly_failed))
    seen = {re.sub(r"\d+", "N", line) for line in base[3]}
    new_checks = [line for line in checker if re.sub(r"\d+", "N", line) not in seen]
    if new_checks:
        return "killed", new_checks[0][:120]
    if closing and base[2] and closing[1] > base[2][1]:
        return "killed", f"closing count {closing[0]} passed, {closing[1]} failed"
    if closing is None and base[2] is not None:
        return "crash", f"no closing count ({outcome})"
    return "survived", f"{outcome}, all tests as unmutated"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--benches", default="", help="only rows run against these benches")
    parser.add_argument("--ids", default="", help="only these rows")
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--heavy", type=int, default=1,
                        help="whole-design builds allowed at one time")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per run")
    parser.add_argument("--proof-timeout", type=int, default=1800,
                        help="wall-clock seconds per eqy run of a proof or a control")
    parser.add_argument("--build-wrapper", default="",
                        help="command put in front of each whole-design build, such as a "
                             "machine's job-slot script")
    parser.add_argument("--build-jobs", type=int, default=1, help="make jobs of one mutant build")
    parser.add_argument("--heavy-build-jobs", type=int, default=0,
                        help="make jobs of one whole-design build, --build-jobs if 0")
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_failures.txt"))
    parser.add_argument("--base-build", default="",
                        help="build folder of this tree whose bench binaries may serve as the "
                             "unmutated benches when they are newer than every source")
    args = parser.parse_args()

    rows = read_rows(args.table)
    if args.benches:
        rows = [row for row in rows if row["bench"] in args.benches.split()]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    waivers = read_notes(os.path.join(HERE, "waivers.txt"))
    proofs = read_notes(os.path.join(HERE, "proofs.txt"))
    known = read_known(args.known)
    if len(waivers) > 2:
        print(f"mutants: {len(waivers)} waivers, at most 2 are allowed")
        return 1
    both = sorted(set(waivers) & set(proofs))
    if both:
        print(f"mutants: {','.join(both)} both waived and proved, so neither note holds")
        return 1
    if not rows:
        print("mutants: no row selected")
        return 1
    os.makedirs(args.work, exist_ok=True)
    heavy = threading.Semaphore(args.heavy)
    wrapper = args.build_wrapper.split()
    heavy_jobs = args.heavy_build_jobs or args.build_jobs
    start = time.time()

    # Build and run every bench unmutated first, once per set of plusargs
    benches = sorted({(row["bench"], row["plusargs"]) for row in rows})
    base_tree = os.path.join(args.work, "base")
    copy_tree(ROOT, base_tree)

    built = {}
    built_lock = threading.Lock()

    def run_base(key):
        bench, plusargs = key
        with built_lock:
            if bench not in built:
                built[bench] = threading.Lock()
        with built[bench]:
            binary = os.path.join(base_tree, "build", bench, f"V{bench}")
            if not os.path.exists(binary) and reuse_binary(args.base_build, bench, base_tree):
                say(f"mutants: unmutated {bench} taken from {args.base_build}")
            if bench not in SCRIPT_BENCHES and not os.path.exists(binary):
                say(f"mutants: building unmutated {bench}")
                log = os.path.join(args.work, f"base_{bench}_build.log")
                if not build(base_tree, bench, max(2, args.build_jobs), log, heavy, wrapper):
                    return key, None
        say(f"mutants: running unmutated {bench} {plusargs}")
        plus = [] if plusargs == "-" else plusargs.split()
        tag = re.sub(r"\W+", "_", plusargs).strip("_")
        return key, simulate(base_tree, bench, plus, args.timeout,
                             os.path.join(args.work, f"base_{bench}{tag}_run.log"))

    # Judge a row only against a base run that builds and passes a test
    def usable_base(key, result):
        if result is None:
            return f"unmutated {key[0]} does not build, so no row can run"
        passing = sorted(name for name, ok in result[1].items() if ok)
        if not passing:
            return f"unmutated {key[0]} passes no test, so it cannot kill a mutant"
        return None

    # Run the mutants, each in its own copy, while the unmutated benches run
    def run_row(row):
        tree = os.path.join(args.work, row["id"])
        copy_tree(ROOT, tree)
        hit = locate(tree, row)
        if hit is None:
            return row, "gone", "line not found once in the tree", ""
        relative, index, _ = hit
        path = os.path.join(tree, relative)
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().split("\n")
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"]
        with open(path, "w", encoding="utf-8") as handle:
            handle.write("\n".join(lines))
        say(f"mutants: {row['id']} applied to {relative}:{index + 1}, building {row['bench']}")
        whole = row["bench"] in WHOLE_DESIGN
        if not build(tree, row["bench"], heavy_jobs if whole else args.build_jobs,
                     os.path.join(args.work, f"{row['id']}_build.log"), heavy, wrapper):
            return row, "no build", "bench does not build with the fault", relative
        # Wait for the unmutated run, and stop the mutant run at its first new failure
        key = (row["bench"], row["plusargs"])
        _, base_result = base_futures[key].result()
        problem = usable_base(key, base_result)
        if problem:
            shutil.rmtree(os.path.join(tree, "build"), ignore_errors=True)
            return row, "no base", problem, relative
        plus = [] if row["plusargs"] == "-" else row["plusargs"].split()
        result = simulate(tree, row["bench"], plus, args.timeout,
                          os.path.join(args.work, f"{row['id']}_run.log"), first_kill(base_result))
        shutil.rmtree(os.path.join(tree, "build"), ignore_errors=True)
        status, detail = judge(base_result, result)
        return row, status, detail, relative

    # Import the proofs here, because they import this runner's table reader
    sys.path.insert(0, os.path.join(ROOT, "syn", "eqy"))
    from prove import check  # noqa: E402
    all_rows = {row["id"]: row for row in read_rows(args.table)}
    proved_rows = [row for row in rows if row["id"] in proofs]

    # Prove the listed rows beside the benches, each with its controls. A row
    # that its bench kills is killed whatever its proof gives.
    def run_proof(row):
        say(f"mutants: proving {row['id']} equivalent with eqy")
        try:
            return check(row["id"], all_rows, os.path.join(args.work, "proofs"),
                         args.proof_timeout, say)
        except SystemExit as error:
            return False, f"proof did not run: {error}", []

    # Start the unmutated runs first, so that they take the first workers
    results = []
    base_problem = {}
    proof_results = {}
    # Give the whole-design rows their own workers, so that rows waiting for a
    # whole-design build never hold up the others
    whole = [row for row in rows if row["bench"] in WHOLE_DESIGN]
    other = [row for row in rows if row["bench"] not in WHOLE_DESIGN]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs + len(benches)) as pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(whole))) as whole_pool:
        base_futures = {key: pool.submit(run_base, key) for key in benches}
        proof_futures = {row["id"]: pool.submit(run_proof, row) for row in proved_rows}
        futures = [whole_pool.submit(run_row, row) for row in whole]
        futures += [pool.submit(run_row, row) for row in other]
        for key, future in base_futures.items():
            result = future.result()[1]
            base_problem[key] = usable_base(key, result)
            if base_problem[key]:
                say(f"mutants: {base_problem[key]}")
            else:
                passing = sum(1 for ok in result[1].values() if ok)
                say(f"mutants: unmutated {key[0]} {result[0]}, {passing} tests pass")
        for future in concurrent.futures.as_completed(futures):
            row, status, detail, relative = future.result()
            say(f"mutants: {row['id']} {status} ({detail})")
            results.append((row, status, detail, relative))
        for name, future in proof_futures.items():
            proof_results[name] = future.result()
            say(f"mutants: {name} {'proved' if proof_results[name][0] else 'not proved'} "
                f"({proof_results[name][1]})")
    if any(base_problem.values()):
        print(f"mutants: {len(rows)} rows: 0 killed, 0 proved, 0 waived, 0 known, "
              f"0 survived, {len(rows)} not run")
        print(f"0 passed, {len(rows)} failed")
        return 1

    # Report the kill table
    results.sort(key=lambda item: item[0]["id"])
    passed, failed = 0, 0
    # Keep the earlier results of rows not run this time
    summary = os.path.join(args.work, "results.tsv")
    table = {}
    if os.path.exists(summary):
        with open(summary, encoding="utf-8") as handle:
            for line in handle.read().splitlines()[1:]:
                table[line.split("\t", 1)[0]] = line
    for row, status, detail, relative in results:
        table[row["id"]] = "\t".join([row["id"], row["unit"], row["kind"], row["operator"],
                                      row["bench"], status, detail, relative or row["file"]])
    with open(summary, "w", encoding="utf-8") as handle:
        handle.write("id\tunit\tkind\toperator\tbench\tstatus\tdetail\tfile\n")
        for name in sorted(table):
            handle.write(table[name] + "\n")
    print(f"mutants: wall time {time.time() - start:.0f} s")
    counts = {"killed": 0, "proved": 0, "waived": 0, "known": 0, "survived": 0, "not run": 0}
    for row, status, detail, relative in results:
        name = row["id"]
        if status == "killed":
            verdict, kind = "PASS", "killed"
        elif status == "survived" and name in proofs:
            proved, proof_detail, _ = proof_results[name]
            if proved:
                verdict, kind = "PASS", "proved"
                detail = f"proved equivalent ({proof_detail}): {proofs[name]}"
            else:
                verdict, kind = "FAIL", "survived"
                detail = f"not proved ({proof_detail})"
        elif status == "survived" and name in waivers:
            verdict, kind, detail = "PASS", "waived", f"waived: {waivers[name]}"
        else:
            verdict, kind = "FAIL", "survived" if status == "survived" else "not run"
        print(f"TEST {name} {verdict} {row['bench']} {row['unit']} {row['kind']} "
              f"{row['operator']} {status}: {detail}")
        if verdict == "PASS":
            passed += 1
        elif name in known:
            print(f"mutants: known failure {name}: {known[name]}")
            kind = "known"
        else:
            failed += 1
        counts[kind] += 1
    print(f"mutants: kill table in {os.path.relpath(summary, ROOT)}")
    rows_word = "row" if len(results) == 1 else "rows"
    print(f"mutants: {len(results)} {rows_word}: " + ", ".join(f"{count} {kind}"
                                                              for kind, count in counts.items()))
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
