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


def slacks(path, sections, name):
    if name not in sections:
        raise ReportError(f"{path}: no section '{name}'")
    found = []
    for number, line in sections[name]:
        if not line.strip() or SKIPPED.match(line) or line == "No paths found.":
            continue
        match = ENDPOINT.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        found.append(float(match.group(3)))
    return found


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

    metrics = json.loads(route.read_text())
    if "detailedroute__route__drc_errors" not in metrics:
        raise ReportError(f"{route}: no DRC count")
    figures["drc"] = int(metrics["detailedroute__route__drc_errors"])
    return figures


def passes(figures):
    timing = all(figures[f"{corner} {check} worst"] >= 0 for corner in CORNERS for check in CHECKS)
    return timing and figures["drc"] == 0 and figures["routed_nets"] == figures["signal_nets"]


def main():
    if len(sys.argv) < 3:
        print("usage: pnr_report.py UNIT_FOLDER UNIT...", file=sys.stderr)
        return 2
    out = Path(sys.argv[1])
    units = sys.argv[2:]
    header = ("unit", "area um2", "util %", "cells", "routed/nets", "DRC")
    timing_header = tuple(f"{corner} {check} worst/tns" for corner in CORNERS for check in CHECKS)
    print("%-14s %10s %6s %8s %15s %4s" % header + "".join(" %20s" % name for name in timing_header) + "  result")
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
        verdict = "pass" if passes(figures) else "FAIL"
        if verdict != "pass":
            status = 1
        print(line + "  " + verdict)
    print("worst slack and total negative slack in ps, per corner and check")
    return status


if __name__ == "__main__":
    sys.exit(main())
