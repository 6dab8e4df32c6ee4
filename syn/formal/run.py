#!/usr/bin/env python3
# Formal proof runner
"""Run SymbiYosys tasks one after the other and close with a pass/fail count.

Each task runs in its own folder under the work folder, with a time limit. A
task passes only when SymbiYosys reports PASS, and a bounded ABC run only when
it reached its full depth. A counterexample, an undecided proof, an error, a
short run and a time-out all count as failures.
"""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))


def run_task(work, job, limit):
    """Run one file:task job and return (verdict, seconds, log path)."""
    sby_file, task = job.split(":")
    folder = os.path.join(work, f"{sby_file}_{task}")
    log_path = folder + ".log"
    if os.path.exists(folder):
        shutil.rmtree(folder)
    start = time.time()
    with open(log_path, "w", encoding="utf-8") as log:
        try:
            subprocess.run(["sby", "-f", os.path.join("syn", "formal", f"{sby_file}.sby"), task,
                            "-d", folder], cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                           timeout=limit, check=False, start_new_session=True)
        except subprocess.TimeoutExpired:
            return "TIMEOUT", time.time() - start, log_path
    with open(log_path, encoding="utf-8") as log:
        text = log.read()
    match = re.search(r"DONE \((\w+), rc=\d+\)", text)
    verdict = match.group(1) if match else "ERROR"

    # SymbiYosys takes any bmc3 end as a pass, so check that it reached its depth
    frames_max = re.search(r"FramesMax = (\d+)", text)
    frames_done = re.search(r"No output asserted in (\d+) frames", text)
    if verdict == "PASS" and frames_max:
        if not frames_done or int(frames_done.group(1)) < int(frames_max.group(1)):
            verdict = "SHORT"
    return verdict, time.time() - start, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work")
    parser.add_argument("jobs", nargs="+", help="file:task, for example sched:queue")
    parser.add_argument("--limit", type=int, default=3600, help="seconds per task")
    args = parser.parse_args()
    if shutil.which("sby") is None:
        print("formal: sby is not installed, so no proof can run")
        print(f"formal: 0 passed, {len(args.jobs)} failed")
        return 1
    os.makedirs(args.work, exist_ok=True)

    # Run every task, even after a failure, so that the count covers them all
    passed, failed = 0, []
    for job in args.jobs:
        print(f"formal: {job} started", flush=True)
        verdict, seconds, log_path = run_task(args.work, job, args.limit)
        print(f"TEST {job} {'PASS' if verdict == 'PASS' else 'FAIL'} SymbiYosys {verdict} "
              f"in {seconds:.0f} s", flush=True)
        if verdict == "PASS":
            passed += 1
        else:
            failed.append(job)
            print(f"formal: see {log_path}", flush=True)
    print(f"formal: {passed} passed, {len(failed)} failed"
          + (" (" + ", ".join(failed) + ")" if failed else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
