#!/usr/bin/env python3
import argparse
import concurrent.futures
import glob
import os
import shlex
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
SUMMARY_MARK = "SUMMARY "
TB_DEFAULTS = {"LAYERS": "16", "ANTENNAS": "64", "PRBS": "273", "ALLOCS": "24"}
PASS_MARK = "TEST PASSED"


def case_params(path):
    with open(path) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if words and words[0] == "P":
                return " ".join(words[1:])
    return ""


def listed_cases(list_path):
    """Top-level lines of the regression list as (name, case file, scenario, seed, size)."""
    cases = []
    with open(list_path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = shlex.split(line)
            if len(fields) < 4:
                raise SystemExit(f"{list_path}:{number}: cannot parse '{line}'")
            if fields[2] != "sim" or len(fields) < 5 or fields[4] != "tb_top":
                continue
            case_file, scenario, seed = None, None, "1"
            size = dict(TB_DEFAULTS)
            for word in fields[5:]:
                if word.startswith("-G") and "=" in word:
                    key, value = word[2:].split("=", 1)
                    size[key] = value
                elif word.startswith("+case="):
                    case_file = word[6:].replace("${CM_ROOT}", ROOT)
                elif word.startswith("gen="):
                    scenario = word[4:]
                elif word.startswith("seed="):
                    seed = word[5:]
            if not case_file and not scenario:
                raise SystemExit(f"{list_path}:{number}: top-level line without +case= or gen=")
            size = " ".join(size[key] for key in ("LAYERS", "ANTENNAS", "PRBS", "ALLOCS"))
            cases.append((fields[0], case_file, scenario, seed, size))
    return cases


def collect(args):
    cases = listed_cases(os.path.join(ROOT, "dv", "tests.list"))
    files = {os.path.realpath(c[1]) for c in cases if c[1]}
    scenarios = {c[2] for c in cases if c[2]}

    # hand-written cases and small-size scenarios that the list does not name yet
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "tests", "cases", "*.txt"))):
        if os.path.realpath(path) not in files:
            name = "top_" + os.path.splitext(os.path.basename(path))[0]
            cases.append((name, path, None, "1", case_params(path)))
    for scenario in args.scenarios.split():
        if scenario not in scenarios:
            cases.append(("top_" + scenario, None, scenario, "1", args.params))
    return cases


def point_key(key):
    """A coverage point without its page, which names the parameters of its module."""
    fields = key.split("\x01")
    return "\x01".join(field for field in fields if not field.startswith("page\x02"))


def add_hits(merged, extra):
    """Add the hits of another build's coverage file to the points of this build that have
    the same file, line, column, kind and instance. Points of the other build that this
    build does not have are dropped, so they cannot change what is counted."""
    hits = {}
    with open(extra, errors="surrogateescape") as handle:
        for line in handle:
            if line.startswith("C '"):
                key, count = line.rsplit("' ", 1)
                hits[point_key(key[3:])] = hits.get(point_key(key[3:]), 0) + int(count)
    lines, added = [], 0
    with open(merged, errors="surrogateescape") as handle:
        for line in handle:
            if line.startswith("C '"):
                key, count = line.rsplit("' ", 1)
                extra_count = hits.get(point_key(key[3:]), 0)
                if extra_count:
                    added += 1
                    line = f"{key}' {int(count) + extra_count}\n"
            lines.append(line)
    with open(merged, "w", errors="surrogateescape") as handle:
        handle.writelines(lines)
    return added


def run_case(case, args):
    name, case_file, scenario, seed, size = case
    work = os.path.join(args.out, name)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    log_path = os.path.join(work, "run.log")
    if size != args.params:
        with open(log_path, "w") as handle:
            handle.write(f"listed for P {size}, build runs P {args.params}\n")
        return name, "other size", 0.0
    env = dict(os.environ, CM_ROOT=ROOT, CM_WORK=work)
    log = ""

    if scenario:
        case_file = os.path.join(work, "case.txt")
        gen = subprocess.run([sys.executable, os.path.join(ROOT, "dv", "model", "gen_case.py"),
                              scenario, "--out", case_file], cwd=work, env=env,
                             stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        log += gen.stdout
        if gen.returncode != 0:
            with open(log_path, "w") as handle:
                handle.write(log + "\ncase generation failed\n")
            return name, "generation failed", 0.0

    if case_params(case_file) != args.params:
        with open(log_path, "w") as handle:
            handle.write(log + f"case is for P {case_params(case_file)}, build runs P {args.params}\n")
        return name, "other size", 0.0

    coverage = os.path.join(work, "coverage.dat")
    # A failed assertion must not end the run, so that the run still writes its coverage.
    command = [args.binary, "+case=" + case_file, "+verilator+seed+" + seed,
               "+verilator+error+limit+100000", "+verilator+coverage+file+" + coverage]
    start = time.time()
    try:
        result = subprocess.run(command, cwd=work, env=env, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, timeout=args.timeout, text=True,
                                errors="replace")
        output = result.stdout
    except subprocess.TimeoutExpired as error:
        output = error.stdout.decode(errors="replace") if isinstance(error.stdout, bytes) else (error.stdout or "")
        output += f"\nwall-clock limit of {args.timeout} s reached\n"
    seconds = time.time() - start
    with open(log_path, "w") as handle:
        handle.write(log + " ".join(shlex.quote(word) for word in command) + "\n" + output)

    if SUMMARY_MARK not in output or not os.path.isfile(coverage) or os.path.getsize(coverage) == 0:
        return name, "incomplete", seconds
    return name, "passed" if PASS_MARK in output else "failed", seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--binary", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--params", default="4 8 6 24")
    parser.add_argument("--scenarios", default="")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--only", nargs="*", default=[])
    parser.add_argument("--add", help="coverage file of another build whose hits are added to matching points")
    args = parser.parse_args()
    args.out = os.path.abspath(args.out)
    args.binary = os.path.abspath(args.binary)

    cases = collect(args)
    if args.only:
        cases = [c for c in cases if any(word in c[0] for word in args.only)]
    if not cases:
        raise SystemExit("no top-level case to run")
    os.makedirs(args.out, exist_ok=True)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_case, case, args) for case in cases]
        for future in concurrent.futures.as_completed(futures):
            name, status, seconds = future.result()
            print(f"{name:32s} {status:18s} {seconds:7.1f} s", flush=True)
            results.append((name, status))

    # merge every finished run
    finished = sorted(name for name, status in results if status in ("passed", "failed"))
    merged = os.path.join(args.out, "merged.dat")
    merged_info = os.path.join(args.out, "merged.info")
    for path in (merged, merged_info):
        if os.path.exists(path):
            os.remove(path)
    if not finished:
        print("no run at the coverage size finished")
        return 1
    inputs = [os.path.join(args.out, name, "coverage.dat") for name in finished]
    subprocess.run(["verilator_coverage", "--write", merged] + inputs, check=True)
    if args.add:
        if not os.path.isfile(args.add):
            print(f"coverage file {args.add} is missing")
            return 1
        print(f"{add_hits(merged, args.add)} points also hit in {os.path.relpath(args.add, args.out)}")
    subprocess.run(["verilator_coverage", "--write-info", merged_info, merged], check=True)

    skipped = sorted(name for name, status in results if status == "other size")
    broken = sorted(name for name, status in results if status in ("incomplete", "generation failed"))
    failing = sorted(name for name, status in results if status == "failed")
    print(f"{len(finished)} runs merged, {len(failing)} of them failing their checks")
    if skipped:
        print("left out, not at the coverage size: " + " ".join(skipped))
    if broken:
        print("runs that did not finish: " + " ".join(broken))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
