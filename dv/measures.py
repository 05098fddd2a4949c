#!/usr/bin/env python3
import argparse
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("names", nargs="+")
    args = parser.parse_args()
    try:
        with open(args.log) as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        print(f"missing log {args.log}: {error}")
        return 1
    found = {}
    for line in lines:
        words = line.split()
        if len(words) >= 3 and words[0] == "MEASURE":
            found.setdefault(words[1], []).append(" ".join(words[2:]))
    missing = [name for name in args.names if name not in found]
    for name in args.names:
        for value in found.get(name, []):
            print(f"MEASURE {name} {value}")
    if missing:
        print(f"{args.log}: no MEASURE line for {', '.join(missing)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
