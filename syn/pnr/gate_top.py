#!/usr/bin/env python3
"""Top-level test with units replaced by their flow netlists."""
import argparse
import os
import re
import shutil
import subprocess
import sys
import time

from gate_sim import gate_models

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
FLOW_HOME = os.environ.get("FLOW_HOME", "")
CELL_DIR = os.path.join(FLOW_HOME, "platforms", "asap7", "verilog", "stdcell")
MACRO_MODELS = os.path.join(ROOT, "syn", "models", "asap7_macros.v")
BENCH_FILES = os.path.join(ROOT, "dv", "tb_top", "files.f")
NETLISTS = {"synth": ("pnr_synth", "1_2_yosys.v"), "final": ("pnr", "6_final.v"), "unit": ("synth", "")}
ENGINE = "wp_sova"
ARRAY = "wp_det"
ENGINE_PIN = re.compile(r"^g_engine\[(\d+)\]\.u_sova\.(\w+)$")
LIB_DIR = os.path.join(FLOW_HOME, "platforms", "asap7", "lib", "NLDM")
CELL_LIBS = ("SIMPLE_RVT_SS_nldm_211120", "AO_RVT_SS_nldm_211120", "OA_RVT_SS_nldm_211120",
             "INVBUF_RVT_SS_nldm_220122", "SEQ_RVT_SS_nldm_220123")
# Cell types that a flattened netlist may hold, besides the RAM macros
FLAT_GATES = {"$_AND_", "$_OR_", "$_NOT_", "$_XOR_", "$_DFF_P_"}

MODULE = re.compile(r"^\s*module\s+([A-Za-z_]\w*)", re.M)
BIND = re.compile(r"^[ \t]*bind\s+([A-Za-z_]\w*)\s+([A-Za-z_]\w*)", re.M)
PORT_LINE = re.compile(r"^\s*(?:input|output|inout)\b[^,;()]*?([A-Za-z_]\w*)\s*(?:,|\)|$)")


def log(message):
    print(f"gate-top: {message}", flush=True)


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def read_list(path, seen=None):
    """Expand a file list into its options and files, in order."""
    seen = seen if seen is not None else set()
    entries = []
    with open(path) as listing:
        for line in listing:
            line = line.split("#")[0].strip()
            if not line:
                continue
            if line.startswith("-f "):
                nested = line[3:].strip()
                if nested not in seen:
                    seen.add(nested)
                    entries += read_list(os.path.join(ROOT, nested), seen)
            else:
                entries.append(line)
    return entries


def run(command, log_path, cwd=None):
    with open(log_path, "w") as output:
        return subprocess.run(command, cwd=cwd, stdout=output, stderr=subprocess.STDOUT).returncode


def stream(command, log_path, cwd=None, env=None):
    """Run a command, echoing its output as it comes and keeping it in a log."""
    with open(log_path, "w") as output:
        process = subprocess.Popen(command, cwd=cwd, env=env, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True, errors="replace")
        for line in process.stdout:
            output.write(line)
            print(line, end="", flush=True)
        return process.wait()


def unit_settings(unit):
    """Return the flow settings that change what the netlist implements."""
    path = os.path.join(ROOT, "syn", "pnr", unit, "config.mk")
    if not os.path.isfile(path):
        return None
    settings = {}
    with open(path) as handle:
        for line in handle:
            match = re.match(r"^\s*(?:export\s+)?(\w+)\s*[:?]?=\s*(.*)$", line)
            if match:
                settings[match.group(1)] = match.group(2).strip()
    return settings


def port_list(script, log_path):
    """Return {name: (direction, width)} from a Yosys portlist."""
    listing = log_path + ".txt"
    if os.path.exists(listing):
        os.remove(listing)
    if run(["yosys", "-q", "-p", f"{script}; tee -q -o {listing} portlist"], log_path) != 0:
        return None
    ports = {}
    with open(listing) as handle:
        for line in handle:
            match = re.match(r"^(input|output|inout)\s+\[(\d+):(\d+)\]\s+(\S+)", line)
            if match:
                direction, msb, lsb, name = match.groups()
                ports[name] = (direction, abs(int(msb) - int(lsb)) + 1)
    return ports


def instances(text, modules):
    """Return the module names instantiated in a source text."""
    found = set()
    for match in re.finditer(r"^\s*([A-Za-z_]\w*)\s*(?:#\s*\(|[A-Za-z_]\w*\s*(?:\[[^\]]*\]\s*)?\()",
                             text, re.M):
        if match.group(1) in modules:
            found.add(match.group(1))
    return found


def bind_statements(text):
    """Yield (start, end, target, checker, body) for every bind in a text."""
    for match in BIND.finditer(text):
        depth = 0
        index = match.end()
        while index < len(text):
            char = text[index]
            if char == "(":
                depth += 1
            elif char == ")":
                depth -= 1
            elif char == ";" and depth == 0:
                break
            index += 1
        yield match.start(), index + 1, match.group(1), match.group(2), text[match.end():index]


def checker_ports(checker, sources):
    """Return the port names of a bench module, for a bind with .* connections."""
    for path in sources:
        with open(path) as handle:
            text = strip_comments(handle.read())
        match = re.search(r"^\s*module\s+" + checker + r"\b(.*?)\)\s*;", text, re.M | re.S)
        if not match:
            continue
        header = match.group(1)
        # Skip the parameter list
        if header.lstrip().startswith("#"):
            depth, index = 0, header.index("(")
            for index in range(header.index("("), len(header)):
                depth += {"(": 1, ")": -1}.get(header[index], 0)
                if depth == 0:
                    break
            header = header[index + 1:]
        names = []
        for line in header.splitlines():
            port = PORT_LINE.match(line)
            if port:
                names.append(port.group(1))
        return names
    return None


