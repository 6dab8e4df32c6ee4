#!/usr/bin/env python3
"""Gate-level simulation of routed units from unknown values, against the RTL."""
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
FLOW_HOME = os.environ.get("FLOW_HOME", "")
CELL_DIR = os.path.join(FLOW_HOME, "platforms", "asap7", "verilog", "stdcell")
MACRO_MODELS = os.path.join(ROOT, "syn", "models", "asap7_macros.v")
UNITS = ("wp_cond wp_timing_loop wp_agc wp_metrics wp_wenc wp_ctrl wp_wout wp_ldpc_enc "
         "wp_release wp_sched wp_interp").split()
RESET_CYCLES = 16
RUN_CYCLES = int(os.environ.get("GATE_CYCLES", "3000"))
PHASES = int(os.environ.get("GATE_PHASES", "4"))
SEED = int(os.environ.get("GATE_SEED", "1"))
STAGE = os.environ.get("GATE_STAGE", "final")
NETLISTS = {"final": ("pnr", "6_final.v"), "synth": ("pnr_synth", "1_2_yosys.v")}

# Inputs held for a whole run, and inputs pulsed rarely
HELD = re.compile(r"cfg|bind|tune|_sel$|bank$")
RARE = re.compile(r"flush|abort|snap|gate$|release$")

PORT = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?([A-Za-z_][\w$]*)\s*;")
CELL = re.compile(r"^\s*(DFF\S*)\s+(\S+)\s*\(")

# Table write and open ports, named as in the RTL
TABLE_PORTS = ("tbl_wr_valid", "tbl_wr_sel", "tbl_wr_addr", "tbl_wr_data")
TABLE_OPEN_PORTS = ("tbl_open", "tbl_open_sel")

# Data outputs that may be unknown while their valid is low
# Every other output must be known in every cycle after reset. A port is
# listed here only where the specification leaves its value undefined while
# the valid is low, and the valid itself must always be known.
QUALIFIED = {
    "wp_frame_score": {
        "m_score": ("m_valid", "the correlator's data pipeline has no reset, and the framer reads a "
                    "score only with its valid (Equalizer and framing, Mark correlator)"),
    },
}


def log(message):
    print(f"gate-sim: {message}", flush=True)


def read_netlist(path):
    """Return the ports and the flop instances of the routed top module."""
    ports = []
    flops = []
    with open(path) as netlist:
        for line in netlist:
            match = PORT.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                width = int(msb) - int(lsb) + 1 if msb is not None else 1
                ports.append((direction, name, width))
                continue
            match = CELL.match(line)
            if match and match.group(1).startswith("DFF"):
                output = "Q" if "HQx" in match.group(1) or "LQx" in match.group(1) else "QN"
                flops.append((match.group(2), output))
    return ports, flops


def hier(name):
    """Refer to a netlist instance from the bench."""
    if name.startswith("\\"):
        return f"dut.{name} "
    return f"dut.{name}"


