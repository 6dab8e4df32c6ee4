#!/usr/bin/env python3
# Mutant equivalence proofs
"""Prove surviving mutant rows equivalent to the design with eqy.

Gold is the row's module as it stands, and gate is a copy named
<module>_mutant with the row applied, which the gate script renames back so
that eqy can match the two. Every proof has controls, each a one-line fault of
the same module applied the same way and run through the same setup, and each
must be rejected with a counterexample. A row counts as proved only when its
proof passes and every control is rejected in the same run.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv", "mutants"))
from run import read_rows  # noqa: E402

# Faults of our own for the controls, each on a line of the proved module
OWN_FAULTS = {
    "M37.short_sign": {
        "file": "rtl/wp_eq.v",
        "module": "wp_eq",
        "old": "{{2{tone_q_hist_reg[0][TI_W-1]}}, tone_q_hist_reg[0]} +",
        "new": "{{1{tone_q_hist_reg[0][TI_W-1]}}, tone_q_hist_reg[0]} +",
    },
    "M07.count_clear": {
        "file": "rtl/wp_sova_pm.v",
        "module": "wp_sova_pm",
        "old": "seam_count_reg <= 2'd0;",
        "new": "seam_count_reg <= 2'd1;",
    },
    "M14.gear_select": {
        "file": "rtl/wp_timing_loop.v",
        "module": "wp_timing_loop",
        "old": "if (acquire) begin",
        "new": "if (!(acquire)) begin",
    },
}

# Row, eqy setup, and the controls that the setup must reject
PROOFS = {
    "M07": ("sova_pm_seam", ["M07.count_clear"]),
    "M14": ("timing_loop_acq_len", ["M34", "M14.gear_select"]),
    "M37": ("eq_tone_sum", ["M37.short_sign"]),
}

DONE_RE = re.compile(r"DONE \((\w+), rc=\d+\)")
print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def fault(name, rows):
    """Return the row or own fault of that name, with its id."""
    if name in OWN_FAULTS:
        return dict(OWN_FAULTS[name], id=name)
    if name in rows:
        return rows[name]
    raise SystemExit(f"eqy: no row or fault named {name}")


def mutant_source(row):
    """The row's file with the row applied and its module renamed."""
    with open(os.path.join(ROOT, row["file"]), encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    hits = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if len(hits) != 1:
        raise SystemExit(f"eqy: {row['id']} line found {len(hits)} times in {row['file']}")
    line = lines[hits[0]]
    lines[hits[0]] = line[:len(line) - len(line.lstrip())] + row["new"]
    text = "\n".join(lines)
    text, renamed = re.subn(rf"^module\s+{row['module']}\b", f"module {row['module']}_mutant",
                            text, count=1, flags=re.MULTILINE)
    if renamed != 1:
        raise SystemExit(f"eqy: module {row['module']} not found in {row['file']}")
    return text


def setup_sources(setup):
    """Return the source files that the setup's scripts read."""
    with open(os.path.join(HERE, setup + ".eqy"), encoding="utf-8") as handle:
        text = handle.read()
    names = set(re.findall(r"\b(wp_\w+\.(?:v|vh))\b", text))
    return sorted(name for name in names if not name.endswith("_mutant.v"))


def stop(proc):
    try:
        os.killpg(proc.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def run_eqy(row, setup, work, timeout):
    """Run one setup on one fault. Returns (status, partition counts, seconds),
    where the status is eqy's verdict, TIMEOUT or ERROR."""
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    start = time.time()
    try:
        for name in setup_sources(setup) + ["wp_defs.vh"]:
            shutil.copy2(os.path.join(ROOT, "rtl", name), work)
        with open(os.path.join(work, f"{row['module']}_mutant.v"), "w",
                  encoding="utf-8") as handle:
            handle.write(mutant_source(row))
    except (OSError, SystemExit) as error:
        with open(os.path.join(work, "eqy.log"), "w", encoding="utf-8") as log:
            log.write(f"eqy: setup failed: {error}\n")
        return "ERROR", {}, time.time() - start
    shutil.copy2(os.path.join(HERE, setup + ".eqy"), work)

    # Run in its own process group, so that a time-out ends every solver
    status = None
    with open(os.path.join(work, "eqy.log"), "w", encoding="utf-8") as log:
        try:
            proc = subprocess.Popen(["eqy", "-f", setup + ".eqy"], cwd=work, stdout=log,
                                    stderr=subprocess.STDOUT, start_new_session=True)
        except OSError as error:
            log.write(f"eqy: cannot start eqy: {error}\n")
            return "ERROR", {}, time.time() - start
        try:
            proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            stop(proc)
            proc.wait()
            status = "TIMEOUT"
    seconds = time.time() - start
    with open(os.path.join(work, "eqy.log"), encoding="utf-8", errors="replace") as log:
        text = log.read()
    if status is None:
        match = DONE_RE.findall(text)
        status = match[-1] if match else "ERROR"

    # Count the partition verdicts of the last strategy of each partition
    counts = {}
    targets = os.path.join(work, setup, "summary_targets.list")
    if os.path.exists(targets):
        with open(targets, encoding="utf-8") as handle:
            finals = handle.read().split()
        for target in finals:
            path = os.path.join(work, setup, target)
            verdict = "ERROR"
            if os.path.exists(path):
                with open(path, encoding="utf-8", errors="replace") as handle:
                    verdict = (handle.read().split() or ["ERROR"])[0]
            counts[verdict] = counts.get(verdict, 0) + 1
    return status, counts, seconds


def check(row_id, rows, work, timeout, report=print):
    """Run a row's proof and its controls. Returns (ok, detail, steps), where steps
    lists (name, ok, text) for each run."""
    if row_id not in PROOFS:
        return False, "no proof is set up for this row", []
    setup, controls = PROOFS[row_id]
    steps = []
    for name, expect in [(row_id, "PASS")] + [(control, "FAIL") for control in controls]:
        report(f"eqy: {setup} on {name}, expecting {expect}")
        status, counts, seconds = run_eqy(fault(name, rows), setup,
                                          os.path.join(work, f"{setup}_{name}"), timeout)
        refuted = counts.get("FAIL", 0)
        total = sum(counts.values())
        if expect == "PASS":
            ok = status == "PASS"
            text = f"proof {status} in {seconds:.0f} s over {total} partitions"
        else:
            # A control counts as rejected only on a counterexample, never on an
            # undecided partition
            ok = status == "FAIL" and refuted > 0
            text = (f"control {name} {status} in {seconds:.0f} s, counterexample in {refuted} "
                    f"of {total} partitions")
        report(f"eqy: {setup} on {name}: {text}")
        steps.append((name, ok, text))
    ok = all(step[1] for step in steps)
    detail = f"eqy {setup}: " + "; ".join(step[2] for step in steps)
    return ok, detail, steps


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", nargs="?", default=os.path.join(ROOT, "build"))
    parser.add_argument("--ids", default="", help="only these rows")
    parser.add_argument("--jobs", type=int, default=1, help="proofs run at one time")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per eqy run")
    args = parser.parse_args()

    # Check that eqy is there before any proof
    if shutil.which("eqy") is None:
        print("eqy: eqy is not installed, so no proof can run")
        print(f"0 passed, {len(PROOFS)} failed")
        return 1
    rows = {row["id"]: row for row in read_rows(os.path.join(ROOT, "dv", "mutants",
                                                             "mutants.tsv"))}
    names = sorted(PROOFS)
    if args.ids:
        names = [name for name in names if name in args.ids.split(",")]
    work = os.path.join(args.build, "eqy")

    # Run the proofs and report each with its controls
    passed, failed = 0, 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {name: pool.submit(check, name, rows, work, args.timeout, say)
                   for name in names}
        for name in names:
            ok, detail, _ = futures[name].result()
            say(f"TEST {name} {'PASS' if ok else 'FAIL'} {detail}")
            if ok:
                passed += 1
            else:
                failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
