#!/usr/bin/env python3
"""Check that a SEQ commit near a frame start either leaves that frame to start the episode or
keeps it from starting, never anything between. The output is exactly the NumPy reference of the
episode from the first frame with no report, or exactly that of the episode from the second frame
with the first reported as not taken. A commit six clocks before the frame start and one that
waits for the running episode leave the frame taken, and the commits that keep it out are
consecutive and at least one."""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "seq_common"))
sys.path.insert(0, HERE)
import seqlib  # noqa: E402
import gen  # noqa: E402


def events(out):
    """Reports of frames not taken as descriptors, drops, and the lines at which commits applied."""
    reports, drops, commits = [], [], []
    with open(os.path.join(out, "untaken.txt")) as handle:
        for line in handle:
            parts = line.split()
            if len(parts) != 3:
                raise ValueError("unparsed event line '%s'" % line.strip())
            kind, value, desc = parts[0], int(parts[1]), int(parts[2])
            if kind == "report":
                reports.append(desc)
            elif kind == "drop":
                drops.append(desc)
            elif kind == "commit":
                commits.append(value)
    return reports, drops, commits


def outcome(out, lanes):
    """'taken' or 'kept out' when the output matches one of the two references, else None, with
    the errors of both comparisons."""
    exp, got, stats = seqlib.load(out)
    alt = np.loadtxt(os.path.join(out, "expect1.txt"), dtype=np.int64, ndmin=2)
    reports, drops, commits = events(out)
    print("check: %d symbols, %d or %d expected, reports %s, commit applied at lines %s"
          % (len(got), len(exp), len(alt), reports, commits), flush=True)
    errors = []
    if drops:
        errors.append("frames dropped whole %s" % drops)
    if stats["overflow"]:
        errors.append("unexpected overflow of %d segments" % stats["overflow"])
    found = {}
    for label, ref, want in (("taken", exp, []), ("kept out", alt, [gen.FIRST_FRAME % 16])):
        allow, runs = seqlib.killed_suffix(ref, got, 4 * 4 * lanes + 30)
        diff = seqlib.compare(ref, got, allow=allow)
        if reports != want:
            diff.append("reports %s, expected %s" % (reports, want))
        found[label] = diff
    matched = [label for label, diff in found.items() if not diff]
    if errors or len(matched) != 1:
        for label, diff in found.items():
            errors += ["against the episode with the first frame %s: %s" % (label, d)
                       for d in diff[:5]]
        return None, errors, commits
    return matched[0], errors, commits


def check_runs(out_dir, lanes, offsets):
    """Outcome of every run by its offset, and the count of errors."""
    failed = 0
    results = {}
    for offset in offsets:
        name = gen.name_of(offset)
        out = os.path.join(out_dir, name)
        print("check: scenario %s, commit requested %d clocks after the first symbol forms"
              % (name, offset), flush=True)
        try:
            result, errors, commits = outcome(out, lanes)
        except (OSError, ValueError, KeyError) as error:
            result, errors, commits = None, ["unreadable results: %s" % error], []
        if offset <= 0 and not commits:
            errors.append("the commit found the sequencer busy before the frame start")
        for error in errors:
            print("check: %s: %s" % (name, error), flush=True)
        print("check: %s: first frame %s" % (name, result or "neither taken nor kept out"),
              flush=True)
        results[offset] = result
        failed += len(errors)
    return results, failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    results, failed = check_runs(args.out, args.lanes, gen.OFFSETS)

    # Required outcomes across the sweep
    kept = [offset for offset, result in results.items() if result == "kept out"]
    print("check: commits that kept the first frame out: %s" % kept, flush=True)
    for offset in (gen.OFFSETS[0], gen.OFFSETS[-1]):
        if results.get(offset) != "taken":
            print("check: the first frame is not taken with the commit at %d" % offset)
            failed += 1
    if not kept:
        print("check: no commit kept the first frame out")
        failed += 1
    elif kept != [offset for offset in gen.OFFSETS if kept[0] <= offset <= kept[-1]]:
        print("check: the commits that kept the first frame out are not consecutive")
        failed += 1
    if failed:
        print("TEST FAILED: %d errors" % failed)
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