def write_bench(path, unit, ports, flops, parameters):
    # Draw the stimulus in name order, so that it does not depend on the netlist's port order
    inputs = sorted((name, width) for direction, name, width in ports
                    if direction == "input" and name not in ("clk", "rst_n"))
    outputs = sorted((name, width) for direction, name, width in ports if direction == "output")
    models = NEIGHBOURS.get(unit)
    owned, model_lines = models(dict(inputs), dict(outputs)) if models else (set(), [])
    lines = ["`timescale 1ns / 1ps", "module tb;", "  reg clk = 1'b0;", "  reg rst_n = 1'b0;"]
    for name, width in inputs:
        lines.append(f"  reg [{width - 1}:0] {name};")
    for name, width in outputs:
        lines.append(f"  wire [{width - 1}:0] {name};")
    connections = ",\n".join(f"      .{name}({name})" for _, name, _ in ports)
    overrides = ", ".join(f".{key}({value})" for key, value in parameters)
    if overrides:
        lines += ["`ifdef GATE", f"  {unit} dut (", "`else", f"  {unit} #({overrides}) dut (", "`endif"]
    else:
        lines.append(f"  {unit} dut (")
    lines += [connections, "  );", "", "  always #5 clk = ~clk;", ""]

    # Random stimulus in 32-bit pieces
    lines += ["  integer seed;", "  integer cycle;", "  integer trace;", "  integer piece;",
              "  task randomize_input(inout reg [4095:0] value, input integer width);",
              "    begin",
              "      for (piece = 0; piece < width; piece = piece + 32)",
              "        value[piece+:32] = $random(seed);",
              "    end",
              "  endtask", "  reg [4095:0] value;", ""]
    lines.append("  task drive(input integer first);")
    lines.append("    begin")
    for name, width in inputs:
        if name in owned:
            continue
        if HELD.search(name):
            lines.append("      if (first) begin")
            lines.append(f"        randomize_input(value, {width});")
            lines.append(f"        {name} = value[{width - 1}:0];")
            lines.append("      end")
        elif RARE.search(name):
            lines.append("      if (first || ($random(seed) & 31) == 0) begin")
            lines.append(f"        randomize_input(value, {width});")
            lines.append(f"        {name} = first ? {{{width}{{1'b0}}}} : value[{width - 1}:0];")
            lines.append("      end")
        else:
            lines.append(f"      randomize_input(value, {width});")
            lines.append(f"      {name} = value[{width - 1}:0];")
    if models:
        lines.append("      neighbours(first);")
    lines += ["    end", "  endtask", ""]
    lines += model_lines

    # Open and load every table bank while reset is first held
    lines += table_load(dict(inputs))

    # Trace every output once a cycle
    fields = " ".join(f"{name}=%h" for name, _ in outputs)
    arguments = ", ".join(name for name, _ in outputs)
    lines += ["  task sample;", "    begin",
              f'      $fwrite(trace, "%0d {fields}\\n", cycle, {arguments});',
              "    end", "  endtask", ""]

    # Flop checks, in the gate-level run only
    lines += ["`ifdef GATE", "  integer unknown;", "  integer flop_log;",
              f"  reg [{max(len(flops), 1) - 1}:0] known_after_reset;",
              "  task flops_unknown(input integer mark);",
              "    begin", "      unknown = 0;"]
    for index, (instance, output) in enumerate(flops):
        reference = f"{hier(instance)}.{output}"
        lines.append(f"      if (^{reference} === 1'bx) begin")
        lines.append("        unknown = unknown + 1;")
        lines.append(f"        if (mark == 0) known_after_reset[{index}] = 1'b0;")
        lines.append(f"        if (mark == 0)")
        lines.append(f'          $fwrite(flop_log, "unreset {instance.lstrip(chr(92))}\\n");')
        lines.append(f"        if (mark == 1 && known_after_reset[{index}])")
        lines.append(f'          $fwrite(flop_log, "%0d contaminated {instance.lstrip(chr(92))}\\n", cycle);')
        lines.append(f"        if (mark == 2)")
        lines.append(f'          $fwrite(flop_log, "unknown_at_end {instance.lstrip(chr(92))}\\n");')
        lines.append("      end")
        lines.append(f"      else if (mark == 0) known_after_reset[{index}] = 1'b1;")
    lines += ["    end", "  endtask", "`endif", ""]

    lines += ["  initial begin", "    seed = " + str(SEED) + ";",
              '    trace = $fopen("trace.txt", "w");',
              "`ifdef GATE", '    flop_log = $fopen("flops.txt", "w");', "`endif",
              "    cycle = 0;", "    drive(1);", "    load_tables;",
              f"    repeat ({RESET_CYCLES}) @(negedge clk) drive(0);",
              "`ifdef GATE", "    flops_unknown(0);",
              '    $fwrite(flop_log, "unknown_after_reset %0d of %0d\\n", unknown, ' + str(len(flops)) + ");",
              "`endif", "    rst_n = 1'b1;",
              f"    for (cycle = 1; cycle <= {RUN_CYCLES}; cycle = cycle + 1) begin",
              "      @(negedge clk);", "      sample;",
              "`ifdef GATE", "      if (cycle % 100 == 0) flops_unknown(1);", "`endif",
              # Reset again with new settings at the start of each phase
              f"      if (cycle % {max(RUN_CYCLES // PHASES, 1)} == 0 && cycle < {RUN_CYCLES}) begin",
              "        rst_n = 1'b0;",
              "        drive(1);",
              f"        repeat ({RESET_CYCLES}) @(negedge clk) drive(0);",
              "        rst_n = 1'b1;",
              "      end else begin",
              "        drive(0);",
              "      end",
              f'      if (cycle % 1000 == 0) $display("gate-sim: cycle %0d", cycle);',
              "    end",
              "`ifdef GATE", "    flops_unknown(2);",
              '    $fwrite(flop_log, "unknown_at_end_count %0d\\n", unknown);',
              "    $fclose(flop_log);", "`endif",
              "    $fclose(trace);", "    $finish;", "  end", "endmodule", ""]
    with open(path, "w") as bench:
        bench.write("\n".join(lines))


