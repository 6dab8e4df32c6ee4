#!/usr/bin/env python3
# Mutant line draw
"""Draw one-line RTL faults with shuf and append them to the mutant table.

The table rows are deliberate test bugs. Each is applied by run.py to a copy
of the tree and never to the design itself.
"""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "mutants.tsv")
COLUMNS = ["id", "unit", "kind", "file", "module", "operator", "bench", "plusargs", "old", "new"]

# Units by file name prefix
UNITS = [
    ("wp_ldpc_", "ldpc"),
    ("wp_ram_", "ram"),
    ("wp_sova", "sova"),
    ("wp_acs", "sova"),
    ("wp_ddnp", "sova"),
    ("wp_branch_table", "sova"),
    ("wp_det", "sova"),
    ("wp_interp", "timing"),
    ("wp_timing_loop", "timing"),
    ("wp_agc", "timing"),
    ("wp_cond", "cond"),
    ("wp_eq", "eq"),
    ("wp_frame", "frame"),
    ("wp_sched", "sched"),
    ("wp_sbuf", "sbuf"),
    ("wp_release", "release"),
    ("wp_ctrl", "ctrl"),
    ("wp_metrics", "ctrl"),
    ("wp_top", "top"),
]

# A file is run against the first unit bench that compiles it, else the top-level bench
UNIT_BENCHES = ["tb_ldpc", "tb_sova", "tb_timing"]

# Names that mark a control line when they are assigned
CONTROL_NAME = re.compile(
    r"(state|valid|ready|busy|done|start|last|first|count|enable|_en\b|flush|stall|full|empty|"
    r"ptr|pointer|addr|index|_idx|sel|grant|req|ack|hold|cancel|active|pending|phase|step|slot|"
    r"word|beat|gate|mode|bank|layer|iter|budget|cut|retry|commit|error|irq|kill|stop|lock|wait|"
    r"window|job|head|tail|seq|event|flag|st_)",
    re.IGNORECASE)

OPERATORS = ["invert_condition", "swap_equality", "constant_off_by_one", "swap_and_or",
             "drop_term", "stuck_reset"]

IDENT = r"[A-Za-z_][A-Za-z0-9_]*"
OPERAND = rf"(?:{IDENT}(?:\[[^\[\]]*\])*|\d+'[bdhBDH][0-9a-fA-F_]+|\d+)"
SIZED = re.compile(r"(\d+)'([bdhBDH])([0-9a-fA-F_]+)")
BARE = re.compile(r"(?<![\w'.$\[:])(\d+)(?![\w'\]:])")


def bench_of(name):
    for bench in UNIT_BENCHES:
        with open(os.path.join(ROOT, "dv", bench, "files.f"), encoding="utf-8") as handle:
            if f"rtl/{name}" in handle.read().split():
                return bench
    return "tb_top"


def unit_of(name):
    for prefix, unit in UNITS:
        if name.startswith(prefix):
            return unit, bench_of(name)
    return None, None


def condition_span(line):
    """Return the span of the condition inside 'if (...)', or None."""
    match = re.search(r"\bif\s*\(", line)
    if not match:
        return None
    depth = 0
    for pos in range(match.end() - 1, len(line)):
        if line[pos] == "(":
            depth += 1
        elif line[pos] == ")":
            depth -= 1
            if depth == 0:
                return match.end(), pos
    return None


def invert_condition(line):
    span = condition_span(line)
    if not span:
        return None
    start, end = span
    return line[:start] + "!(" + line[start:end] + ")" + line[end:]


def swap_equality(line):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", line)
    if not match:
        return None
    other = "!=" if match.group(1) == "==" else "=="
    return line[:match.start()] + other + line[match.end():]


