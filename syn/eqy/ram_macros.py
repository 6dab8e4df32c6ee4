#!/usr/bin/env python3
# RAM wrapper checks against a reference memory
"""Check every shape of wp_ram_sp used in wp_top against a reference memory.

The shapes are read from slang's elaboration of the shipped build. Each shape
is checked twice with SymbiYosys: once mapped to the ASAP7 macros through their
simulation models in syn/models, and once as the behavioural array. Both must
return, for one free address followed through the trace, the word last written
there until the next read, from any RAM contents. The check is bounded at six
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
WRAPPER = "wp_ram_sp"
VARIANTS = (("macro", "-D WP_ASAP7_MACROS "), ("model", ""))

SBY = """[options]
mode bmc
depth {depth}

[engines]
smtbmc bitwuzla

[script]
read_slang {defines}wp_ram_sp.v asap7_macros.v ram_sp_macros.sv --top ram_sp_macros -G DEPTH={ram_depth} -G WIDTH={ram_width}
prep -top ram_sp_macros

[files]
wp_ram_sp.v
asap7_macros.v
ram_sp_macros.sv
"""


def shapes_in_design():
    """Return the (depth, width) pairs of every wp_ram_sp instance in wp_top."""
    command = ["slang", "-q", "-Irtl", "--top", "wp_top", "-f", "rtl/wp_top.f", "--ast-json", "-"]
    found = set()
    state, depth = None, None
    with subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.DEVNULL,
                          text=True) as proc:
        for line in proc.stdout:
            text = line.strip()
            if text == f'"name": "{WRAPPER}",':
                state = "body"
            elif state == "body":
                state = "params" if text == '"kind": "InstanceBody",' else None
            elif state in ("params", "depth", "width"):
                if text == '"name": "DEPTH",':
                    state = "depth"
                elif text == '"name": "WIDTH",':
                    state = "width"
                else:
                    value = re.match(r'"value": "(\d+)"', text)
                    if value and state == "depth":
                        depth, state = int(value.group(1)), "params"
                    elif value and state == "width":
                        found.add((depth, int(value.group(1))))
                        state = None
    if proc.returncode != 0:
        raise SystemExit(f"ram_macros: slang exited {proc.returncode} on rtl/wp_top.f")
    return sorted(found)


def check(work, ram_depth, ram_width, variant, defines):
    """Run one bounded check and return (name, verdict, seconds)."""
    name = f"ram_sp_{ram_depth}x{ram_width}_{variant}"
    folder = os.path.join(work, name)
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    shutil.copy2(os.path.join(ROOT, "rtl", "wp_ram_sp.v"), folder)
    shutil.copy2(os.path.join(ROOT, "syn", "models", "asap7_macros.v"), folder)
    shutil.copy2(os.path.join(HERE, "ram_sp_macros.sv"), folder)
    with open(os.path.join(folder, "check.sby"), "w", encoding="utf-8") as handle:
        handle.write(SBY.format(depth=DEPTH, defines=defines, ram_depth=ram_depth,
                                ram_width=ram_width))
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
    args = parser.parse_args()
    for tool in ("slang", "sby"):
        if shutil.which(tool) is None:
            print(f"ram_macros: {tool} is not installed, so the checks cannot run")
            print("ram_macros: 0 passed, 1 failed")
            return 1

    # Find the shapes, then check each one mapped and unmapped
    shapes = shapes_in_design()
    print(f"ram_macros: {len(shapes)} shapes of {WRAPPER} in wp_top: "
          + ", ".join(f"{d}x{w}" for d, w in shapes), flush=True)
    if not shapes:
        print("ram_macros: no instance found, so nothing was checked")
        print("ram_macros: 0 passed, 1 failed")
        return 1
    jobs = [(d, w, variant, defines) for d, w in shapes for variant, defines in VARIANTS]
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
