#!/usr/bin/env python3
import argparse
import hashlib
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
UNITS = ["ctl", "fetch", "cond", "gram", "chol", "solve", "comb", "tpd", "demap", "wr"]
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "result"]

# Fixed fault operators, tried in this order on the drawn line.
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    ("(!", "(!!"),
    (" & ", " | "),
    (" | ", " & "),
    (">>", "<<"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|else)\b|state|valid|ready|count|ptr|pending|busy|done|abort|clear|last|"
    r"first|fire|full|empty|credit|seq|idle|req|ack|grant|tail|head|commit|release")

# Tests that catch a fault in each unit's lines; the unit's own bench where it has one.
UNIT_TEST = {
    "fetch": "fetch_unit_small",
    "wr": "wr_unit_small",
    "gram": "wpath_unit_small",
    "chol": "wpath_unit_small",
    "solve": "wpath_unit_small",
    "tpd": "tpd_unit_small",
    "cond": "top_fault_scenario",
}
TOP_TEST = "top_mu_mix"


def candidate_lines():
    control, data = [], []
    for unit in UNITS:
        folder = os.path.join(ROOT, "rtl", unit)
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".v"):
                continue
            path = os.path.join("rtl", unit, name)
            with open(os.path.join(ROOT, path)) as handle:
                for number, text in enumerate(handle, 1):
                    code = text.split("//", 1)[0]
                    stripped = code.strip()
                    if not stripped or stripped.startswith(("input", "output", "`", "localparam",
                                                            "parameter", "/*", "module", "reg ",
                                                            "wire [", "integer", "genvar")):
                        continue
                    if not any(old in code for old, _ in OPERATORS):
                        continue
                    # loop headers and reset branches give hangs or trivial kills
                    if re.search(r"\bfor\s*\(", code) or re.search(r"if \(!rst_n\)", code):
                        continue
                    entry = f"{path}:{number}"
                    (control if CONTROL_WORDS.search(code) else data).append((unit, entry))
    return control, data


def mutate(text):
    code, sep, comment = text.partition("//")
    for old, new in OPERATORS:
        if old in code:
            return code.replace(old, new, 1) + sep + comment
    return None


def random_source():
    path = os.path.join(ROOT, "build", "mutants", "random_source")
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "wb") as handle:
        block = b"cantaloupe-mimo mutants"
        for _ in range(16384):
            block = hashlib.sha256(block).digest()
            handle.write(block)
    return path


def shuf(items, count, source):
    text = "\n".join(items) + "\n"
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"], input=text,
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line.rstrip("\n") for line in handle if line.strip() and not line.startswith("#")]
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:]]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    args = parser.parse_args()

    rows = read_table()
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    control, data = candidate_lines()
    units = {entry: unit for unit, entry in control + data}
    source = random_source()
    drawn = []
    for pool, count, kind in ((control, args.control, "control"), (data, args.data, "data")):
        entries = [entry for _, entry in pool if entry not in taken]
        drawn += [(entry, kind) for entry in shuf(entries, count, source)]

    # numbers of rows that left the table are not given out again
    next_id = max([int(row["id"][1:]) for row in rows], default=0) + 1
    for entry, kind in drawn:
        path, number = entry.rsplit(":", 1)
        with open(os.path.join(ROOT, path)) as handle:
            text = handle.read().splitlines()[int(number) - 1]
        new = mutate(text)
        unit = units[entry]
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": path, "line": number,
                     "class": kind, "old": text.strip(), "new": new.strip(),
                     "test": UNIT_TEST.get(unit, TOP_TEST), "result": "not run"})
        next_id += 1

    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: one-line faults applied to a copy of the RTL, never to the product.\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row.get(column, "not run") for column in COLUMNS) + "\n")
    print(f"{len(drawn)} rows added, {len(rows)} in the table")
    return 0


if __name__ == "__main__":
    sys.exit(main())