def constant_off_by_one(line):
    body = line.split("//", 1)[0]
    label = re.match(r"\d+'[bdh][0-9a-fA-F_]+\s*:", body)
    for match in SIZED.finditer(body):
        width, base, digits = int(match.group(1)), match.group(2).lower(), match.group(3)
        before = body[:match.start()].rstrip()
        after = body[match.end():].lstrip()
        # Skip single bits, fills, zero padding and case labels
        if (width == 1 or (before.endswith("{") and after[:1] in ("}", ","))
                or (label and match.start() == 0)):
            continue
        radix = {"b": 2, "d": 10, "h": 16}[base]
        value = int(digits.replace("_", ""), radix)
        value = (value + 1) % (1 << width) if width < 64 else value + 1
        size = len(digits.replace("_", ""))
        text = {"b": format(value, f"0{size}b"), "d": str(value), "h": format(value, f"0{size}x")}[base]
        return line[:match.start()] + f"{width}'{base}{text}" + line[match.end():]
    match = BARE.search(body)
    if match:
        return line[:match.start()] + str(int(match.group(1)) + 1) + line[match.end():]
    return None


def swap_and_or(line):
    match = re.search(r"(&&|\|\|)", line)
    if match:
        other = "||" if match.group(1) == "&&" else "&&"
        return line[:match.start()] + other + line[match.end():]
    match = re.search(r"([\w\)\]]\s+)([&|])(\s+[\w\(\{~!])", line)
    if match:
        other = "|" if match.group(2) == "&" else "&"
        return line[:match.start(2)] + other + line[match.end(2):]
    return None


def drop_term(line):
    pattern = rf"([\w\)\]])\s*(\+|-|&&|\|\||&|\||\^)\s*({OPERAND})(?=\s*[;\)\}},])"
    for match in re.finditer(pattern, line):
        # Skip nonblocking arrows and replication counts, where a drop only resizes
        if line[match.start(2) - 1:match.start(2) + 1] == "<=":
            continue
        if re.match(r"\)\s*\{", line[match.end(3):].lstrip()):
            continue
        return line[:match.start(1) + 1] + line[match.end(3):]
    return None


def stuck_reset(line, in_reset):
    if not in_reset:
        return None
    match = re.search(r"<=\s*(\{[^{}]*\{1'b([01])\}\}|\d+'[bdh]0+|\d+'[bdh]1|1'b[01]|'[01])\s*;", line)
    if not match:
        return None
    value = match.group(1)
    if "{1'b0}" in value:
        stuck = value.replace("{1'b0}", "{1'b1}")
    elif "{1'b1}" in value:
        stuck = value.replace("{1'b1}", "{1'b0}")
    elif value in ("'0", "'1"):
        stuck = "'1" if value == "'0" else "'0"
    elif value.endswith("'b0") or value.endswith("'b1"):
        stuck = value[:-1] + ("1" if value.endswith("0") else "0")
    else:
        width, base, digits = re.match(r"(\d+)'([bdh])(\d+)", value).groups()
        stuck = f"{width}'{base}{0 if int(digits) else 1}"
    return line[:match.start(1)] + stuck + line[match.end(1):]


def candidates():
    """Yield (unit, bench, kind, file, module, text, {operator: new}) per mutable line."""
    rtl = os.path.join(ROOT, "rtl")
    for name in sorted(os.listdir(rtl)):
        if not name.endswith(".v"):
            continue
        unit, bench = unit_of(name)
        if unit is None:
            continue
        with open(os.path.join(rtl, name), encoding="utf-8") as handle:
            lines = handle.read().split("\n")
        counts = {}
        for line in lines:
            counts[line.strip()] = counts.get(line.strip(), 0) + 1
        module = None
        in_reset = False
        for line in lines:
            text = line.strip()
            found = re.match(rf"module\s+({IDENT})", text)
            if found:
                module = found.group(1)
            if re.search(r"\bif\s*\(\s*!rst_n", text):
                in_reset = text.endswith("begin")
            elif re.search(r"\bend\b", text) and in_reset and "else" in text:
                in_reset = False
            elif text.startswith("end") and in_reset and not text.startswith("end else"):
                in_reset = False
            # Skip declarations, ports, comments, includes and repeated lines
            if (module is None or not text or text.startswith(("//", "`", ".", "/*", "*"))
                    or re.match(r"(input|output|inout|wire|reg|integer|genvar|localparam|parameter|"
                                r"module|function|endfunction|for\s*\(|case\s*\(|casez|end|begin|"
                                r"default|assert|initial)\b", text)
                    or counts[text] != 1 or "\t" in text):
                continue
            mutated = {
                "invert_condition": invert_condition(text),
                "swap_equality": swap_equality(text),
                "constant_off_by_one": constant_off_by_one(text),
                "swap_and_or": swap_and_or(text),
                "drop_term": drop_term(text),
                "stuck_reset": stuck_reset(text, in_reset),
            }
            mutated = {op: new for op, new in mutated.items() if new and new != text}
            if not mutated:
                continue
            target = re.match(rf"(?:assign\s+)?({IDENT})", text)
            control = (bool(re.match(r"(else\s+)?if\b", text)) or "stuck_reset" in mutated
                       or re.search(r"&&|\|\||==|!=|state_reg", text) is not None
                       or (target is not None and CONTROL_NAME.search(target.group(1)) is not None))
            yield unit, bench, "control" if control else "data", name, module, text, mutated


