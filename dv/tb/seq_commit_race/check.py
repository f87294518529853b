#!/usr/bin/env python3
"""Check that a SEQ commit in the clock in which an episode starts, or in one of the two after,
keeps the first frame out, exactly as the NumPy reference of the episode from the second frame
gives it, with the first frame reported once as not taken."""

import argparse
import importlib.util
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "seq_commit_start"))
import check  # noqa: E402

# Load the offsets of this test by path, because the module name gen is taken by the shared one
_SPEC = importlib.util.spec_from_file_location("seq_commit_race_gen", os.path.join(HERE, "gen.py"))
race_gen = importlib.util.module_from_spec(_SPEC)
_SPEC.loader.exec_module(race_gen)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    results, failed = check.check_runs(args.out, args.lanes, race_gen.OFFSETS)

    # Require the abandoned episode at every offset
    for offset in race_gen.OFFSETS:
        if results.get(offset) != "kept out":
            print("check: the first frame is not kept out with the commit at %d" % offset)
            failed += 1
    if failed:
        print("TEST FAILED: %d errors" % failed)
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
