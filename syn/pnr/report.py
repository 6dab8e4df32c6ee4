#!/usr/bin/env python3
"""Layout results per unit, read from the flow's reports."""
import json
import os
import re
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
SIGNOFF = re.compile(r"^signoff: (.*)$")


class ReportError(Exception):
    pass


def read_signoff(path):
    """Return the figures of the sign-off report as a dictionary."""
    if not os.path.isfile(path):
        raise ReportError(f"missing {os.path.basename(path)}")
    figures = {}
    with open(path) as report:
        for line in report:
            match = SIGNOFF.match(line.strip())
            if not match:
                raise ReportError(f"unparsed line in {os.path.basename(path)}: {line.strip()}")
            words = match.group(1).split()
            if words[0] in ("WC", "BC"):
                prefix = f"{words[0]}_{words[1]}_"
                words = words[2:]
            else:
                prefix = ""
            if len(words) % 2:
                raise ReportError(f"unparsed line in {os.path.basename(path)}: {line.strip()}")
            for key, value in zip(words[0::2], words[1::2]):
                figures[prefix + key] = float(value)
    needed = ["WC_max_worst_slack", "WC_max_tns", "WC_min_worst_slack", "BC_max_worst_slack",
              "BC_min_worst_slack", "BC_min_tns", "cells",
              "cell_area", "core_area", "unrouted_nets"]
    for corner in ("WC", "BC"):
        needed += [f"{corner}_clock_flop_pins", f"{corner}_clock_flop_min", f"{corner}_clock_flop_max",
                   f"{corner}_clock_macro_pins"]
        if figures.get(f"{corner}_clock_macro_pins"):
            needed += [f"{corner}_clock_macro_min", f"{corner}_clock_macro_max"]
    for key in needed:
        if key not in figures:
            raise ReportError(f"{key} not in {os.path.basename(path)}")
    return figures


def clock_line(figures):
    """Return the clock arrivals at flop and macro clock pins of both corners."""
    parts = []
    for corner in ("WC", "BC"):
        part = (f"{corner} flop {figures[f'{corner}_clock_flop_min']:.1f} "
                f"{figures[f'{corner}_clock_flop_max']:.1f}")
        if figures[f"{corner}_clock_macro_pins"]:
            part += (f" macro {figures[f'{corner}_clock_macro_min']:.1f} "
                     f"{figures[f'{corner}_clock_macro_max']:.1f}")
        else:
            part += " macro none"
        parts.append(part)
    return "clock (ps)  " + "  ".join(parts)


def read_power(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing {os.path.basename(path)}")
    with open(path) as report:
        try:
            power = json.load(report)
        except json.JSONDecodeError as error:
            raise ReportError(f"unparsed power report: {error}") from error
    try:
        return float(power["Total"]["total"])
    except (KeyError, TypeError, ValueError) as error:
        raise ReportError(f"no total in the power report: {error}") from error


def read_drc(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing {os.path.basename(path)}")
    with open(path) as metrics:
        route = json.load(metrics)
    if "detailedroute__route__drc_errors" not in route:
        raise ReportError("no DRC count in the route metrics")
    return int(route["detailedroute__route__drc_errors"])


def unit_figures(build, unit):
    work = os.path.join(build, unit)
    status = os.path.join(work, "flow.status")
    if not os.path.isfile(status):
        raise ReportError("flow not finished" if os.path.isdir(work) else "flow not run")
    with open(status) as handle:
        words = handle.read().split()
    if not words or words[0] != "0":
        raise ReportError(f"flow failed (exit {words[0] if words else '?'})")
    reports = os.path.join(work, "reports", "asap7", unit, "base")
    logs = os.path.join(work, "logs", "asap7", unit, "base")
    figures = read_signoff(os.path.join(reports, "6_signoff.rpt"))
    figures["power"] = read_power(os.path.join(reports, "6_power_wc.json"))
    figures["drc"] = read_drc(os.path.join(logs, "5_2_route.json"))
    figures["minutes"] = int(words[1]) / 60 if len(words) > 1 else 0
    return figures


def main():
    build = os.path.abspath(sys.argv[1]) if len(sys.argv) > 1 else os.path.join(ROOT, "build", "pnr")
    units = sys.argv[2:]
    if not units:
        print("pnr-report: no units given")
        return 1
    header = (f"{'unit':<16}{'WC WNS':>9}{'WC TNS':>10}{'BC hold':>9}{'others':>8}{'cells':>8}"
              f"{'core um2':>10}{'util':>7}{'power mW':>10}{'DRC':>6}{'open':>6}{'min':>5}  sign-off")
    print(header)
    failed = 0
    for unit in units:
        try:
            figures = unit_figures(build, unit)
        except (ReportError, OSError, ValueError) as error:
            print(f"{unit:<16}FAILED, {error}")
            failed += 1
            continue
        slacks = [figures[f"{corner}_{check}_worst_slack"] for corner in ("WC", "BC")
                  for check in ("max", "min")]
        met = min(slacks) >= 0 and figures["drc"] == 0 and figures["unrouted_nets"] == 0
        utilization = 100 * figures["cell_area"] / figures["core_area"]
        print(f"{unit:<16}{figures['WC_max_worst_slack']:>9.1f}{figures['WC_max_tns']:>10.1f}"
              f"{figures['BC_min_worst_slack']:>9.1f}{min(slacks[1:3]):>8.1f}{int(figures['cells']):>8}"
              f"{figures['core_area']:>10.0f}{utilization:>6.1f}%{1000 * figures['power']:>10.2f}"
              f"{figures['drc']:>6}{int(figures['unrouted_nets']):>6}{figures['minutes']:>5.0f}"
              f"  {'met' if met else 'MISSED'}")
        print(f"{'':<16}{clock_line(figures)}")
        if not met:
            failed += 1
    print(f"pnr-report: {len(units) - failed} of {len(units)} units meet sign-off")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
