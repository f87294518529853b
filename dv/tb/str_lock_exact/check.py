#!/usr/bin/env python3
"""Averages and decisions of the timing lock detector against the model."""

import argparse
import json
import os
import sys


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", default="mixed")
    args = parser.parse_args()
    with open(os.path.join(args.out, "expected.json")) as handle:
        expected = json.load(handle)

    # Split the bench records at every restart
    got = []
    with open(os.path.join(args.out, "out.txt")) as handle:
        for line in handle:
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "R" and len(parts) == 1:
                got.append(dict(spreads=[], decisions=[]))
            elif parts[0] == "V" and len(parts) == 3 and got:
                got[-1]["spreads"].append([int(parts[1]), int(parts[2])])
            elif parts[0] == "D" and len(parts) == 4 and got:
                got[-1]["decisions"].append([int(v) for v in parts[1:]])
            else:
                print("TEST FAILED: unparsed line: " + line.strip())
                return 1
    if len(got) != len(expected):
        print("TEST FAILED: %d segments recorded, %d expected" % (len(got), len(expected)))
        return 1

    # Compare each segment record by record
    failures = 0
    for number, (seen, want) in enumerate(zip(got, expected)):
        print("check: case %s, segment %d, %d average changes and %d decisions, model %d and %d" % (
            args.case, number, len(seen["spreads"]), len(seen["decisions"]), len(want["spreads"]),
            len(want["decisions"])), flush=True)
        if not want["decisions"] or not any(d[1] for d in want["decisions"]):
            print("TEST FAILED: segment %d never locks in the model" % number)
            failures += 1
        for name in ("spreads", "decisions"):
            pairs = list(zip(seen[name], want[name]))
            wrong = [k for k, (a, b) in enumerate(pairs) if list(a) != list(b)]
            if wrong:
                k = wrong[0]
                print("TEST FAILED: segment %d %s record %d is %s, model %s" % (
                    number, name, k, seen[name][k], want[name][k]))
                failures += 1
            elif len(seen[name]) != len(want[name]):
                print("TEST FAILED: segment %d has %d %s records, model %d" % (
                    number, len(seen[name]), name, len(want[name])))
                failures += 1
    if failures:
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