def table_load(inputs):
    """Return a task that opens and fills every table bank of a unit with table ports.

    A table bank holds unknown data after power-up and must be opened and
    loaded before a zone names it (Interface specification, Registers,
    Tables), so the bench writes every entry of every bank with random data,
    in ascending order, before the first reset ends. Reset does not clear the
    tables. A unit without table write ports gets an empty task.
    """
    lines = ["  task load_tables;"]
    if not all(name in inputs for name in TABLE_PORTS):
        return lines + ["    begin", "    end", "  endtask", ""]
    select_width = inputs["tbl_wr_sel"]
    bank_width = inputs.get("tbl_wr_bank", 0)
    address_width = inputs["tbl_wr_addr"]
    opens = all(name in inputs for name in TABLE_OPEN_PORTS)
    bank = "tbl_wr_bank, " if bank_width else ""
    lines.append(f"    reg [{select_width - 1}:0] held_select;")
    if opens:
        lines.append(f"    reg [{inputs['tbl_open_sel'] - 1}:0] held_open_select;")
    lines += ["    integer entry;",
              "    begin",
              '      $display("gate-sim: loading the tables");',
              "      held_select = tbl_wr_sel;"]
    if opens:
        lines += ["      held_open_select = tbl_open_sel;", "      tbl_open = 1'b0;"]
    lines += [f"      for (entry = 0; entry < {1 << (select_width + bank_width + address_width)}; "
              "entry = entry + 1) begin",
              "        @(negedge clk);",
              f"        {{tbl_wr_sel, {bank}tbl_wr_addr}} = entry;",
              "        tbl_wr_data = $random(seed);",
              "        tbl_wr_valid = 1'b1;"]
    if opens:
        # Open the bank in the cycle ahead of its first entry
        lines += [f"        if (entry % {1 << address_width} == 0) begin",
                  "          tbl_wr_valid = 1'b0;",
                  "          tbl_open = 1'b1;",
                  "          tbl_open_sel = tbl_wr_sel;"]
        if bank_width and "tbl_open_bank" in inputs:
            lines.append("          tbl_open_bank = tbl_wr_bank;")
        lines += ["          @(negedge clk);",
                  "          tbl_open = 1'b0;",
                  "          tbl_wr_valid = 1'b1;",
                  "        end"]
    lines += ["      end",
              "      @(negedge clk);",
              "      tbl_wr_valid = 1'b0;",
              "      tbl_wr_sel = held_select;"]
    if opens:
        lines.append("      tbl_open_sel = held_open_select;")
    lines += ["    end", "  endtask", ""]
    return lines


