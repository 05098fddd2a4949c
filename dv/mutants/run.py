#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waived.tsv")
PROVE = os.path.join(ROOT, "formal", "eqy", "prove.py")


def read_rows(path, columns=None):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle if line.strip() and not line.startswith("#")]
    names = columns or lines[0].split("\t")
    body = lines if columns else lines[1:]
    return [dict(zip(names, line.split("\t"))) for line in body]


def apply_fault(copy, row):
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"]) - 1
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return False
    index = number if number in matches else min(matches, key=lambda i: abs(i - number))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def run_row(row, args):
    copy = os.path.join(ROOT, "build", "mutants", row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for folder in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(copy, folder),
                        ignore=shutil.ignore_patterns("__pycache__"))
    if not apply_fault(copy, row):
        return row, "gone", ""

    # An equivalent row is checked by its proof, which compares the product RTL with the copy.
    if row.get("result") == "equivalent":
        proof = subprocess.run([sys.executable, PROVE, "--gate", copy, "--work",
                                os.path.join(copy, "eqy"), row["test"]],
                               capture_output=True, text=True)
        return row, ("equivalent" if proof.returncode == 0 else "unproved"), proof.stdout[-400:]

    env = dict(os.environ, CM_ROOT=copy)
    build = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-f",
                            os.path.join(copy, "rtl", "cm_top.f"), "--top-module", "cm_top"],
                           env=env, capture_output=True, text=True)
    if build.returncode != 0:
        return row, "no-build", build.stderr[-400:]
    test_list = os.path.join(copy, "dv", "tests.list")
    for extra in args.list:
        with open(extra) as source, open(test_list, "a") as target:
            target.write("\n" + source.read())
    test = subprocess.run([sys.executable, os.path.join(copy, "dv", "run_tests.py"),
                           "--list", test_list, "--sim", args.sim, "--sim-flags", args.sim_flags,
                           "--random-state", args.random_state, "--sim-seed", args.sim_seed,
                           "--jobs", "1", "--exact", row["test"]],
                          env=env, capture_output=True, text=True)
    out = test.stdout
    if "0 passed, 0 failed" in out or "no test selected" in out:
        return row, "no-test", out[-400:]
    if "wall-clock limit" in out:
        return row, "timeout", out[-400:]
    return row, ("killed" if test.returncode != 0 else "survived"), out[-400:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--sim-flags", default="")
    parser.add_argument("--random-state", default="")
    parser.add_argument("--sim-seed", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--units", default="", help="comma-separated units to run, all if empty")
    parser.add_argument("--list", action="append", default=[],
                        help="further test list whose lines are added to the copy's dv/tests.list")
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    rows = read_rows(TABLE)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units.split(",")]
    if not rows:
        print("no mutant selected")
        return 1
    waived = {row["id"] for row in read_rows(WAIVERS)}
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, status, tail in pool.map(lambda r: run_row(r, args), rows):
            print(f"{row['id']} {row['unit']:6s} {status:9s} {row['file']}:{row['line']} {row['test']}",
                  flush=True)
            if status not in ("killed", "equivalent") and tail:
                print("    " + tail.strip().replace("\n", "\n    "))
            results.append((row, status))

    # A row recorded as survived is a known survivor, listed in doc/known_issues.rst.
    killed = sum(1 for _, status in results if status == "killed")
    proved = sum(1 for _, status in results if status == "equivalent")
    missed = ("survived", "no-test", "timeout", "unproved")
    not_killed = [(row, status) for row, status in results
                  if status in missed and row["id"] not in waived]
    known = [row["id"] for row, status in not_killed
             if status == "survived" and row.get("result") == "survived"]
    bad = [row["id"] for row, _ in not_killed if row["id"] not in known]
    gone = [row["id"] for row, status in results if status in ("gone", "no-build")]
    excused = [row["id"] for row, status in results if status != "killed" and row["id"] in waived]
    print(f"known survivors (listed in doc/known_issues.rst): {' '.join(known) or 'none'}")
    print(f"waived (reasons in dv/mutants/waived.tsv): {' '.join(excused) or 'none'}")
    print(f"rows to drop (line gone or no build): {' '.join(gone) or 'none'}")
    print(f"{killed} killed, {proved} proved equivalent, {len(bad)} not killed ({' '.join(bad)})")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