def bind_signals(body, checker, sources):
    """Return the signals of the target scope that a bind reads, or None if any is not a name."""
    body = strip_comments(body)
    if re.search(r"\(\s*\.\*\s*\)", body):
        return checker_ports(checker, sources)
    names = []
    for match in re.finditer(r"\.\s*\w+\s*\(([^()]*(?:\([^()]*\)[^()]*)*)\)", body):
        expression = match.group(1).strip()
        if not expression:
            continue
        if not re.fullmatch(r"[A-Za-z_]\w*", expression):
            return None
        names.append(expression)
    return names


def dpi_stores(texts, entries):
    """Return {module: C files} of the DPI functions that each bench module imports."""
    defined_in = {}
    for entry in entries:
        if entry.startswith(("+", "-")) or not entry.endswith((".c", ".cc", ".cpp")):
            continue
        with open(os.path.join(ROOT, entry), errors="replace") as handle:
            code = strip_comments(handle.read())
        for match in re.finditer(r"\b([A-Za-z_]\w*)\s*\([^;{}]*\)\s*\{", code):
            defined_in.setdefault(match.group(1), entry)
    stores = {}
    for text in texts.values():
        for part in re.split(r"^\s*endmodule\b", text, flags=re.M):
            names = MODULE.findall(part)
            if not names:
                continue
            for function in re.findall(r'import\s+"DPI-C"[^;]*?\bfunction\b[^;(]*?(\w+)\s*\(', part):
                if function in defined_in:
                    stores.setdefault(names[0], set()).add(defined_in[function])
    return stores


def declaration(direction, name, width):
    return f"{direction} wire {f'[{width - 1}:0] ' if width > 1 else ''}{name}"


