#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
PASS_MARK = "TEST PASSED"


def parse_list(path, only, exact=False):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = shlex.split(line)
            if len(fields) < 4 or fields[1] not in ("must", "xfail") or fields[2] not in ("sim", "py"):
                raise SystemExit(f"{path}:{number}: cannot parse '{line}'")
            name, status, kind, spec = fields[0], fields[1], fields[2], fields[3:]
            if only and not any((word == name) if exact else (word in name) for word in only):
                continue
            tests.append((name, status, kind, spec))
    return tests


def run_one(test, sim, sim_flags, random_state, sim_seed, timeout, work_root, seed_override=None):
    name, status, kind, spec = test
    work = os.path.join(work_root, name)
    os.makedirs(work, exist_ok=True)
    log_path = os.path.join(work, "run.log")
    env = dict(os.environ, CM_ROOT=ROOT, CM_WORK=work)
    prelude = ""
    if kind == "sim":
        filelist, top, *extra = spec
        # gen=SCENARIO writes the case file with the Python generator first
        for word in [w for w in extra if w.startswith("gen=")]:
            case_path = os.path.join(work, "case.txt")
            gen = subprocess.run([sys.executable, os.path.join(ROOT, "dv", "model", "gen_case.py"),
                                  word[4:], "--out", case_path], cwd=work, env=env,
                                 stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
            prelude += gen.stdout
            if gen.returncode != 0:
                with open(log_path, "w") as handle:
                    handle.write(prelude + "\ncase generation failed\n")
                return name, status, False, 0.0, log_path
            extra = [w for w in extra if w != word] + ["+case=" + case_path]
        # seed=N and rand=MODULE select the seed and the module started from a random state
        seed = "1"
        for word in [w for w in extra if w.startswith("seed=")]:
            seed = word[5:]
        if seed_override is not None:
            seed = str(seed_override)
        for word in [w for w in extra if w.startswith("rand=")]:
            extra = extra + shlex.split(random_state.replace("{seed}", seed).replace("{module}", word[5:]))
        extra = [w for w in extra if not w.startswith(("seed=", "rand="))] + shlex.split(
            sim_seed.replace("{seed}", seed))
        extra = [word.replace("${CM_ROOT}", ROOT) for word in extra]
        command = shlex.split(sim) + shlex.split(sim_flags) + [
            "-f", os.path.join(ROOT, filelist), "--top", top] + extra
    else:
        command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider"] + [
            os.path.join(ROOT, item) if not item.startswith("-") else item for item in spec]
    start = time.time()
    try:
        result = subprocess.run(command, cwd=work, env=env, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, timeout=timeout, text=True)
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as error:
        output = (error.stdout or b"").decode() if isinstance(error.stdout, bytes) else (error.stdout or "")
        output += f"\nwall-clock limit of {timeout} s reached\n"
        code = -1
    with open(log_path, "w") as handle:
        handle.write(prelude + " ".join(shlex.quote(word) for word in command) + "\n" + output)
    if kind == "sim":
        passed = code == 0 and PASS_MARK in output
    else:
        passed = code == 0
    return name, status, passed, time.time() - start, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--sim", required=True, help="simulator command")
    parser.add_argument("--sim-flags", default="")
    parser.add_argument("--random-state", default="", help="flags with {seed} and {module}")
    parser.add_argument("--sim-seed", default="", help="seed flag with {seed}")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "tests"), help="run folders")
    parser.add_argument("--exact", action="store_true", help="match test names exactly")
    parser.add_argument("--seed", type=int, help="simulation and random-state seed of every sim test")
    parser.add_argument("only", nargs="*", help="run tests whose name contains a word")
    args = parser.parse_args()

    tests = parse_list(args.list, args.only, args.exact)
    if not tests:
        print("no test selected")
        return 1
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, test, args.sim, args.sim_flags, args.random_state,
                               args.sim_seed, args.timeout, os.path.abspath(args.work), args.seed)
                   for test in tests]
        for future in concurrent.futures.as_completed(futures):
            name, status, passed, seconds, log_path = future.result()
            word = "PASS" if passed else ("XFAIL" if status == "xfail" else "FAIL")
            if passed and status == "xfail":
                word = "XPASS"
            print(f"{word:6s} {name:40s} {seconds:7.1f} s  {os.path.relpath(log_path, ROOT)}", flush=True)
            results.append((name, status, passed))

    passed = sum(1 for _, _, ok in results if ok)
    failed = sum(1 for _, status, ok in results if not ok and status == "must")
    known = sum(1 for _, status, ok in results if not ok and status == "xfail")
    print(f"known failures (listed in doc/known_issues.rst): {known}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