def write_path_neighbours(inputs, outputs):
    """Return the inputs that the models of the encoder and the output stage drive, and the models.

    The buffer holds unknown data until an entry is written, so the bench
    drives the buffer ports as the two stages do: the encoder, between its
    start and its done, writes the sector's parity blocks (NB - MB to NB - 1)
    and reads only blocks that the intake or it has written, and the output
    stage, between its start and its release, reads blocks 0 to NB - 1. The
    write settings carry an MB from 3 to 8 and an NB from MB + 1 to 96, as
    the Register map allows. A flush lasts one cycle, as the CTRL write gives
    it (Interface specification, Flush and reset), and comes in about one
    cycle of 1,024, and a sector is drained in about one cycle of 256, so
    that most sectors reach both stages. The models read the unit's outputs at the
    clock edge and answer from the next falling edge.
    """
    owned = {"write_bind", "enc_busy", "enc_done", "enc_buf_en", "enc_buf_we", "enc_buf_addr",
             "enc_buf_wdata", "out_busy", "out_release", "out_rd_en", "out_rd_addr", "drain_valid",
             "drain_seq", "dp_flush"}
    missing = sorted((owned - set(inputs)) | ({"enc_start", "enc_abort", "enc_nb", "enc_mb", "out_start",
                                                "out_bind"} - set(outputs)))
    if missing:
        raise ValueError(f"write path ports not found: {' '.join(missing)}")
    bind, data = inputs["write_bind"], inputs["enc_buf_wdata"]
    address, sequence = inputs["enc_buf_addr"], inputs["drain_seq"]
    nb, mb = outputs["enc_nb"], outputs["enc_mb"]
    lines = [
        "  // Encoder and output stage as the unit sees them at the clock edge",
        "  reg edge_reset;", "  reg edge_enc_start;", "  reg edge_enc_abort;", "  reg edge_out_start;",
        f"  reg [{nb - 1}:0] edge_enc_nb;", f"  reg [{mb - 1}:0] edge_enc_mb;",
        f"  reg [{nb - 1}:0] edge_out_nb;",
        "  reg encoder_on;", f"  reg [{nb - 1}:0] encoder_nb;", f"  reg [{mb - 1}:0] encoder_mb;",
        f"  reg [{mb - 1}:0] encoder_written;", "  reg output_on;", f"  reg [{nb - 1}:0] output_nb;",
        "  integer legal_mb;", "",
        "  always @(posedge clk) begin",
        "    edge_reset = !rst_n;",
        "    edge_enc_start = enc_start;",
        "    edge_enc_abort = enc_abort;",
        "    edge_out_start = out_start;",
        "    edge_enc_nb = enc_nb;",
        "    edge_enc_mb = enc_mb;",
        # NB is bits 7:1 of the write settings (Register map)
        f"    edge_out_nb = out_bind[{nb}:1];",
        "  end", "",
        "  task neighbours(input integer first);",
        "    begin",
        "      // Draw the write settings with a legal NB and MB",
        "      if (first) begin",
        f"        randomize_input(value, {bind});",
        f"        write_bind = value[{bind - 1}:0];",
        "        legal_mb = 3 + $unsigned($random(seed)) % 6;",
        f"        write_bind[{7 + mb}:8] = legal_mb;",
        f"        write_bind[{nb}:1] = legal_mb + 1 + $unsigned($random(seed)) % (96 - legal_mb);",
        "        encoder_on = 1'b0;",
        "        output_on = 1'b0;",
        "      end",
        "",
        "      // Flush and drain now and then",
        "      dp_flush = ($random(seed) & 1023) == 0;",
        "      drain_valid = ($random(seed) & 255) == 0;",
        f"      randomize_input(value, {sequence});",
        f"      drain_seq = value[{sequence - 1}:0];",
        "",
        "      // Write the parity blocks and read written blocks until done",
        "      enc_done = 1'b0;",
        "      enc_buf_en = 1'b0;",
        "      enc_buf_we = 1'b0;",
        f"      enc_buf_addr = {address}'d0;",
        f"      randomize_input(value, {data});",
        f"      enc_buf_wdata = value[{data - 1}:0];",
        "      if (edge_reset || edge_enc_abort) begin",
        "        encoder_on = 1'b0;",
        "      end else if (encoder_on) begin",
        "        if ($random(seed) & 1) begin",
        "          if (encoder_written < encoder_mb && ($random(seed) & 1)) begin",
        "            enc_buf_en = 1'b1;",
        "            enc_buf_we = 1'b1;",
        "            enc_buf_addr = encoder_nb - encoder_mb + encoder_written;",
        "            encoder_written = encoder_written + 1'b1;",
        "          end else if (encoder_written == encoder_mb && ($random(seed) & 7) == 0) begin",
        "            enc_done = 1'b1;",
        "            encoder_on = 1'b0;",
        "          end else begin",
        "            enc_buf_en = 1'b1;",
        "            enc_buf_addr = $unsigned($random(seed)) % (encoder_nb - encoder_mb + encoder_written);",
        "          end",
        "        end",
        "      end else if (edge_enc_start) begin",
        "        encoder_on = 1'b1;",
        "        encoder_nb = edge_enc_nb;",
        "        encoder_mb = edge_enc_mb;",
        "        encoder_written = 0;",
        "      end",
        "      enc_busy = encoder_on;",
        "",
        "      // Read the sector's blocks until the release",
        "      out_rd_en = 1'b0;",
        f"      out_rd_addr = {inputs['out_rd_addr']}'d0;",
        "      out_release = 1'b0;",
        "      if (edge_reset) begin",
        "        output_on = 1'b0;",
        "      end else if (output_on) begin",
        "        if ($random(seed) & 1) begin",
        "          if (($random(seed) & 63) == 0) begin",
        "            out_release = 1'b1;",
        "            output_on = 1'b0;",
        "          end else begin",
        "            out_rd_en = 1'b1;",
        "            out_rd_addr = $unsigned($random(seed)) % output_nb;",
        "          end",
        "        end",
        "      end else if (edge_out_start) begin",
        "        output_on = 1'b1;",
        "        output_nb = edge_out_nb;",
        "      end",
        "      out_busy = output_on;",
        "    end",
        "  endtask", ""]
    return owned, lines


