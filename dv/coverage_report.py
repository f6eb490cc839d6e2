#!/usr/bin/env python3
"""Line and branch coverage of the RTL from a merged Verilator coverage file"""

import argparse
import re
import sys
from collections import defaultdict

# Point fields: 'f' file, 'l' line, 'n' column, 't' type, 'o' arm
FIELD = re.compile("\x01([^\x02]+)\x02([^\x01]*)")
TYPES = ("line", "branch")
COVER_LINE = re.compile(r"^cover (\S+): (\d+)$")
LAST_BEAT_LINE = re.compile(r"^restarts presented with a last beat: (\d+)$")


def read_points(path):
    # Sum every point over hierarchies, so one source point counts once
    points = defaultdict(int)
    user = defaultdict(int)
    with open(path, encoding="latin-1") as data:
        for number, text in enumerate(data, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"C '(.*)' (\d+)\s*$", text)
            if not match:
                sys.exit(f"coverage: unparsed line {number} of {path}")
            fields = dict(FIELD.findall(match.group(1)))
            if fields.get("t") == "user":
                user[fields["f"], int(fields["l"]), fields.get("page", "")] += int(match.group(2))
                continue
            if fields.get("t") not in TYPES:
                continue
            key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields.get("o", ""))
            points[key] += int(match.group(2))
    return points, user


def lines_of(name, where, number, sources):
    # Turn N, N-M, /REGEX/ or function:NAME into the set of lines it names
    if name not in sources:
        try:
            with open(name) as text:
                sources[name] = text.read().split("\n")
        except OSError:
            sys.exit(f"coverage: waiver line {number} names {name}, which cannot be read")
    text = sources[name]
    if where.startswith("/") and where.endswith("/") and len(where) > 2:
        pattern = re.compile(where[1:-1])
        return {index for index, line in enumerate(text, 1) if pattern.search(line)}
    if where.startswith("function:"):
        found = set()
        inside = False
        for index, line in enumerate(text, 1):
            if re.search(rf"\bfunction\b.*\b{re.escape(where[9:])}\b", line):
                inside = True
            if inside:
                found.add(index)
                if re.search(r"\bendfunction\b", line):
                    inside = False
        return found
    first, _, last = where.partition("-")
    if not first.isdigit() or (last and not last.isdigit()):
        sys.exit(f"coverage: waiver line {number} has no line range, /pattern/ or function:NAME")
    return set(range(int(first), int(last or first) + 1))


def read_waivers(path):
    waivers = []
    sources = {}
    with open(path) as text:
        for number, line in enumerate(text, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 3)
            if len(parts) < 4 or parts[2] not in TYPES + ("all",):
                sys.exit(f"coverage: waiver line {number} needs FILE WHERE TYPE REASON")
            waivers.append({"file": parts[0], "lines": lines_of(parts[0], parts[1], number, sources),
                            "where": parts[1], "type": parts[2], "reason": parts[3], "number": number,
                            "used": 0})
    return waivers


def waived(key, waivers):
    for waiver in waivers:
        if key[0] == waiver["file"] and key[1] in waiver["lines"] and waiver["type"] in ("all", key[3]):
            waiver["used"] += 1
            return True
    return False


def plan_points(path):
    # Names in the first column of the plan's table headed "Cover point"
    names = []
    with open(path) as text:
        lines = text.read().split("\n")
    for index, line in enumerate(lines):
        if not line.startswith("Cover point "):
            continue
        rule = lines[index + 1] if index + 1 < len(lines) else ""
        for row in lines[index + 2:]:
            if row.startswith("=") and row.strip() == rule.strip():
                break
            if row and not row[0].isspace():
                names.append(row.split()[0])
    if not names:
        sys.exit(f"coverage: no cover point table in {path}")
    return names


def suite_points(path):
    # Cover points that the top-level suite counted, with their counts
    counts = {}
    with open(path) as text:
        for line in text:
            match = COVER_LINE.match(line.strip())
            if match:
                counts[match.group(1)] = int(match.group(2))
            match = LAST_BEAT_LINE.match(line.strip())
            if match:
                counts["restart_on_last_beat"] = int(match.group(1))
    return counts


