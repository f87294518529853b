#!/usr/bin/env python3
"""Error sums of the Gardner detector against the rule of the design section."""

import argparse
import json
import os
import sys


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    with open(os.path.join(args.out, "expected.json")) as handle:
        expected = json.load(handle)
    got = []
    with open(os.path.join(args.out, "out.txt")) as handle:
        for line in handle:
            parts = line.split()
            if not parts:
                continue
            if parts[0] != "E" or len(parts) != 3:
                print("TEST FAILED: unparsed line: " + line.strip())
                return 1
            got.append(int(parts[2]))
    want = expected["sums"]
    print("check: %d error sums formed, %d expected, %d on-time items after a broken "
          "alternation" % (len(got), len(want), expected["broken"]))
    if expected["broken"] == 0:
        print("TEST FAILED: the stream never broke the alternation")
        return 1
    for n, (a, b) in enumerate(zip(got, want)):
        if a != b:
            print("TEST FAILED: sum %d is %d, expected %d" % (n, a, b))
            return 1
    if len(got) != len(want):
        print("TEST FAILED: %d sums formed, %d expected" % (len(got), len(want)))
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
