#!/usr/bin/env python3
import argparse
import collections
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


class Exclusion:
    def __init__(self, path, first, last, reason, where, build=False):
        self.path, self.first, self.last, self.reason, self.where = path, first, last, reason, where
        self.build = build
        self.used = 0

    def covers(self, path, line):
        return path == self.path and self.first <= line <= self.last


def read_exclusions(path):
    exclusions = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            build = text.startswith("build ")
            if build:
                text = text[6:].strip()
            match = re.fullmatch(r"(rtl/\S+)\s+(\d+)(?:-(\d+))?\s+(\S.*)", text)
            if not match:
                raise SystemExit(f"{path}:{number}: cannot parse '{text}'")
            first = int(match.group(2))
            last = int(match.group(3) or first)
            reason = match.group(4).strip()
            if last < first or len(reason.split()) < 4:
                raise SystemExit(f"{path}:{number}: bad range or reason too short")
            if not os.path.isfile(os.path.join(ROOT, match.group(1))):
                raise SystemExit(f"{path}:{number}: no file {match.group(1)}")
            exclusions.append(Exclusion(match.group(1), first, last, reason, f"{path}:{number}", build))
    return exclusions


def write_control(exclusions, path):
    """Verilator control file that leaves the build exclusions out of the coverage model."""
    lines = ["`verilator_config"]
    for rule in exclusions:
        if rule.build:
            lines.append(f"// {os.path.relpath(rule.where, ROOT)}")
            lines.append(f'coverage_off -file "*{rule.path}" -lines {rule.first}-{rule.last}')
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def read_info(path):
    """Line and branch counts of every RTL file, keyed by repository path."""
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    source = None
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if text.startswith("SF:"):
                source = os.path.relpath(os.path.realpath(text[3:]), ROOT)
            elif text.startswith("DA:"):
                line, count = text[3:].split(",")[:2]
                if source.startswith("rtl/"):
                    table = lines[source]
                    table[int(line)] = table.get(int(line), 0) + int(count)
            elif text.startswith("BRDA:"):
                line, block, branch, count = text[5:].split(",", 3)
                if source.startswith("rtl/"):
                    key = (int(line), block, branch)
                    seen = 0 if count == "-" else int(count)
                    branches[source][key] = branches[source].get(key, 0) + seen
            elif text in ("end_of_record", "TN:verilator_coverage") or text.startswith(
                    ("TN:", "FN:", "FNDA:", "FNF:", "FNH:", "LF:", "LH:", "BRF:", "BRH:")):
                continue
            elif text:
                raise SystemExit(f"{path}:{number}: cannot parse '{text}'")
    return lines, branches