# Models of the neighbours that drive a unit's ports as its specification requires
NEIGHBOURS = {"wp_wenc": write_path_neighbours}


def gate_models(folder):
    """Copy the cell models, giving flop outputs a 10 ps delay.

    The zero-delay clock tree of the netlist would otherwise race the data from
    a flop on a shorter branch into a flop on a longer one, and in Verilator a
    netlist flop could change before an RTL flop that samples it on the same
    edge. Returns no models when a flop model has no output buffer to delay.
    """
    os.makedirs(folder, exist_ok=True)
    models = []
    for name in sorted(os.listdir(CELL_DIR)):
        if "RVT" not in name or not name.endswith(".v"):
            continue
        source = os.path.join(CELL_DIR, name)
        if "_SEQ_" in name:
            with open(source) as model:
                text, count = re.subn(r"\bbuf \((QN?), ", r"buf #0.01 (\1, ", model.read())
            if count == 0:
                return []
            target = os.path.join(folder, name)
            with open(target, "w") as model:
                model.write(text)
            models.append(target)
        else:
            models.append(source)
    models.append(os.path.join(CELL_DIR, "empty.v"))
    return models


def run(command, folder, log_name):
    with open(os.path.join(folder, log_name), "w") as output:
        result = subprocess.run(command, cwd=folder, stdout=output, stderr=subprocess.STDOUT)
    return result.returncode


