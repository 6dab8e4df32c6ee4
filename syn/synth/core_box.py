#!/usr/bin/env python3
"""Empty module with the ports of a unit netlist."""
import re
import sys

DECLARATION = re.compile(r"^\s*(input|output)\s+(\[\d+:\d+\]\s+)?(\\\S+|\w+)\s*;", re.M)


def main():
    source, target = sys.argv[1], sys.argv[2]
    text = open(source).read()
    header = re.search(r"^module (\w+)\((.*?)\);", text, re.M | re.S)
    if not header:
        sys.exit(f"core-box: no module in {source}")
    body = text[header.end():text.index("endmodule", header.end())]
    ports = DECLARATION.findall(body)
    if not ports:
        sys.exit(f"core-box: no ports in {source}")
    lines = [f"module {header.group(1)}({header.group(2)});"]
    lines += [f"  {direction} {width}{name} ;" for direction, width, name in ports]
    lines.append("endmodule")
    with open(target, "w") as output:
        output.write("\n".join(lines) + "\n")
    print(f"core-box: {header.group(1)} left empty with {len(ports)} ports")


if __name__ == "__main__":
    main()
