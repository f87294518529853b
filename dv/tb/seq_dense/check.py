#!/usr/bin/env python3
"""Compare the output with the NumPy reference of the frames the sequencer kept."""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "seq_common"))
import scenarios  # noqa: E402

SCENARIOS = ["dense", "dense_step2"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    failed = 0
    for index, name in enumerate(SCENARIOS):
        print("check: scenario %s" % name)
        errors = scenarios.check_dense_run(os.path.join(args.out, name), args.lanes, args.seed,
                                           name, index)
        for error in errors:
            print("check: %s: %s" % (name, error))
        failed += len(errors)
    if failed:
        print("TEST FAILED: %d errors" % failed)
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