def read_cover_points(path):
    """Hit counts of every cover property, summed over instances, keyed by (file, line, label)."""
    points = collections.defaultdict(int)
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            if not text.startswith("C '"):
                if text.startswith("#") or not text.strip():
                    continue
                raise SystemExit(f"{path}:{number}: cannot parse the line")
            body, count = text[3:].rstrip().rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in body.split("\x01") if item)
            if fields.get("t") != "user":
                continue
            source = os.path.relpath(os.path.realpath(os.path.join(ROOT, fields["f"])), ROOT)
            points[(source, int(fields["l"]), fields.get("o", ""))] += int(count)
    return points


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges(numbers):
    numbers = sorted(numbers)
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("info", nargs="?", help="merged coverage in lcov form (verilator_coverage --write-info)")
    parser.add_argument("--points", help="merged coverage data (.dat) holding the cover properties")
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "cov", "exclusions"))
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--uncovered", type=int, default=12,
                        help="files listed with their uncovered lines")
    parser.add_argument("--write-control", metavar="VLT",
                        help="write the Verilator control file of the build exclusions and stop")
    args = parser.parse_args()

    if args.write_control:
        write_control(read_exclusions(args.exclusions), args.write_control)
        return 0
    if not args.info:
        parser.error("the coverage file is required")

    if not os.path.isfile(args.info):
        raise SystemExit(f"no coverage file {args.info}")
    lines, branches = read_info(args.info)
    if not lines:
        raise SystemExit(f"{args.info} holds no RTL coverage")
    exclusions = read_exclusions(args.exclusions)

    totals = collections.defaultdict(lambda: [0, 0, 0, 0, 0, 0])
    missed = {}
    for path in sorted(set(lines) | set(branches)):
        row = totals[unit_of(path)]
        gaps = []
        for line, count in lines[path].items():
            rule = next((e for e in exclusions if e.covers(path, line)), None)
            if rule:
                rule.used += 1
                row[4] += 1
                continue
            row[0] += 1
            row[1] += count > 0
            if count == 0:
                gaps.append(line)
        for (line, _block, _branch), count in branches[path].items():
            rule = next((e for e in exclusions if e.covers(path, line)), None)
            if rule:
                rule.used += 1
                row[5] += 1
                continue
            row[2] += 1
            row[3] += count > 0
        if gaps:
            missed[path] = gaps

    stale = [e for e in exclusions if not e.build and not e.used]
    for rule in stale:
        print(f"{rule.where}: exclusion {rule.path} {rule.first}-{rule.last} covers no coverage point")
    # A build exclusion that still has points means the control file was not applied.
    leaked = [e for e in exclusions if e.build and e.used]
    for rule in leaked:
        print(f"{rule.where}: build exclusion {rule.path} {rule.first}-{rule.last} still has coverage points")
    built_out = sum(e.last - e.first + 1 for e in exclusions if e.build)
    if built_out:
        print(f"{built_out} source lines left out of the coverage build by cov/exclusions")

    print(f"{'unit':8s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s} {'excluded':>9s}")
    below = []
    all_rows = [0, 0, 0, 0, 0, 0]
    for unit in sorted(totals):
        row = totals[unit]
        all_rows = [a + b for a, b in zip(all_rows, row)]
        line_share, branch_share = percent(row[1], row[0]), percent(row[3], row[2])
        mark = ""
        if line_share < args.threshold or branch_share < args.threshold:
            below.append(unit)
            mark = "  below"
        print(f"{unit:8s} {row[1]:6d}/{row[0]:<6d} {line_share:6.1f} {row[3]:6d}/{row[2]:<6d} "
              f"{branch_share:6.1f} {row[4] + row[5]:9d}{mark}")
    print(f"{'all':8s} {all_rows[1]:6d}/{all_rows[0]:<6d} {percent(all_rows[1], all_rows[0]):6.1f} "
          f"{all_rows[3]:6d}/{all_rows[2]:<6d} {percent(all_rows[3], all_rows[2]):6.1f} "
          f"{all_rows[4] + all_rows[5]:9d}")

    if args.uncovered and missed:
        print("\nuncovered lines, files with the most first")
        for path in sorted(missed, key=lambda p: -len(missed[p]))[:args.uncovered]:
            print(f"  {path}: {ranges(missed[path])}")

    missed_points = []
    if args.points:
        points = read_cover_points(args.points)
        plan = sorted((k, v) for k, v in points.items() if k[0] == "cov/cm_cover.sv")
        if not plan:
            raise SystemExit(f"{args.points} holds no cover point of the test plan")
        print("\ntest plan cover points")
        for (_source, _line, label), count in plan:
            print(f"  {label:32s} {count:9d}{'' if count else '  not hit'}")
            if not count:
                missed_points.append(label)
        checkers = sorted((k, v) for k, v in points.items() if k[0].startswith("dv/"))
        if checkers:
            print("checker cover properties not hit")
            for (source, line, label), count in checkers:
                if not count:
                    print(f"  {source}:{line} {label}")

    if stale or leaked:
        return 1
    if missed_points:
        print(f"\ntest plan cover points not hit: {' '.join(missed_points)}")
    if below:
        print(f"\nbelow {args.threshold:g}% of lines or branches: {' '.join(below)}")
    return 1 if below or missed_points else 0


if __name__ == "__main__":
    sys.exit(main())