def seeded_bytes(seed):
    """Deterministic byte stream for shuf --random-source."""
    out = bytearray()
    counter = 0
    while len(out) < 1 << 20:
        out += hashlib.sha256(f"{seed}:{counter}".encode()).digest()
        counter += 1
    return bytes(out)


def shuffled(items, seed):
    with tempfile.TemporaryDirectory() as tmp:
        source = os.path.join(tmp, "random")
        with open(source, "wb") as handle:
            handle.write(seeded_bytes(seed))
        result = subprocess.run(["shuf", f"--random-source={source}"], check=True, text=True,
                                input="".join(f"{index}\n" for index in range(len(items))),
                                capture_output=True)
    return [items[int(index)] for index in result.stdout.split()]


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE, encoding="utf-8") as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                fields = line.rstrip("\n").split("\t")
                if fields[0] == "id":
                    continue
                rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="waipu-mutants-1")
    parser.add_argument("--per-unit", type=int, default=2,
                        help="at most this many lines of one kind from one unit")
    parser.add_argument("--control", type=int, default=None,
                        help="control lines among them (half by default)")
    parser.add_argument("--dry-run", action="store_true", help="print the draw, leave the table")
    args = parser.parse_args()

    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    pool = [item for item in candidates() if (item[3], item[5]) not in taken]
    print(f"draw: {len(pool)} candidate lines, {len(rows)} rows already in the table")

    # Draw half control and half data lines, spread over the units
    control = args.count // 2 if args.control is None else args.control
    wanted = {"control": control, "data": args.count - control}
    per_unit = {}
    chosen = []
    for item in shuffled(pool, args.seed):
        unit, kind = item[0], item[2]
        if wanted[kind] == 0 or per_unit.get((unit, kind), 0) >= args.per_unit:
            continue
        wanted[kind] -= 1
        per_unit[(unit, kind)] = per_unit.get((unit, kind), 0) + 1
        chosen.append(item)
    if any(wanted.values()):
        print(f"draw: not enough candidate lines ({wanted} still wanted)")
        return 1

    # Pick each line's operator with shuf from those that apply
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    new_rows = []
    for index, (unit, bench, kind, name, module, text, mutated) in enumerate(chosen):
        operator = shuffled(sorted(mutated), f"{args.seed}:{name}:{text}")[0]
        new_rows.append({
            "id": f"M{next_id + index:02d}", "unit": unit, "kind": kind, "file": f"rtl/{name}",
            "module": module, "operator": operator, "bench": bench, "plusargs": "-",
            "old": text, "new": mutated[operator],
        })

    if args.dry_run:
        for row in new_rows:
            print("\t".join(row[column] for column in COLUMNS))
        return 0

    exists = os.path.exists(TABLE)
    with open(TABLE, "a", encoding="utf-8") as handle:
        if not exists:
            handle.write("# Mutant table. Every row is a deliberate test bug: run.py applies it to a\n"
                         "# copy of the tree and runs the named bench, and no row is ever applied\n"
                         "# to the design itself. Rows were drawn by draw.py and are only appended.\n")
            handle.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
            print(f"draw: {row['id']} {row['unit']} {row['kind']} {row['file']} {row['operator']}")
    print(f"draw: {len(new_rows)} rows appended to {os.path.relpath(TABLE, ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