def unit_config(unit):
    """Return the settings of a unit's flow config that the RTL run needs."""
    config = {"parameters": [], "extra": [], "black_boxes": [], "canonicalize": None}
    path = os.path.join(ROOT, "syn", "pnr", unit, "config.mk")
    if not os.path.isfile(path):
        return config
    with open(path) as handle:
        for line in handle:
            match = re.match(r"^\s*(?:export\s+)?(\w+)\s*[:?]?=\s*(.*)$", line)
            if not match:
                continue
            key, value = match.group(1), match.group(2).split()
            if key == "VERILOG_TOP_PARAMS":
                config["parameters"] = list(zip(value[0::2], value[1::2]))
            elif key == "WP_EXTRA_FILES":
                config["extra"] = [os.path.join(ROOT, name) for name in value]
            elif key == "SYNTH_BLACKBOXES":
                config["black_boxes"] = value
            elif key == "SYNTH_CANONICALIZE_TCL":
                # The config names the script beside itself
                script = re.sub(r".*[)/]", "", match.group(2).strip())
                config["canonicalize"] = os.path.join(ROOT, "syn", "pnr", unit, script)
    return config


def elaborated_rtl(unit, config, folder):
    """Write the unit's RTL as the flow elaborates it, with its black boxes cut out.

    A unit whose submodules become ports in the flow has no RTL with those
    ports, so the RTL run uses Yosys's elaboration of the same sources, before
    any optimization, with the flow's own port script applied.
    """
    reference = os.path.join(folder, "elaborated.v")
    arguments = ["-D", "SYNTHESIS", "-D", "WP_ASAP7_MACROS", "--keep-hierarchy",
                 "--ignore-assertions", "--top", unit, "-I" + os.path.join(ROOT, "rtl")]
    for module in config["black_boxes"]:
        arguments += ["--blackboxed-module", module]
    script = [f"read_slang {' '.join(arguments)} {' '.join(rtl_files() + config['extra'])}",
              f"hierarchy -check -top {unit}"]
    if config["canonicalize"]:
        script.append(f"tcl {config['canonicalize']}")
    script += [f"hierarchy -check -top {unit}", "proc", "opt_clean",
               f"write_verilog -noattr {reference}"]
    command = ["yosys", "-q", "-p", "; ".join(script)]
    if run(command, folder, "elaborate.log") != 0:
        return None
    return reference


def rtl_files():
    files = []
    with open(os.path.join(ROOT, "rtl", "wp_top.f")) as listing:
        for line in listing:
            line = line.split("#")[0].strip()
            if line:
                files.append(os.path.join(ROOT, line))
    return files


def unknown_outputs(line, qualified=None):
    """Return the outputs of a trace line with an unknown bit.

    Only the values are searched, because port names such as wphy_nrz
    contain the letters of an unknown bit. A port of QUALIFIED is left out
    in a cycle where its valid is known and low.
    """
    fields = dict(field.split("=", 1) for field in line.split()[1:])
    rules = qualified or {}
    return [name for name, value in fields.items() if re.search(r"[xXzZ]", value)
            and not (name in rules and re.fullmatch(r"0+", fields.get(rules[name][0], "x")))]


def first_known_cycle(lines, qualified=None):
    """Return the first traced cycle from which every output stays known."""
    first = None
    for line in lines:
        cycle = int(line.split()[0])
        if unknown_outputs(line, qualified):
            first = None
        elif first is None:
            first = cycle
    return first


