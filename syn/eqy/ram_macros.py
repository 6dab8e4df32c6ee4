#!/usr/bin/env python3
# RAM wrapper checks against a reference memory
"""Check every shape of wp_ram_sp and wp_ram_1r1w used in wp_top against a reference memory.

The shapes are read from slang's elaboration of the shipped build. Each shape
is checked twice with SymbiYosys: once mapped to the ASAP7 macros through their
simulation models in syn/models, and once as the behavioural array. Both must
return, for one free address followed through the trace, the word last written
there until the next read, from any RAM contents. A one-read one-write shape
gets every control copy driven alike and must return the old word when the
write port hits the read address in the same cycle. The check is bounded at six
cycles, which covers a write, a second write that could alias it, the read and
the cycles after it.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
DEPTH = 6
VARIANTS = (("macro", "-D WP_ASAP7_MACROS "), ("model", ""))

# One-read one-write words wider than this are compared at the macro column
# edges only, and the bits that no check reads are removed before the proof
FULL_WIDTH = 128
PRUNE = "flatten\nmemory_map\nsplitcells\nopt_clean\nsplitcells\nopt_clean\n"

# Wrapper, its parameters, short name and reference harness
WRAPPERS = (
    ("wp_ram_sp", ("DEPTH", "WIDTH"), "ram_sp", "ram_sp_macros"),
    ("wp_ram_1r1w", ("DEPTH", "WIDTH", "ADDR_W", "COPIES"), "ram_1r1w", "ram_1r1w_macros"),
)

SBY = """[options]
mode bmc
depth {depth}

[engines]
smtbmc bitwuzla

[script]
read_slang {defines}{wrapper}.v asap7_macros.v {harness}.sv --top {harness} {overrides}
prep -top {harness}
{prune}
[files]
{wrapper}.v
asap7_macros.v
{harness}.sv
"""


def shapes_in_design():
    """Return, per wrapper, the parameter tuples of its instances in wp_top.

    A parameter's own value sits at the indentation of its name, below the
    values of its initializer's literals.
    """
    command = ["slang", "-q", "-Irtl", "--top", "wp_top", "-f", "rtl/wp_top.f", "--ast-json", "-"]
    params = {wrapper: names for wrapper, names, _, _ in WRAPPERS}
    found = {wrapper: set() for wrapper in params}
    wrapper, values, current, body = None, {}, None, False
    with subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.DEVNULL,
                          text=True) as proc:
        for line in proc.stdout:
            text = line.strip()
            indent = len(line) - len(line.lstrip())
            if wrapper is None:
                name = re.fullmatch(r'"name": "(\w+)",', text)
                if name and name.group(1) in params:
                    wrapper, values, current, body = name.group(1), {}, None, False
            elif not body:
                body = text == '"kind": "InstanceBody",'
                if not body:
                    wrapper = None
            elif current is None:
                name = re.fullmatch(r'"name": "(\w+)",', text)
                if name and name.group(1) in params[wrapper]:
                    current = (name.group(1), indent)
            else:
                value = re.fullmatch(r'"value": "(\d+)",?', text)
                if value and indent == current[1]:
                    values[current[0]] = int(value.group(1))
                    current = None
                    if len(values) == len(params[wrapper]):
                        found[wrapper].add(tuple(values[p] for p in params[wrapper]))
                        wrapper = None
    if proc.returncode != 0:
        raise SystemExit(f"ram_macros: slang exited {proc.returncode} on rtl/wp_top.f")
    return {wrapper: sorted(shapes) for wrapper, shapes in found.items()}


def check(work, wrapper, shape, variant, defines):
    """Run one bounded check and return (name, verdict, seconds)."""
    _, names, short, harness = next(row for row in WRAPPERS if row[0] == wrapper)
    name = f"{short}_" + "x".join(str(value) for value in shape[:2])
    if len(shape) > 3:
        name += f"_c{shape[3]}"
    name += f"_{variant}"
    folder = os.path.join(work, name)
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    shutil.copy2(os.path.join(ROOT, "rtl", f"{wrapper}.v"), folder)
    shutil.copy2(os.path.join(ROOT, "syn", "models", "asap7_macros.v"), folder)
    shutil.copy2(os.path.join(HERE, f"{harness}.sv"), folder)
    overrides = " ".join(f"-G {param}={value}" for param, value in zip(names, shape))
    with open(os.path.join(folder, "check.sby"), "w", encoding="utf-8") as handle:
        handle.write(SBY.format(depth=DEPTH, defines=defines, wrapper=wrapper, harness=harness,
                                overrides=overrides,
                                prune=PRUNE if harness == "ram_1r1w_macros" and
                                shape[1] > FULL_WIDTH else ""))
    start = time.time()
    with open(os.path.join(folder, "sby.log"), "w", encoding="utf-8") as log:
        subprocess.run(["sby", "-f", "check.sby"], cwd=folder, stdout=log,
                       stderr=subprocess.STDOUT)
    with open(os.path.join(folder, "sby.log"), encoding="utf-8") as log:
        text = log.read()
    match = re.search(r"DONE \((\w+), rc=\d+\)", text)
    return name, match.group(1) if match else "ERROR", time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", nargs="?", default=os.path.join(ROOT, "build", "ram_macros"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", choices=[row[0] for row in WRAPPERS],
                        help="check the shapes of one wrapper only")
    args = parser.parse_args()
    for tool in ("slang", "sby"):
        if shutil.which(tool) is None:
            print(f"ram_macros: {tool} is not installed, so the checks cannot run")
            print("ram_macros: 0 passed, 1 failed")
            return 1

    # Find the shapes, then check each one mapped and unmapped
    shapes = shapes_in_design()
    if args.only:
        shapes = {args.only: shapes[args.only]}
    for wrapper, found in shapes.items():
        print(f"ram_macros: {len(found)} shapes of {wrapper} in wp_top: "
              + ", ".join("x".join(str(value) for value in shape[:2])
                          + (f" ({shape[3]} copies)" if len(shape) > 3 else "")
                          for shape in found), flush=True)
        if not found:
            print(f"ram_macros: no instance of {wrapper} found, so it was not checked")
            print("ram_macros: 0 passed, 1 failed")
            return 1
    jobs = [(wrapper, shape, variant, defines) for wrapper, found in shapes.items()
            for shape in found for variant, defines in VARIANTS]
    passed, failed, broken = 0, 0, 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(check, args.work, *job) for job in jobs]
        for future in concurrent.futures.as_completed(futures):
            name, verdict, seconds = future.result()
            # Report a check that did not finish apart from a counterexample,
            # so that the mutant runner never counts it as a kill
            if verdict not in ("PASS", "FAIL"):
                print(f"ram_macros: {name} did not finish (SymbiYosys {verdict}), see "
                      f"{os.path.join(args.work, name, 'sby.log')}", flush=True)
                broken += 1
                continue
            print(f"TEST {name} {verdict} SymbiYosys {verdict} at depth {DEPTH} "
                  f"in {seconds:.0f} s", flush=True)
            if verdict == "PASS":
                passed += 1
            else:
                failed += 1
    if broken:
        print(f"ram_macros: {broken} checks did not finish, so there is no result")
        return 2
    print(f"ram_macros: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