def array_wrapper(netlist, rtl_ports, engine_pins, folder):
    """Write the array netlist under another name and a wp_det around it and its engines."""
    copy = os.path.join(folder, "wp_det_array.v")
    with open(netlist) as source, open(copy, "w") as target:
        target.write(re.sub(r"^(\s*module\s+)wp_det\b", r"\1wp_det_array", source.read(), count=1, flags=re.M))
    lines = ["// Detector array netlist with its engines", "module wp_det ("]
    lines.append(",\n".join(f"    {declaration(direction, name, width)}"
                            for name, (direction, width) in sorted(rtl_ports.items())))
    lines.append(");")
    engines = sorted({engine for engine, _ in engine_pins})
    for (engine, pin), (_, width) in sorted(engine_pins.items()):
        lines.append(f"  {declaration('', f'engine{engine}_{pin}', width).strip()};")
    connections = [f"    .{name}({name})" for name in sorted(rtl_ports)]
    connections += [f"    .\\g_engine[{engine}].u_sova.{pin} (engine{engine}_{pin})"
                    for engine, pin in sorted(engine_pins)]
    lines.append("  wp_det_array u_array (\n" + ",\n".join(connections) + "\n  );")
    for engine in engines:
        pins = [f"    .{pin}(engine{engine}_{pin})" for number, pin in sorted(engine_pins) if number == engine]
        lines.append(f"  wp_sova u_engine{engine} (\n" + ",\n".join(pins) + "\n  );")
    lines.append("endmodule")
    wrapper = os.path.join(folder, "wp_det_wrapper.v")
    with open(wrapper, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return [copy, wrapper]


def liberty_files(folder):
    """Unpack the RVT slow-corner cell libraries, whose functions define the cells."""
    os.makedirs(folder, exist_ok=True)
    paths = []
    for name in CELL_LIBS:
        source = os.path.join(LIB_DIR, f"asap7sc7p5t_{name}.lib")
        target = os.path.join(folder, f"{name}.lib")
        if os.path.isfile(source + ".gz"):
            with open(target, "wb") as handle:
                if subprocess.run(["gunzip", "-c", source + ".gz"], stdout=handle).returncode != 0:
                    return None
        elif os.path.isfile(source):
            shutil.copyfile(source, target)
        else:
            return None
        paths.append(target)
    return paths


def flatten_netlist(netlist, unit, libraries, folder):
    """Write a netlist as one module of plain gates and flops from the Liberty cell functions.

    Every cell becomes the gates of its Liberty function and every flop a
    positive-edge register, and the RAM macros stay instances of their
    simulation models. Returns the flat file, or None with the reason logged.
    """
    flat = os.path.join(folder, f"{unit}_flat.v")
    stat = os.path.join(folder, f"{unit}_flat_cells.txt")
    script = os.path.join(folder, f"{unit}_flat.ys")
    commands = "\n".join([
        f"read_liberty -ignore_miss_func {' '.join(libraries)}",
        f"read_verilog -lib {MACRO_MODELS}",
        f"read_verilog {netlist}",
        f"hierarchy -check -top {unit}",
        "flatten",
        "opt_clean -purge",
        "check -assert",
        f"tee -q -o {stat} stat",
        # Give internal nets short names, because flattening joins the instance names
        "rename -hide w:* x:* %d",
        f"write_verilog -noattr {flat}",
    ]) + "\n"
    log_path = os.path.join(folder, f"{unit}_flat.log")
    started = time.time()

    # Reuse a flat module written by the same script from the same netlist,
    # because a large unit takes minutes and gigabytes to flatten
    done = os.path.join(folder, f"{unit}_flat.done")
    previous = open(script).read() if os.path.isfile(script) else None
    if (previous == commands and all(os.path.isfile(path) for path in (flat, stat, done))
            and os.path.getmtime(done) > os.path.getmtime(netlist)
            and open(done).read() == f"{os.path.getsize(flat)}\n"):
        log(f"{unit} reusing {flat}, written from the same netlist by the same script")
    else:
        for path in (flat, stat, done):
            if os.path.exists(path):
                os.remove(path)
        with open(script, "w") as handle:
            handle.write(commands)
        if run(["yosys", "-q", "-l", log_path, "-s", script], log_path + ".out") != 0 or not os.path.isfile(flat):
            log(f"{unit} FAIL, the netlist could not be flattened (see {log_path})")
            return None
        with open(done, "w") as handle:
            handle.write(f"{os.path.getsize(flat)}\n")
    types = {}
    with open(stat) as handle:
        for line in handle:
            # Cell types are indented below the cell count
            match = re.match(r"^\s+(\d+) {2,}(\S+)\s*$", line)
            if match:
                types[match.group(2)] = int(match.group(1))
    with open(MACRO_MODELS) as handle:
        macros = set(MODULE.findall(strip_comments(handle.read())))
    other = sorted(name for name in types if name not in FLAT_GATES and name not in macros)
    if not types or other:
        log(f"{unit} FAIL, the flattened netlist holds cells other than gates, flops and macros: "
            f"{' '.join(other[:8]) or 'none read'}")
        return None
    with open(flat) as handle:
        text = handle.read()
    clocks = set(re.findall(r"always\s*@\(\s*(\w+)\s+([^)\s]+)\s*\)", text))
    if clocks - {("posedge", "clk")} or len(re.findall(r"\balways\b", text)) != types.get("$_DFF_P_", 0):
        log(f"{unit} FAIL, a flop of the flattened netlist is not clocked by the rising edge of clk")
        return None
    summary = ", ".join(f"{count} {name}" for name, count in sorted(types.items()))
    log(f"{unit} flattened in {time.time() - started:.0f} s to {summary}")
    return flat


def liberty_cells(libraries):
    """Return {cell: (outputs, flop, inputs)} from the Liberty files.

    outputs maps each output pin to its Liberty function, flop is (state,
    inverted state, fields) for a cell with an ff group, and inputs lists the
    input pins.
    """
    cells = {}
    for path in libraries:
        with open(path) as handle:
            text = handle.read()
        starts = [match for match in re.finditer(r"^\s*cell\s*\(\s*\"?(\w+)\"?\s*\)\s*\{", text, re.M)]
        for index, match in enumerate(starts):
            body = text[match.end():starts[index + 1].start() if index + 1 < len(starts) else len(text)]
            outputs, inputs = {}, []
            for pin in re.finditer(r"^\s*pin\s*\(\s*\"?(\w+)\"?\s*\)\s*\{", body, re.M):
                depth, position = 1, pin.end()
                while depth and position < len(body):
                    depth += {"{": 1, "}": -1}.get(body[position], 0)
                    position += 1
                group = body[pin.end():position]
                function = re.search(r"(?<![\w])function\s*:\s*\"([^\"]*)\"", group)
                if re.search(r"direction\s*:\s*\"?output", group) and function:
                    outputs[pin.group(1)] = function.group(1)
                elif re.search(r"direction\s*:\s*\"?input", group):
                    inputs.append(pin.group(1))
            flop = None
            group = re.search(r"^\s*ff\s*\(\s*(\w+)\s*,\s*(\w+)\s*\)\s*\{([^}]*)\}", body, re.M)
            if group:
                fields = dict(re.findall(r"(\w+)\s*:\s*\"([^\"]*)\"", group.group(3)))
                flop = (group.group(1), group.group(2), fields)
            if re.search(r"^\s*(latch|statetable|clock_gating_integrated_cell)\b", body, re.M):
                flop = ("unsupported", None, {})
            cells[match.group(1)] = (outputs, flop, inputs)
    return cells


def verilog_function(function):
    """Translate a Liberty function into a Verilog expression of its pin names."""
    if not re.fullmatch(r"[\w\s!*+^()&|]*", function):
        return None
    expression = re.sub(r"\)\s*\(", ") & (", function)
    expression = expression.replace("!", "~").replace("*", "&").replace("+", "|")
    # Two names side by side are an AND in Liberty
    expression = re.sub(r"(\w)\s+(?=[\w(~])", r"\1 & ", expression)
    return re.sub(r"\b([01])\b", r"1'b\1", expression)


def stream_ports(netlist):
    """Return {name: (direction, width)} from the port declarations of a written netlist."""
    ports = {}
    with open(netlist) as handle:
        for line in handle:
            match = re.match(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", line)
            if match:
                direction, msb, lsb, name = match.groups()
                ports[name] = (direction, abs(int(msb) - int(lsb)) + 1 if msb else 1)
            elif re.match(r"^\s*\w+\s+\S.*\($", line) and not re.match(r"^\s*(module|wire|assign)\b", line):
                break
    return ports


def stream_flatten(netlist, unit, libraries, folder):
    """Rewrite a netlist line by line and prove the rewrite of its cell types."""
    started = time.time()
    cells = liberty_cells(libraries)
    flat, counts = stream_flatten_cells(netlist, unit, cells, folder)
    if not flat:
        return None
    if not check_cell_rewrite(sorted(kind for kind in counts if kind in cells), cells, libraries, folder):
        return None
    log(f"{unit} flattened line by line in {time.time() - started:.0f} s")
    return flat


def stream_flatten_cells(netlist, unit, cells, folder):
    """Write a netlist as one module of cell functions and flops, reading it line by line.

    Every cell becomes one assign of its Liberty output function and every flop
    a rising-edge register loaded from its next_state, and the RAM macros stay
    instances of their simulation models. Unlike the Yosys flattening, it holds
    only the net names in memory, so it runs in well under 1 GB for a netlist
    that Yosys cannot read in 4 GB. Returns the flat file, or None with the
    reason logged, and the cell counts.
    """
    os.makedirs(folder, exist_ok=True)
    flat = os.path.join(folder, f"{unit}_flat.v")
    with open(MACRO_MODELS) as handle:
        models = strip_comments(handle.read())
    macro_outputs = {}
    for part in re.split(r"^\s*endmodule\b", models, flags=re.M):
        names = MODULE.findall(part)
        if names:
            macro_outputs[names[0]] = set(re.findall(r"\boutput\s+(?:wire\s+|reg\s+)?(?:\[[^\]]*\]\s*)?(\w+)", part))
    names = {}
    problems = []

    def short(match):
        return names.setdefault(match.group(1), f"_n{len(names)}_")

    def rename(text):
        return re.sub(r"\\(\S+)\s", short, text)

    widths = {}

    def bits(expression):
        """Return the single bits that an expression names, with vectors expanded."""
        found = []
        for item in expression.strip().strip("{}").split(","):
            item = item.strip()
            if not item or re.match(r"^\d+'[hbd]", item):
                continue
            select = re.match(r"^(\w+)\s*(?:\[(\d+)(?::(\d+))?\])?$", item)
            if not select:
                problems.append(f"unread expression {item[:80]}")
                continue
            name, high, low = select.groups()
            if high is None and name in widths:
                high, low = widths[name]
            if high is None:
                found.append(name)
            elif low is None:
                found.append(f"{name}[{high}]")
            else:
                step = 1 if int(high) >= int(low) else -1
                found += [f"{name}[{index}]" for index in range(int(low), int(high) + step, step)]
        return found

    ports = stream_ports(netlist)
    inputs = {name for name, (direction, _) in ports.items() if direction == "input"}
    driven, read = {}, set()
    counts, flops, macros = {}, 0, 0

    def drive(net, owner):
        if net in driven:
            problems.append(f"{net} driven by {driven[net]} and {owner}")
        driven[net] = owner

    with open(netlist) as source, open(flat + ".part", "w") as target:
        instance = None
        for line in source:
            stripped = line.strip()
            if instance is not None:
                pin = re.match(r"^\.(\w+)\((.*)\),?$", stripped)
                if pin:
                    instance[2][pin.group(1)] = rename(pin.group(2) + " ").strip()
                    continue
                if stripped != ");":
                    problems.append(f"unread line in {instance[1]}: {stripped[:80]}")
                    continue
                kind, name, pins = instance
                instance = None
                counts[kind] = counts.get(kind, 0) + 1
                if kind in macro_outputs:
                    macros += 1
                    for pin, net in pins.items():
                        for bit in bits(net):
                            if pin in macro_outputs[kind]:
                                drive(bit, name)
                            else:
                                read.add(bit)
                    connections = ",\n".join(f"    .{pin}({net})" for pin, net in pins.items())
                    target.write(f"  {kind} {rename(name + ' ')} (\n{connections}\n  );\n")
                    continue
                if kind not in cells:
                    problems.append(f"{name} is a {kind}, which no Liberty file defines")
                    continue
                outputs, flop, _ = cells[kind]
                inputs_of = {pin: net for pin, net in pins.items() if pin not in outputs}
                for net in inputs_of.values():
                    read.update(bits(net))
                if flop:
                    state, _, fields = flop
                    if state == "unsupported" or set(fields) - {"next_state", "clocked_on", "power_down_function"}:
                        problems.append(f"{name} is a {kind}, which is not a plain rising-edge flop")
                        continue
                    clock = fields.get("clocked_on")
                    if clock not in inputs_of or inputs_of[clock] != "clk":
                        problems.append(f"{name} is not clocked by the rising edge of clk")
                        continue
                    load = substitute(fields.get("next_state", ""), inputs_of)
                    if load is None:
                        problems.append(f"{name} has the next state {fields.get('next_state')}, which is not read")
                        continue
                    flops += 1
                    register = f"_f{flops}_"
                    target.write(f"  reg {register};\n  always @(posedge clk) {register} <= {load};\n")
                for pin, function in outputs.items():
                    if not pins.get(pin):
                        continue
                    if flop:
                        expression = register if function == flop[0] else (
                            f"~{register}" if function == f"!{flop[0]}" else None)
                    else:
                        expression = substitute(function, inputs_of)
                    if expression is None:
                        problems.append(f"{name} output {pin} has the function {function}, which is not read")
                        continue
                    drive(pins[pin], name)
                    target.write(f"  assign {pins[pin]} = {expression};\n")
                continue
            start = re.match(r"^\s*([A-Za-z_]\w*)\s+(\\\S+\s|[A-Za-z_]\w*)\s*\($", line)
            if start and start.group(1) not in ("module", "assign", "wire", "input", "output"):
                instance = (start.group(1), start.group(2).strip(), {})
                continue
            renamed = rename(line)
            vector = re.match(r"^\s*(?:input|output|inout|wire|reg)\s+\[(\d+):(\d+)\]\s+(\w+)\s*;", renamed)
            if vector:
                widths[vector.group(3)] = (vector.group(1), vector.group(2))
            assign = re.match(r"^\s*assign\s+(.*?)\s*=\s*(.*?)\s*;\s*$", renamed)
            if assign:
                left, right = bits(assign.group(1)), bits(assign.group(2))
                for net in left:
                    drive(net, "an assign")
                read.update(right)
            target.write(renamed)
    if instance is not None:
        problems.append("the netlist ends inside an instance")

    # Check every net that is read for a driver
    for net in sorted(read):
        if net not in driven and net.split("[")[0] not in inputs:
            problems.append(f"{net} is read but not driven")
            if len(problems) > 20:
                break
    if problems:
        for problem in problems[:10]:
            log(f"{unit}   {problem}")
        log(f"{unit} FAIL, the netlist could not be flattened line by line ({len(problems)} problems)")
        return None, counts
    os.replace(flat + ".part", flat)
    summary = ", ".join(f"{count} {name}" for name, count in sorted(counts.items()))
    log(f"{unit} rewritten to {flops} flops, {macros} macros and "
        f"{sum(counts.values()) - flops - macros} cell assigns ({summary})")
    return flat, counts


def check_cell_rewrite(kinds, cells, libraries, folder):
    """Prove that the line-by-line rewrite of each cell type equals the Yosys flattening.

    A netlist with one cell of every type, each pin on a port of its own, is
    flattened both ways, and Yosys proves the two equal from equal flop states.
    """
    sample = os.path.join(folder, "cell_sample")
    os.makedirs(sample, exist_ok=True)
    lines, used_inputs, used_outputs = [], 0, 0
    for index, kind in enumerate(kinds):
        outputs, flop, inputs = cells[kind]
        pins = []
        for pin in inputs:
            if flop and pin == flop[2].get("clocked_on"):
                pins.append(f"    .{pin}(clk)")
            else:
                pins.append(f"    .{pin}(din[{used_inputs}])")
                used_inputs += 1
        for pin in outputs:
            pins.append(f"    .{pin}(dout[{used_outputs}])")
            used_outputs += 1
        lines.append(f"  {kind} \\cell_{index}.u  (\n" + ",\n".join(pins) + "\n  );")
    netlist = os.path.join(sample, "cell_sample.v")
    with open(netlist, "w") as handle:
        handle.write("module cell_sample(clk, din, dout);\n  input clk;\n  wire clk;\n"
                     f"  input [{used_inputs - 1}:0] din;\n  wire [{used_inputs - 1}:0] din;\n"
                     f"  output [{used_outputs - 1}:0] dout;\n  wire [{used_outputs - 1}:0] dout;\n"
                     + "\n".join(lines) + "\nendmodule\n")
    os.makedirs(os.path.join(sample, "yosys"), exist_ok=True)
    reference = flatten_netlist(netlist, "cell_sample", libraries, os.path.join(sample, "yosys"))
    rewrite, _ = stream_flatten_cells(netlist, "cell_sample", cells, os.path.join(sample, "stream"))
    if not reference or not rewrite:
        log(f"FAIL, the sample of {len(kinds)} cell types could not be flattened both ways ({sample})")
        return False
    script = os.path.join(sample, "prove.ys")
    with open(script, "w") as handle:
        handle.write("\n".join([
            f"read_verilog {reference}",
            "rename cell_sample reference",
            f"read_verilog {rewrite}",
            "rename cell_sample rewrite",
            "proc",
            "miter -equiv -flatten -make_assert reference rewrite miter",
            "hierarchy -top miter",
            "sat -verify -prove-asserts -tempinduct -set-init-zero -seq 1 miter",
        ]) + "\n")
    log_path = os.path.join(sample, "prove.log")
    if run(["yosys", "-q", "-l", log_path, "-s", script], log_path + ".out") != 0:
        log(f"FAIL, the line-by-line rewrite of the {len(kinds)} cell types differs from the Yosys "
            f"flattening (see {log_path})")
        return False
    log(f"rewrite of the {len(kinds)} cell types proven equal to the Yosys flattening")
    return True


def substitute(function, pins):
    """Return a Liberty function with its pin names replaced by the connected nets."""
    expression = verilog_function(function)
    if expression is None:
        return None
    unknown = [name for name in re.findall(r"(?<!')\b[A-Za-z_]\w*", expression) if name not in pins]
    if unknown:
        return None
    return "(" + re.sub(r"(?<!')\b[A-Za-z_]\w*", lambda match: f"({pins[match.group(0)]})", expression) + ")"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--flow-build", required=True)
    parser.add_argument("--stage", default="synth")
    parser.add_argument("--test", required=True)
    parser.add_argument("--jobs", default="2")
    parser.add_argument("--cells", default="liberty", choices=("liberty", "udp"))
    parser.add_argument("--netlist-opt", default="", choices=("", "-O0", "-O1", "-O2"))
    parser.add_argument("--flatten", default="yosys", choices=("yosys", "stream"))
    parser.add_argument("units", nargs="+")
    arguments = parser.parse_args()

    build = os.path.abspath(arguments.build)
    flow_build = os.path.abspath(arguments.flow_build)
    os.makedirs(os.path.join(build, "bench"), exist_ok=True)
    units = arguments.units
    log(f"{arguments.stage} netlists of {' '.join(units)} from {flow_build}")
    log(f"test {arguments.test}, build in {build}")
    if arguments.stage not in NETLISTS:
        log(f"FAIL, the stage must be one of {' '.join(NETLISTS)}")
        return 1
    if not os.path.isdir(CELL_DIR):
        log("FAIL, set FLOW_HOME to the OpenROAD flow directory")
        return 1

    # Read the bench's file list and index its modules
    entries = read_list(BENCH_FILES)
    sources = [entry for entry in entries if not entry.startswith(("+", "-"))
               and entry.endswith((".v", ".sv"))]
    defined = {}
    texts = {}
    for path in sources:
        with open(os.path.join(ROOT, path)) as handle:
            texts[path] = strip_comments(handle.read())
        for name in MODULE.findall(texts[path]):
            defined.setdefault(name, []).append(path)
    rtl_files = [line for line in read_list(os.path.join(ROOT, "rtl", "wp_top.f"))]

    # Find each unit's netlist and check that it stands for the RTL instance
    failed = False
    netlists = {}
    flat_modules = []
    flow_folder, netlist_name = NETLISTS[arguments.stage]
    libraries = None
    for unit in units:
        settings = unit_settings(unit) if arguments.stage != "unit" else {}
        if settings is None:
            log(f"{unit} FAIL, no flow configuration syn/pnr/{unit}/config.mk")
            failed = True
            continue
        if settings.get("VERILOG_TOP_PARAMS") or settings.get("SYNTH_BLACKBOXES"):
            log(f"{unit} FAIL, its flow configuration sets top parameters or black boxes, "
                "so the netlist is not the unit that rtl/wp_top.v instantiates")
            failed = True
            continue
        if (len(defined.get(unit, [])) != 1 or defined[unit][0] not in rtl_files
                or MODULE.findall(texts[defined[unit][0]]) != [unit]):
            log(f"{unit} FAIL, not defined exactly once in the RTL file list, in a file of its own")
            failed = True
            continue
        netlist = (os.path.join(flow_build, flow_folder, unit, f"{unit}.v") if arguments.stage == "unit" else
                   os.path.join(flow_build, flow_folder, unit, "results", "asap7", unit, "base", netlist_name))
        layout_netlist = os.path.join(flow_build, "pnr", unit, "results", "asap7", unit, "base",
                                      netlist_name)
        if arguments.stage == "synth" and not os.path.isfile(netlist) and os.path.isfile(layout_netlist):
            netlist = layout_netlist
        if not os.path.isfile(netlist):
            log(f"{unit} FAIL, no {arguments.stage} netlist at {netlist}")
            failed = True
            continue
        with open(netlist) as handle:
            netlist_modules = MODULE.findall(handle.read())
        if netlist_modules != [unit]:
            log(f"{unit} FAIL, the netlist defines {' '.join(netlist_modules)} and not {unit} alone")
            failed = True
            continue

        # Compare the netlist's ports with the RTL's as elaborated
        rtl_ports = port_list(
            f"read_slang -I{ROOT}/rtl --top {unit} --ignore-assertions "
            + " ".join(os.path.join(ROOT, path) for path in rtl_files),
            os.path.join(build, f"{unit}_rtl_ports.log"))
        if arguments.flatten == "stream":
            gate_ports = stream_ports(netlist)
        else:
            gate_ports = port_list(f"read_verilog {netlist}; hierarchy -top {unit}",
                                   os.path.join(build, f"{unit}_gate_ports.log"))
        if not rtl_ports or not gate_ports:
            log(f"{unit} FAIL, the port list of the RTL or the netlist could not be read")
            failed = True
            continue

        # Take the engine pins that unit synthesis makes ports of the array
        engine_pins = {}
        if unit == ARRAY and arguments.stage == "unit":
            engine_ports = port_list(
                f"read_slang -I{ROOT}/rtl --top {ENGINE} --ignore-assertions "
                + " ".join(os.path.join(ROOT, path) for path in rtl_files),
                os.path.join(build, f"{ENGINE}_rtl_ports.log")) or {}
            flipped = {"input": "output", "output": "input"}
            for name in [name for name in gate_ports if ENGINE_PIN.match(name)]:
                engine, pin = ENGINE_PIN.match(name).groups()
                direction, width = gate_ports.pop(name)
                engine_pins[(int(engine), pin)] = (direction, width)
                if engine_ports.get(pin) != (flipped.get(direction), width):
                    log(f"{unit} engine pin {name}: netlist {direction} {width}, engine {engine_ports.get(pin)}")
                    failed = True
            engines = sorted({engine for engine, _ in engine_pins})
            if not engines or any(len([key for key in engine_pins if key[0] == engine]) != len(engine_ports)
                                  for engine in engines):
                log(f"{unit} FAIL, the netlist does not hold every pin of each engine as a port")
                failed = True
                continue
        if rtl_ports != gate_ports:
            for name in sorted(set(rtl_ports) | set(gate_ports)):
                if rtl_ports.get(name) != gate_ports.get(name):
                    log(f"{unit} port {name}: RTL {rtl_ports.get(name)}, netlist {gate_ports.get(name)}")
            log(f"{unit} FAIL, the netlist's ports differ from the RTL's")
            failed = True
            continue
        log(f"{unit} netlist {netlist}, {len(gate_ports)} ports as in the RTL")
        if arguments.cells == "liberty":
            if libraries is None:
                libraries = liberty_files(os.path.join(build, "lib"))
                if not libraries:
                    log(f"FAIL, the RVT cell libraries are missing from {LIB_DIR}")
                    return 1
            if arguments.flatten == "stream":
                netlist = stream_flatten(netlist, unit, libraries, build)
            else:
                netlist = flatten_netlist(netlist, unit, libraries, build)
            if netlist is None:
                failed = True
                continue
            flat_modules.append("wp_det_array" if engine_pins else unit)
        if engine_pins:
            log(f"{unit} {len(engine_pins)} engine pins of {len({key[0] for key in engine_pins})} engines, "
                "joined to the engines in a wrapper")
            netlist = array_wrapper(netlist, rtl_ports, engine_pins, build)
        netlists[unit] = (netlist, set(gate_ports))
    if failed:
        log("FAIL, the gate build was not made")
        return 1

    # Verilate a netlist engine into the engine library in place of its RTL
    engine_netlist = netlists.pop(ENGINE, (None,))[0]

    # Modules that exist only inside the replaced units
    modules = set(defined)
    children = {name: set() for name in modules}
    for path, text in texts.items():
        for part in re.split(r"^\s*endmodule\b", text, flags=re.M):
            names = MODULE.findall(part)
            if names:
                children[names[0]] |= instances(part, modules) - {names[0]}
    reachable, stack = set(), ["wp_top"]
    while stack:
        name = stack.pop()
        if name in reachable or name in netlists:
            continue
        reachable.add(name)
        stack += sorted(children.get(name, ()))
    inside, stack = set(), list(netlists)
    while stack:
        name = stack.pop()
        for child in children.get(name, ()):
            if child not in inside:
                inside.add(child)
                stack.append(child)
    engine_modules, stack = {ENGINE}, [ENGINE]
    while stack:
        for child in children.get(stack.pop(), ()):
            if child not in engine_modules:
                engine_modules.add(child)
                stack.append(child)
    gone = inside - reachable - engine_modules

    # Sort the binds into the replaced units, keeping those that read unit ports only
    replaced_files = {defined[unit][0] for unit in netlists}
    binds = []
    for entry in entries:
        if entry in replaced_files or entry.startswith(("+", "-")) or not entry.endswith((".v", ".sv")):
            continue
        with open(os.path.join(ROOT, entry)) as handle:
            text = handle.read()
        for start, end, target, checker, body in bind_statements(text):
            if target in engine_modules:
                # The engine library build takes these files or, for a netlist engine, leaves them out
                if engine_netlist:
                    binds.append([entry, None, None, target, checker, "engine",
                                  "the engine library holds the netlist"])
                continue
            if target in netlists:
                signals = bind_signals(body, checker, [os.path.join(ROOT, path) for path in sources])
                if signals is not None and set(signals) <= netlists[target][1]:
                    binds.append([entry, start, end, target, checker, None, "unit ports only"])
                    continue
                inner = sorted(set(signals) - netlists[target][1]) if signals is not None else []
                reason = ("reads signals inside the unit"
                          + (f" ({' '.join(inner[:4])}{' and others' if len(inner) > 4 else ''})"
                             if inner else ", or a hierarchical name or a parameter"))
            elif target in gone:
                reason = "binds into a module that exists only inside a replaced unit"
            else:
                continue
            binds.append([entry, start, end, target, checker, "out", reason])

    # Leave out a kept checker that reads a DPI store which a left-out checker
    # fills, because it would find the store empty
    stores = dpi_stores(texts, entries)
    filled = {}
    for bind in binds:
        if bind[5]:
            for store in stores.get(bind[4], ()):
                filled.setdefault(store, bind[4])
    for bind in binds:
        shared = sorted(store for store in stores.get(bind[4], ()) if store in filled)
        if bind[5] is None and shared:
            bind[5] = "out"
            bind[6] = f"shares the DPI store of {shared[0]} with {filled[shared[0]]}, which is left out"

    # Write a copy of each bench file that loses a bind
    file_list = []
    left_out = [f"{checker} in {target} ({entry}), {reason}"
                for entry, _, _, target, checker, outcome, reason in binds if outcome]
    kept = [f"{checker} in {target} ({reason})"
            for _, _, _, target, checker, outcome, reason in binds if not outcome]
    for entry in entries:
        if entry in replaced_files:
            continue
        if entry.startswith(("+", "-")) or not entry.endswith((".v", ".sv")):
            file_list.append(entry if not entry.startswith("+incdir+") else
                             "+incdir+" + os.path.join(ROOT, entry[len("+incdir+"):]))
            continue
        removed = sorted((bind for bind in binds if bind[0] == entry and bind[5] == "out"),
                         key=lambda bind: bind[1])
        if not removed:
            file_list.append(entry)
            continue
        with open(os.path.join(ROOT, entry)) as handle:
            text = handle.read()
        pieces, last = [], 0
        for _, start, end, target, checker, _, _ in removed:
            pieces.append(text[last:start])
            pieces.append(f"// bind of {checker} into {target} left out in the gate-level build\n")
            last = end
        pieces.append(text[last:])
        copy = os.path.join(build, "bench", os.path.basename(entry))
        with open(copy, "w") as handle:
            handle.write("".join(pieces))
        file_list.append(copy)
    for line in left_out:
        log(f"bind left out: {line}")
    for line in kept:
        log(f"bind kept: {line}")

    # Add the netlists, the cell models and the macro models
    cells = gate_models(os.path.join(build, "models")) if arguments.cells == "udp" else []
    if arguments.cells == "udp" and len(cells) != 6:
        log(f"FAIL, expected five RVT cell model files with flop output buffers and empty.v in "
            f"{CELL_DIR}, found {len(cells)}")
        return 1
    file_list += [path for netlist, _ in netlists.values()
                  for path in (netlist if isinstance(netlist, list) else [netlist])]
    file_list += (cells if arguments.cells == "udp" else []) + [MACRO_MODELS]
    # Check that every module of the build is defined once
    owners = {}
    for entry in file_list:
        if entry.startswith(("+", "-")) or not entry.endswith((".v", ".sv")):
            continue
        with open(entry if os.path.isabs(entry) else os.path.join(ROOT, entry), errors="replace") as handle:
            for name in MODULE.findall(strip_comments(handle.read())):
                owners.setdefault(name, []).append(entry)
    twice = sorted(name for name, files in owners.items() if len(files) > 1)
    if twice:
        log(f"FAIL, modules defined more than once: {' '.join(twice[:10])}")
        return 1
    list_path = os.path.join(build, "files.f")
    with open(list_path, "w") as handle:
        handle.write("\n".join(file_list) + "\n")
    log(f"file list {list_path}")

    # Build the bench through the project's own bench rule
    bench_build = os.path.join(build, "tb_top")
    log(f"building tb_top, log in {bench_build}/build.log")
    extra_flags = "-Wno-SPECIFYIGN -Wno-TIMESCALEMOD"
    environment = None
    if arguments.netlist_opt and flat_modules:
        # Keep each flat module in a class of its own and compile that class
        # at the level asked for, because GCC takes about 30 s per file of a
        # flat netlist at -O2 and a large unit writes hundreds of files.
        # The objects then include the Verilator headers as text, since the
        # precompiled header was built at the level of the other objects.
        config = os.path.join(build, "netlist_class.vlt")
        with open(config, "w") as handle:
            handle.write("`verilator_config\n" + "".join(f'no_inline -module "{name}"\n'
                                                       for name in flat_modules))
        fragment = os.path.join(build, "netlist_class.mk")
        with open(fragment, "w") as handle:
            handle.write("# Flat netlist classes of the gate-level build\n" + "".join(
                f"Vtb_top_{name}__%.o: private OPT_FAST := {arguments.netlist_opt}\n"
                f"Vtb_top_{name}__%.o: private VK_PCH_I_FAST :=\n" for name in flat_modules))
        extra_flags += f" {config}"
        environment = dict(os.environ, MAKEFILES=fragment)
        log(f"flat modules {' '.join(flat_modules)} compiled at {arguments.netlist_opt} ({fragment})")
    command = ["make", "--no-print-directory", "-C", ROOT, f"BUILD={build}", f"JOBS={arguments.jobs}",
               f"BENCH_FILES_tb_top={list_path}", f"BENCH_EXTRA_FLAGS={extra_flags}", "build-tb_top"]
    if engine_netlist:
        # The library has no timing, so the flop output delay of the UDP models
        # is dropped. Its flops share one ideal clock, and the wrapper samples
        # its outputs as it does those of the RTL engine.
        command += [f"ENGINE_SOURCES={' '.join([engine_netlist] + cells + [MACRO_MODELS])}",
                    "ENGINE_EXTRA_FLAGS=--no-timing -Wno-SPECIFYIGN -Wno-TIMESCALEMOD"]
        log(f"engine library from {engine_netlist}, log in {build}/engine/build.log")
    if stream(command, os.path.join(build, "make_build.log"), env=environment) != 0:
        log(f"FAIL, the gate-level build of tb_top failed (see {build}/make_build.log)")
        return 1
    # Check that each flat module was compiled as a class of its own
    if environment:
        for name in flat_modules:
            files = [entry for entry in os.listdir(bench_build)
                     if entry.startswith(f"Vtb_top_{name}__") and entry.endswith(".o")]
            if not files:
                log(f"FAIL, no object of a class {name} was built, so {arguments.netlist_opt} was not applied")
                return 1
            log(f"{name} class compiled at {arguments.netlist_opt} in {len(files)} objects")
    warnings = []
    for path in [os.path.join(bench_build, "build.log")] + ([os.path.join(build, "engine", "build.log")]
                                                           if engine_netlist else []):
        with open(path, errors="replace") as handle:
            warnings += [line for line in handle if re.match(r"%Warning-(PINMISSING|PINNOTFOUND|MODDUP)", line)]
    if warnings:
        for line in warnings[:10]:
            log(f"  {line.rstrip()}")
        log("FAIL, the build warns of a missing pin or a duplicate module")
        return 1

    # Run the tests and read their verdicts
    run_log = os.path.join(bench_build, "run.log")
    log(f"running +test={arguments.test}, log in {run_log}")
    simulation = [os.path.join(bench_build, "Vtb_top"), "+verilator+rand+reset+2", "+verilator+seed+1",
                  f"+test={arguments.test}"]

    # Keep the bench's output line-buffered through the pipe, so that it shows as it runs
    if shutil.which("stdbuf"):
        simulation = ["stdbuf", "-oL"] + simulation
    started = time.time()
    code = stream(simulation, run_log, cwd=ROOT)
    seconds = time.time() - started
    with open(run_log, errors="replace") as handle:
        text = handle.read()
    tests = [name for name in arguments.test.split(",") if name]
    verdicts = {name: re.search(r"^TEST " + re.escape(name) + r" (PASS|FAIL)\b", text, re.M)
                for name in tests}
    total = re.search(r"^tb_top: (\d+) passed, (\d+) failed", text, re.M)
    passed = code == 0 and total is not None and total.groups() == (str(len(tests)), "0")
    for name, verdict in verdicts.items():
        result = verdict.group(1) if verdict else "not run"
        passed = passed and result == "PASS"
        log(f"{name} {result}")
    log(f"{'PASS' if passed else 'FAIL'}, {arguments.test} with gate-level "
        f"{' '.join(units)} (exit {code}, {seconds:.0f} s)")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
