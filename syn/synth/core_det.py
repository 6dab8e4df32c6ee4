#!/usr/bin/env python3
"""Detector array netlist with its engines put back."""
import re
import sys
from collections import defaultdict

DECLARATION = re.compile(r"^\s*(input|output)\s+(\[\d+:\d+\]\s+)?(\\\S+|\w+)\s*;", re.M)


def main():
    source, target = sys.argv[1], sys.argv[2]
    kept = int(sys.argv[3]) if len(sys.argv) > 3 else 8
    text = open(source).read()

    # Rename the array module so that the wrapper takes its name
    text, count = re.subn(r"^module wp_det\(", "module wp_det_array(", text, flags=re.M)
    if count != 1:
        sys.exit(f"core-det: no module wp_det in {source}")
    body = text[text.index("module wp_det_array("):]
    body = body[:body.index("endmodule")]

    # Split the ports into the unit's own and the engine pins
    unit_ports = []
    engines = defaultdict(list)
    for direction, width, name in DECLARATION.findall(body):
        width = width.strip()
        plain = name.lstrip("\\")
        if "." in plain:
            engine, pin = plain.rsplit(".", 1)
            engines[engine].append((direction, width, plain, pin))
        else:
            unit_ports.append((direction, width, name))
    if len(engines) != 8 or not unit_ports:
        sys.exit(f"core-det: found {len(engines)} engines and {len(unit_ports)} unit ports")
    print(f"core-det: {len(unit_ports)} unit ports, {len(engines)} engines of "
          f"{len(next(iter(engines.values())))} pins")

    # Write the wrapper, with every net named as the port it meets
    lines = ["module wp_det(" + ", ".join(name + " " for _, _, name in unit_ports) + ");"]
    lines += [f"  {direction} {width} {name} ;" for direction, width, name in unit_ports]
    lines += [f"  wire {width} \\{plain} ;" for pins in engines.values() for _, width, plain, _ in pins]
    names = [name for _, _, name in unit_ports]
    names += ["\\" + plain for pins in engines.values() for _, _, plain, _ in pins]
    lines.append("  wp_det_array u_array (")
    lines.append(",\n".join(f"    .{name} ({name} )" for name in names))
    lines.append("  );")
    for index, (engine, pins) in enumerate(sorted(engines.items())):
        instance = re.sub(r"\W+", "_", engine).strip("_")
        module = "wp_sova" if index < kept else "wp_sova_box"
        lines.append(f"  {module} {instance} (")
        lines.append(",\n".join(f"    .{pin}(\\{plain} )" for _, _, plain, pin in pins))
        lines.append("  );")
    lines.append("endmodule")

    # Leave the engines past the kept count empty, so that a machine with less
    # memory can time the core with fewer engine copies
    if kept < len(engines):
        pins = next(iter(engines.values()))
        turned = {"input": "output", "output": "input"}
        lines.append("module wp_sova_box(" + ", ".join(pin for _, _, _, pin in pins) + ");")
        lines += [f"  {turned[direction]} {width} {pin} ;" for direction, width, _, pin in pins]
        lines.append("endmodule")
        print(f"core-det: {kept} engines kept, {len(engines) - kept} left empty")
    with open(target, "w") as output:
        output.write(text)
        output.write("\n" + "\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