def ranges(lines):
    # Merge uncovered lines that lie within three lines of each other
    groups = []
    for line in sorted(set(lines)):
        if groups and line - groups[-1][1] <= 3:
            groups[-1][1] = line
            groups[-1][2] += 1
        else:
            groups.append([line, line, 1])
    return groups


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--files", required=True, help="RTL file list")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--uncovered", help="write the uncovered points here")
    parser.add_argument("--plan", required=True, help="test plan with the cover point table")
    parser.add_argument("--suite-log", required=True, help="log of the top-level suite")
    args = parser.parse_args()

    # Read the design files, the points and the waivers
    with open(args.files) as text:
        rtl = [line.strip() for line in text if re.match(r"rtl/\S+\.v$", line.strip())]
    points, user = read_points(args.data)
    waivers = read_waivers(args.waivers)

    # Count each file, waived points apart
    hit = defaultdict(int)
    total = defaultdict(int)
    missing = defaultdict(list)
    waived_count = 0
    for key, count in points.items():
        if key[0] not in rtl:
            continue
        if waived(key, waivers):
            waived_count += 1
            continue
        total[key[0], key[3]] += 1
        if count > 0:
            hit[key[0], key[3]] += 1
        else:
            missing[key[0]].append(key)

    # Refuse a stale waiver and a design file with no points
    status = 0
    for waiver in waivers:
        if not waiver["used"]:
            print(f"coverage: waiver line {waiver['number']} matches no point ({waiver['file']} {waiver['where']})")
            status = 1
    # A file with procedural blocks and no points was not run by any coverage build
    unmeasured = []
    for name in rtl:
        if total[name, "line"] or total[name, "branch"] or any(key[0] == name for key in points):
            continue
        with open(name) as text:
            procedural = re.search(r"\b(always|initial)\b", re.sub(r"//.*", "", text.read()))
        if procedural:
            print(f"coverage: {name} has procedural blocks but no point, so no coverage build runs it")
            unmeasured.append(name)
            status = 1
        else:
            print(f"note: {name} has no line or branch point (continuous assignments only)")

    # Print the table
    print(f"{'file':28} {'line':>17} {'branch':>17}")
    for name in rtl:
        cells = []
        for kind in TYPES:
            if name in unmeasured:
                cells.append("not measured")
            elif not total[name, kind]:
                cells.append("no points")
            else:
                cells.append(f"{percent(hit[name, kind], total[name, kind]):6.1f}% {hit[name, kind]:4}/{total[name, kind]:<4}")
        print(f"{name:28} {cells[0]:>17} {cells[1]:>17}")
    sums = {}
    cells = []
    for kind in TYPES:
        hits = sum(hit[name, kind] for name in rtl)
        points_of_kind = sum(total[name, kind] for name in rtl)
        sums[kind] = percent(hits, points_of_kind)
        cells.append(f"{sums[kind]:6.1f}% {hits:4}/{points_of_kind:<4}")
    print(f"{'total':28} {cells[0]:>17} {cells[1]:>17}")
    print(f"{waived_count} points waived by {len(waivers)} waivers")

    # List the uncovered points by file and line range
    if args.uncovered:
        with open(args.uncovered, "w") as out:
            for name in rtl:
                for first, last, count in sorted(ranges(key[1] for key in missing[name]), key=lambda group: -group[2]):
                    kinds = sorted({key[3] + ":" + key[4] for key in missing[name] if first <= key[1] <= last})
                    out.write(f"{name}:{first}-{last} {count} lines {' '.join(kinds)}\n")
        print(f"uncovered points listed in {args.uncovered}")

    # Cover points of the test plan, each counted by the top-level suite
    counts = suite_points(args.suite_log)
    print(f"{'cover point':28} {'count':>8}")
    for name in plan_points(args.plan):
        if name not in counts:
            print(f"coverage: cover point {name} of the test plan is not counted by the suite")
            status = 1
        elif counts[name] == 0:
            print(f"coverage: cover point {name} of the test plan was never reached")
            status = 1
    planned = plan_points(args.plan)
    for name in sorted(counts):
        print(f"{name:28} {counts[name]:8}")
        if counts[name] == 0 and name not in planned:
            print(f"coverage: cover point {name} was never reached")
            status = 1

    # Cover properties of the checkers, reported only
    reached = sum(1 for count in user.values() if count)
    print(f"checker cover properties: {reached} of {len(user)} reached")
    for (name, line, page), count in sorted(user.items()):
        if not count:
            print(f"  not reached: {name}:{line}")

    # Check the target
    for kind in TYPES:
        if sums[kind] < args.target:
            print(f"coverage: {kind} coverage {sums[kind]:.1f}% is below the {args.target:.0f}% target")
            status = 1
    print("coverage target met" if status == 0 else "coverage check FAILED")
    return status


if __name__ == "__main__":
    sys.exit(main())
