#!/usr/bin/env python3
import argparse
import importlib.util
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.join(ROOT, "formal", "eqy")
RUNNER = os.path.join(ROOT, "dv", "mutants", "run.py")


def load_runner():
    spec = importlib.util.spec_from_file_location("mutant_runner", RUNNER)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def proof_row(runner, name):
    rows = [row for row in runner.read_rows(runner.TABLE) if row["test"] == name]
    if len(rows) != 1:
        raise SystemExit(f"{name}: {len(rows)} rows of mutants.tsv name this proof, expected one")
    return rows[0]


def make_gate(runner, name, work):
    row = proof_row(runner, name)
    gate = os.path.join(work, "gate")
    shutil.rmtree(gate, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(gate, "rtl"))
    if not runner.apply_fault(gate, row):
        raise SystemExit(f"{name}: line of {row['id']} not found in {row['file']}")
    return gate


def rename_mutant(runner, name, gate, work):
    """Copy the faulty file with its module renamed, so a miter can hold both versions."""
    row = proof_row(runner, name)
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    with open(os.path.join(gate, row["file"])) as handle:
        text = handle.read()
    renamed, count = re.subn(rf"\bmodule\s+{module}\b", f"module {module}_mutant", text, count=1)
    if count != 1:
        raise SystemExit(f"{name}: module {module} not found in {row['file']}")
    path = os.path.join(work, f"{module}_mutant.v")
    with open(path, "w") as handle:
        handle.write(renamed)
    return path


def prove(runner, name, gate, work):
    # An .eqy file is an eqy job; an .sby file is a miter of the product and the faulty copy.
    template = os.path.join(HERE, name + ".eqy")
    kind = "eqy"
    if not os.path.exists(template):
        template = os.path.join(HERE, name + ".sby")
        kind = "sby"
    if not os.path.exists(template):
        return False, f"no proof {name}.eqy or {name}.sby in {HERE}"
    os.makedirs(work, exist_ok=True)
    with open(template) as handle:
        text = handle.read().replace("@GOLD@", ROOT).replace("@GATE@", os.path.abspath(gate))
    if kind == "sby":
        text = text.replace("@MUTANT@", rename_mutant(runner, name, gate, work))
    config = os.path.join(work, f"{name}.{kind}")
    with open(config, "w") as handle:
        handle.write(text)
    out = os.path.join(work, name)
    shutil.rmtree(out, ignore_errors=True)

    # Yosys's abc can hang with a long TMPDIR, so every proof runs with /tmp.
    env = dict(os.environ, TMPDIR="/tmp")
    command = (["eqy", "-f", config, "-d", out, "-j", "1"] if kind == "eqy"
               else ["sby", "-f", config, "-d", out])
    try:
        result = subprocess.run(command, cwd=work, env=env,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    except OSError as error:
        return False, f"{kind} did not start: {error}"
    with open(os.path.join(work, name + ".log"), "w") as handle:
        handle.write(result.stdout)
    passed = result.returncode == 0 and "DONE (PASS" in result.stdout
    return passed, result.stdout[-600:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--gate", default="", help="copy of the repository with the fault applied")
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "eqy"))
    parser.add_argument("proofs", nargs="+")
    args = parser.parse_args()

    runner = load_runner()
    failed = []
    for name in args.proofs:
        work = os.path.join(os.path.abspath(args.work), name)
        gate = args.gate or make_gate(runner, name, work)
        passed, tail = prove(runner, name, gate, work)
        print(f"{'PASS' if passed else 'FAIL':5s} {name}", flush=True)
        if not passed:
            print("    " + tail.strip().replace("\n", "\n    "))
            failed.append(name)
    print(f"{len(args.proofs) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