def check_unit(unit, build, flow_build, models):
    flow_folder, netlist_name = NETLISTS[STAGE]
    folder = os.path.join(build, "gate_sim" if STAGE == "final" else "gate_sim_synth", unit)
    os.makedirs(folder, exist_ok=True)
    netlist = os.path.join(flow_build, flow_folder, unit, "results", "asap7", unit, "base", netlist_name)
    # Fall back on the synthesis step of a layout run
    layout_netlist = os.path.join(flow_build, "pnr", unit, "results", "asap7", unit, "base", netlist_name)
    if STAGE == "synth" and not os.path.isfile(netlist) and os.path.isfile(layout_netlist):
        netlist = layout_netlist
    log(f"{unit} netlist {netlist}")
    if not os.path.isfile(netlist):
        log(f"{unit} FAIL, no {STAGE} netlist at {netlist}")
        return False
    config = unit_config(unit)
    ports, flops = read_netlist(netlist)
    if not any(name == "clk" for _, name, _ in ports) or not flops:
        log(f"{unit} FAIL, netlist ports or flops not found")
        return False
    qualified = QUALIFIED.get(unit, {})
    outputs = {name for direction, name, _ in ports if direction == "output"}
    for port, (valid, reason) in sorted(qualified.items()):
        if port not in outputs or valid not in outputs:
            log(f"{unit} FAIL, no {port} or {valid} output for the valid rule")
            return False
        log(f"{unit} {port} may be unknown while {valid} is low, because {reason}")
    try:
        write_bench(os.path.join(folder, "tb.v"), unit, ports, flops, config["parameters"])
    except ValueError as error:
        log(f"{unit} FAIL, {error}")
        return False

    # Build and run the RTL and the routed netlist on the same stimulus
    traces = {}
    for kind in ("rtl", "gate"):
        run_folder = os.path.join(folder, kind)
        os.makedirs(run_folder, exist_ok=True)
        if kind == "rtl" and config["black_boxes"]:
            log(f"{unit} elaborating the RTL without {' '.join(config['black_boxes'])}")
            reference = elaborated_rtl(unit, config, run_folder)
            if reference is None:
                log(f"{unit} FAIL, elaboration failed (see rtl/elaborate.log)")
                return False
            sources = [reference]
        elif kind == "rtl":
            sources = (["-DWP_ASAP7_MACROS", "-I", os.path.join(ROOT, "rtl")] + rtl_files()
                       + config["extra"])
        else:
            sources = ["-DGATE", netlist] + models
        command = ["iverilog", "-g2012", "-s", "tb", "-o", "sim.vvp",
                   os.path.join(folder, "tb.v"), MACRO_MODELS] + sources
        log(f"{unit} {kind} build")
        if run(command, run_folder, "build.log") != 0:
            log(f"{unit} FAIL, {kind} build failed (see {kind}/build.log)")
            return False
        log(f"{unit} {kind} run")
        if run(["vvp", "-n", "sim.vvp"], run_folder, "run.log") != 0:
            log(f"{unit} FAIL, {kind} run failed (see {kind}/run.log)")
            return False
        trace = os.path.join(run_folder, "trace.txt")
        if not os.path.isfile(trace):
            log(f"{unit} FAIL, {kind} run wrote no trace")
            return False
        with open(trace) as handle:
            traces[kind] = handle.read().splitlines()
        if len(traces[kind]) != RUN_CYCLES:
            log(f"{unit} FAIL, {kind} trace has {len(traces[kind])} of {RUN_CYCLES} cycles")
            return False

    # Compare the traces and look for unknown outputs
    passed = True
    mismatches = [index for index, (rtl, gate) in enumerate(zip(traces["rtl"], traces["gate"]))
                  if rtl != gate]
    unknown = [line for line in traces["gate"] if unknown_outputs(line, qualified)]
    if mismatches:
        index = mismatches[0]
        log(f"{unit} {len(mismatches)} cycles differ from the RTL, first:")
        log(f"  rtl  {traces['rtl'][index]}")
        log(f"  gate {traces['gate'][index]}")
        passed = False
    if unknown:
        known = first_known_cycle(traces["gate"], qualified)
        log(f"{unit} {len(unknown)} cycles with an unknown output, first at cycle "
            f"{unknown[0].split()[0]} ({' '.join(unknown_outputs(unknown[0], qualified))}), "
            f"all known from cycle {known}")
        passed = False

    # Tell value conflicts from differences in unknown bits only
    if mismatches or unknown:
        conflicts, unknown_only, rtl_unknown, gate_unknown = {}, {}, set(), set()
        for rtl, gate in zip(traces["rtl"], traces["gate"]):
            rtl_fields = dict(field.split("=", 1) for field in rtl.split()[1:])
            gate_fields = dict(field.split("=", 1) for field in gate.split()[1:])
            for name, rtl_value in rtl_fields.items():
                gate_value = gate_fields.get(name, "")
                if re.search(r"[xXzZ]", rtl_value):
                    rtl_unknown.add(name)
                if re.search(r"[xXzZ]", gate_value):
                    gate_unknown.add(name)
                if rtl_value == gate_value:
                    continue
                clash = any(a != b for a, b in zip(rtl_value.lower(), gate_value.lower())
                            if a not in "xz" and b not in "xz")
                table = conflicts if clash else unknown_only
                table[name] = table.get(name, 0) + 1
        log(f"{unit} outputs with known values that differ: "
            f"{' '.join(f'{k}({v})' for k, v in sorted(conflicts.items())) or 'none'}")
        log(f"{unit} outputs that differ in unknown bits only: "
            f"{' '.join(f'{k}({v})' for k, v in sorted(unknown_only.items())) or 'none'}")
        log(f"{unit} outputs unknown in the RTL run too: {' '.join(sorted(rtl_unknown)) or 'none'}")
        log(f"{unit} outputs unknown in the gate run only: "
            f"{' '.join(sorted(gate_unknown - rtl_unknown)) or 'none'}")

    # Report flops that reset leaves unknown and reset flops that turn unknown
    with open(os.path.join(folder, "gate", "flops.txt")) as handle:
        flop_lines = handle.read().splitlines()
    after_reset = [line for line in flop_lines if line.startswith("unknown_after_reset")]
    at_end = [line for line in flop_lines if line.startswith("unknown_at_end_count")]
    contaminated = sorted({line.split()[2] for line in flop_lines if " contaminated " in line})
    if not after_reset or not at_end:
        log(f"{unit} FAIL, flop report incomplete")
        return False
    log(f"{unit} flops: {after_reset[0].split(' ', 1)[1]} unknown after reset, "
        f"{at_end[0].split()[1]} unknown at the end, {len(contaminated)} reset flops turned unknown")
    for name in contaminated[:10]:
        log(f"  reset flop turned unknown: {name}")
    unreset = {}
    for line in flop_lines:
        if line.startswith("unreset "):
            register = re.sub(r"(\[\d+\])?(\$_\w+)?$", "", line.split()[1])
            unreset[register] = unreset.get(register, 0) + 1
    for register, bits in sorted(unreset.items()):
        log(f"  without reset: {register} ({bits} bits)")
    if contaminated:
        passed = False
    log(f"{unit} {'PASS' if passed else 'FAIL'}, {RUN_CYCLES} cycles compared")
    return passed


def main():
    build = os.path.abspath(sys.argv[1]) if len(sys.argv) > 1 else os.path.join(ROOT, "build")
    units = sys.argv[2:] or UNITS

    # Read the netlists from another build folder if PNR_BUILD names one
    flow_build = os.path.abspath(os.environ.get("PNR_BUILD") or build)
    if STAGE not in NETLISTS:
        log(f"FAIL, GATE_STAGE must be one of {' '.join(NETLISTS)}")
        return 1
    log(f"{STAGE} netlists of {' '.join(units)} from {flow_build}")
    if not os.path.isdir(CELL_DIR):
        log("FAIL, set FLOW_HOME to the OpenROAD flow directory")
        return 1
    models = gate_models(os.path.join(build, "gate_sim", "models"))
    if not models:
        log(f"FAIL, a flop model in {CELL_DIR} has no output buffer to delay")
        return 1
    results = {unit: check_unit(unit, build, flow_build, models) for unit in units}
    passed = sum(results.values())
    log(f"{passed} passed, {len(results) - passed} failed of {len(results)}")
    for unit, result in results.items():
        log(f"  {unit} {'PASS' if result else 'FAIL'}")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
