#!/usr/bin/env python3
# Draw one-line RTL mutants
#
# Candidate lines are statements of the shipped RTL that hold an operator of
# the fixed list below. Control and data lines are drawn separately with shuf
# on a fixed random source, so a draw is repeatable. Rows are only appended to
# the table: an existing row is never drawn again.

import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"

# Unit of each RTL file and the test that must catch its mutants
UNITS = [
    ("af_ftq", "ftq"),
    ("af_icache", "icache"),
    ("af_decode", "decode"),
    ("af_rvc_expand", "decode"),
    ("af_fuse", "decode"),
    ("af_uop_queue", "uop_queue"),
    ("af_predecode", "predecode"),
    ("af_bpu_", "top"),
    ("af_bpu", "bpu_fetch"),
    ("af_btb", "top"),
    ("af_itt", "top"),
    ("af_tage", "tage"),
    ("af_ras", "ras"),
    ("af_fetch", "bpu_fetch"),
    ("af_regs", "top"),
    ("af_l0_btb", "l0"),
    ("af_uop_cache", "uop_cache"),
    ("af_uc_", "uop_cache"),
]
TESTS = {
    "ftq": "test-ftq",
    "icache": "test-icache",
    "decode": "test-decode",
    "uop_queue": "test-uq",
    "predecode": "test-predecode",
    "bpu_fetch": "test-bpu-fetch",
    "top": "top-test-default",
    "l0": "test-l0",
    "uop_cache": "test-uc",
    "tage": "test-tage",
    "ras": "test-ras",
}

# Fault operators, tried in this order on each drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" & ", " | "),
    (" | ", " & "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    (" < ", " >= "),
    (" >= ", " < "),
    (" > ", " <= "),
    ("~", ""),
]

CONTROL = re.compile(
    r"valid|ready|ptr|state|count|stall|flush|rs_|take|done|stop|first|tail|"
    r"head|busy|pend|restart|_ok|hold|wait|barred|expect|credit|full|empty")
DECLARATION = re.compile(
    r"^\s*(input|output|inout|wire|reg|localparam|parameter|integer|genvar|"
    r"function|module|`)")


def unit_of(name):
    for prefix, unit in UNITS:
        if name.startswith(prefix):
            return unit
    return None


def candidates():
    result = []
    for path in sorted((ROOT / "rtl").glob("af_*.v")):
        unit = unit_of(path.stem)
        if unit is None:
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//")[0]
            if not code.strip() or DECLARATION.match(code) and "=" not in code:
                continue
            if re.match(r"^\s*(localparam|parameter)\b", code):
                continue
            if code.strip().startswith(("for ", "for(")):
                continue
            for old, new in OPERATORS:
                if old in code and not (old == "==" and "!==" in code):
                    result.append((path.relative_to(ROOT).as_posix(), number,
                                   unit, old, new, text))
                    break
    return result


def shuffle(lines, count, salt):
    source = subprocess.run(["bash", "-c", f"yes {salt} | head -c 65536"],
                            capture_output=True, check=True).stdout
    seed_file = ROOT / "build/mutants/random_source"
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(source)
    out = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={seed_file}"],
        input="\n".join(lines) + "\n", capture_output=True, text=True,
        check=True).stdout
    return [line for line in out.splitlines() if line]


def main():
    count = int(sys.argv[1]) if len(sys.argv) > 1 else 30
    salt = sys.argv[2] if len(sys.argv) > 2 else "anoa"
    units = set(sys.argv[3].split(",")) if len(sys.argv) > 3 else None
    rows = TABLE.read_text().splitlines() if TABLE.exists() else []
    taken = {tuple(r.split("\t")[3:5]) for r in rows[1:]}
    pool = [c for c in candidates() if (c[0], str(c[1])) not in taken
            and (units is None or c[2] in units)]
    keyed = {f"{c[0]}:{c[1]}": c for c in pool}
    control = [k for k, c in keyed.items() if CONTROL.search(c[5])]
    data = [k for k, c in keyed.items() if not CONTROL.search(c[5])]
    drawn = shuffle(control, count // 2, salt) + \
        shuffle(data, count - count // 2, salt)

    # Append the rows
    if not rows:
        rows = ["id\tunit\tclass\tfile\tline\ttest\told\tnew"]
    next_id = max([int(r.split("\t")[0][1:]) for r in rows[1:]] + [0]) + 1
    for key in drawn:
        path, number, unit, old, new, text = keyed[key]
        kind = "control" if key in control else "data"
        mutated = text.replace(old, new, 1)
        rows.append("\t".join([f"M{next_id:02d}", unit, kind, path,
                               str(number), TESTS[unit], text.strip(),
                               mutated.strip()]))
        print(f"drew M{next_id:02d} {kind} {path}:{number}")
        next_id += 1
    TABLE.write_text("\n".join(rows) + "\n")


if __name__ == "__main__":
    main()
