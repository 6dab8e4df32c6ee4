#!/usr/bin/env python3
# Mutant equivalence proofs
"""Prove surviving mutant rows equivalent to the design with SymbiYosys.

Each proof copies the row's module under the name <module>_mutant with the row
applied, and runs its miter against the original. A control row that a bench
kills is run through the same miter and must fail, so that a miter that cannot
fail is caught.
"""

import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv", "mutants"))
from run import read_rows  # noqa: E402

# Row, miter, and a killed row of the same module that the miter must reject
PROOFS = [
    ("M14", "timing_loop_acq_len", "M34"),
]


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


def prove(row, miter, work):
    """Run one miter on one row; returns the SymbiYosys verdict."""
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    for shared in ("wp_defs.vh", "wp_quiet.v"):
        shutil.copy2(os.path.join(ROOT, "rtl", shared), work)
    shutil.copy2(os.path.join(ROOT, row["file"]), work)
    with open(os.path.join(work, f"{row['module']}_mutant.v"), "w", encoding="utf-8") as handle:
        handle.write(mutant_source(row))
    for suffix in (".sv", ".sby"):
        shutil.copy2(os.path.join(HERE, miter + suffix), work)
    with open(os.path.join(work, "sby.log"), "w", encoding="utf-8") as log:
        subprocess.run(["sby", "-f", miter + ".sby"], cwd=work, stdout=log,
                       stderr=subprocess.STDOUT)
    with open(os.path.join(work, "sby.log"), encoding="utf-8") as log:
        text = log.read()
    match = re.search(r"DONE \((\w+), rc=\d+\)", text)
    return match.group(1) if match else "ERROR"


def main():
    build = sys.argv[1] if len(sys.argv) > 1 else os.path.join(ROOT, "build")
    rows = {row["id"]: row for row in read_rows(os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))}
    passed, failed = 0, 0
    for name, miter, control in PROOFS:
        for row_id, expected in ((name, "PASS"), (control, "FAIL")):
            start = time.time()
            print(f"eqy: {miter} on {row_id}, expecting {expected}", flush=True)
            verdict = prove(rows[row_id], miter, os.path.join(build, "eqy", f"{miter}_{row_id}"))
            ok = verdict == expected
            label = "proved equivalent" if row_id == name else "control rejected"
            print(f"TEST {miter}_{row_id} {'PASS' if ok else 'FAIL'} SymbiYosys {verdict} in "
                  f"{time.time() - start:.0f} s" + (f", {label}" if ok else ""), flush=True)
            if ok:
                passed += 1
            else:
                failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
