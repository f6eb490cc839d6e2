#!/usr/bin/env python3
"""Layout results per unit."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
DESIGN_KEYS = ("cells", "area_um2", "utilization_percent", "signal_nets", "routed_nets")
ENDPOINT = re.compile(r"^\S.*?\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+) \((MET|VIOLATED)\)$")
SKIPPED = re.compile(r"^((max|min)_delay/(setup|hold) group \S+|\s+Required Actual|Endpoint\s+Delay\s+Delay\s+Slack|-+)$")

# Output hold margin of the constraints (ps)
# An output hold check must require the data to stay until this long after the
# clock edge, so its required time is at least the margin.
OUTPUT_HOLD_MARGIN = 50.0
ROUNDING = 0.05


class ReportError(Exception):
    pass


def read_sections(path):
    sections = {}
    name = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("== "):
            name = line[3:]
            sections[name] = []
        elif name is None:
            raise ReportError(f"{path}:{number}: line before the first section")
        else:
            sections[name].append((number, line))
    if "end" not in sections:
        raise ReportError(f"{path}: no end section, so the report was cut off")
    return sections


def endpoints(path, sections, name):
    if name not in sections:
        raise ReportError(f"{path}: no section '{name}'")
    found = []
    for number, line in sections[name]:
        if not line.strip() or SKIPPED.match(line) or line == "No paths found.":
            continue
        match = ENDPOINT.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        found.append(tuple(float(match.group(index)) for index in (1, 2, 3)))
    return found


def slacks(path, sections, name):
    return [slack for _, _, slack in endpoints(path, sections, name)]


def unit_figures(out, unit):
    flow = out / unit / "flow"
    corners = flow / "reports" / "asap7" / unit / "base" / "6_corners.rpt"
    route = flow / "logs" / "asap7" / unit / "base" / "5_2_route.json"
    for path in (corners, route):
        if not path.is_file():
            raise ReportError(f"{unit}: missing {path}")
    sections = read_sections(corners)

    figures = {}
    if "design" not in sections:
        raise ReportError(f"{corners}: no section 'design'")
    for number, line in sections["design"]:
        words = line.split()
        if len(words) != 2 or words[0] not in DESIGN_KEYS:
            raise ReportError(f"{corners}:{number}: unparsed line: {line}")
        figures[words[0]] = float(words[1])
    for key in DESIGN_KEYS:
        if key not in figures:
            raise ReportError(f"{corners}: no {key} line")

    for corner in CORNERS:
        for check in CHECKS:
            worst = slacks(corners, sections, f"{corner} {check} worst")
            failing = slacks(corners, sections, f"{corner} {check} failing")
            if len(worst) != 1:
                raise ReportError(f"{corners}: {corner} {check} worst has {len(worst)} endpoints")
            if any(slack >= 0 for slack in failing):
                raise ReportError(f"{corners}: {corner} {check} failing lists a met endpoint")
            figures[f"{corner} {check} worst"] = worst[0]
            figures[f"{corner} {check} tns"] = sum(failing)
        output_hold = endpoints(corners, sections, f"{corner} hold output")
        if len(output_hold) != 1:
            raise ReportError(f"{corners}: {corner} hold output has {len(output_hold)} endpoints")
        figures[f"{corner} output hold required"] = output_hold[0][0]

    metrics = json.loads(route.read_text())
    if "detailedroute__route__drc_errors" not in metrics:
        raise ReportError(f"{route}: no DRC count")
    figures["drc"] = int(metrics["detailedroute__route__drc_errors"])
    return figures


def faults(figures):
    found = []
    for corner in CORNERS:
        for check in CHECKS:
            if figures[f"{corner} {check} worst"] < 0:
                found.append(f"{corner} {check} slack negative")
        required = figures[f"{corner} output hold required"]
        if required < OUTPUT_HOLD_MARGIN - ROUNDING:
            found.append(f"{corner} output hold required time {required:.1f} ps, short of the {OUTPUT_HOLD_MARGIN:.0f} ps margin")
    if figures["drc"] != 0:
        found.append("router DRC violations")
    if figures["routed_nets"] != figures["signal_nets"]:
        found.append("unrouted nets")
    return found


def main():
    if len(sys.argv) < 3:
        print("usage: pnr_report.py UNIT_FOLDER UNIT...", file=sys.stderr)
        return 2
    out = Path(sys.argv[1])
    units = sys.argv[2:]
    header = ("unit", "area um2", "util %", "cells", "routed/nets", "DRC")
    timing_header = tuple(f"{corner} {check} worst/tns" for corner in CORNERS for check in CHECKS)
    print("%-14s %10s %6s %8s %15s %4s" % header + "".join(" %20s" % name for name in timing_header)
          + " %17s" % "out hold req WC/BC" + "  result")
    status = 0
    for unit in units:
        try:
            figures = unit_figures(out, unit)
        except (ReportError, OSError, ValueError) as error:
            print(f"{unit:14s} report error: {error}")
            status = 1
            continue
        nets = "%d/%d" % (figures["routed_nets"], figures["signal_nets"])
        line = "%-14s %10.1f %6.1f %8d %15s %4d" % (
            unit, figures["area_um2"], figures["utilization_percent"], figures["cells"], nets, figures["drc"])
        for corner in CORNERS:
            for check in CHECKS:
                line += " %20s" % ("%.1f/%.1f" % (figures[f"{corner} {check} worst"], figures[f"{corner} {check} tns"]))
        line += " %18s" % "/".join("%.1f" % figures[f"{corner} output hold required"] for corner in CORNERS)
        found = faults(figures)
        if found:
            status = 1
            print(line + "  FAIL (" + ", ".join(found) + ")")
        else:
            print(line + "  pass")
    print("worst slack and total negative slack in ps, per corner and check")
    print("out hold req: required time of the worst output hold path in ps after the clock edge")
    return status


if __name__ == "__main__":
    sys.exit(main())
