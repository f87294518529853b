#!/usr/bin/env python3
"""Compare the filter's input-idle flag in every clock with the rule of the matched filter
section."""

import argparse
import os
import sys

# Samples of each block, clocks without an output sample before the flag passes, and the clocks
# from the rise of fe_input_idle to the flag when the filter holds nothing of the stop
BLOCK = 128
QUIET = 128
RISE_DELAY = 4


def expected_flag(stim, beats):
    """mf_input_idle of every clock, the clock at which each flag passes, and how many passes each
    term of the rule decides."""
    clocks = len(stim)
    taken = [0] * (clocks + 1)
    given = [0] * (clocks + 1)
    for clock in range(clocks):
        taken[clock + 1] = taken[clock] + stim[clock][0]
        given[clock + 1] = given[clock] + beats[clock]
    out_clocks = [c for c in range(clocks) if beats[c]]
    passes = []
    kinds = dict(rise=0, drain=0, resume=0)
    for clock in range(clocks):
        rise = stim[clock][1] and not (clock and stim[clock - 1][1])
        # A rise while an earlier flag has not passed joins that flag
        if not rise or (passes and clock < passes[-1]):
            continue
        before = taken[clock] // BLOCK * BLOCK
        at, kind = clock + RISE_DELAY, "rise"
        last = [c for c in out_clocks if given[c + 1] == before]
        if before and last and last[0] + QUIET + 1 > at:
            at, kind = last[0] + QUIET + 1, "drain"
        later = [c for c in out_clocks if given[c] >= before]
        if later and later[0] < at:
            at, kind = later[0], "resume"
        passes.append(at)
        kinds[kind] += 1
    flag = [0] * clocks
    marks = set(passes)
    for clock in range(clocks):
        held = clock and flag[clock - 1] and stim[clock - 1][1]
        flag[clock] = 1 if clock in marks or held else 0
    return flag, passes, kinds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    with open(os.path.join(args.out, "stim.txt")) as handle:
        stim = [tuple(int(w) for w in line.split()) for line in handle]
    with open(os.path.join(args.out, "flag.txt")) as handle:
        seen = [tuple(int(w) for w in line.split()) for line in handle]
    if len(seen) != len(stim):
        print("TEST FAILED: %d clocks logged for %d played" % (len(seen), len(stim)))
        return 1
    beats = [count for count, _ in seen]
    flag, passes, kinds = expected_flag(stim, beats)
    print("check: %d clocks, %d output samples, %d flags expected, %d of them 4 clocks after the "
          "rise, %d 129 clocks after the last sample before the stop and %d with the first sample "
          "after the resume" % (len(stim), sum(beats), len(passes), kinds["rise"], kinds["drain"],
                                kinds["resume"]), flush=True)
    unused = [kind for kind, count in kinds.items() if not count]
    if unused:
        print("TEST FAILED: no flag of the stimulus is decided by the %s term" % " or ".join(unused))
        return 1
    wrong = [c for c in range(len(stim)) if seen[c][1] != flag[c]]
    rises = [c for c in range(len(stim)) if seen[c][1] and (c == 0 or not seen[c - 1][1])]
    want = [c for c in range(len(stim)) if flag[c] and (c == 0 or not flag[c - 1])]
    print("check: flag rises at %d clocks, %d expected" % (len(rises), len(want)), flush=True)
    for clock in wrong[:10]:
        print("check: ERROR clock %d: mf_input_idle %d, expected %d" % (
            clock, seen[clock][1], flag[clock]), flush=True)
    if wrong:
        print("TEST FAILED: mf_input_idle differs in %d clocks" % len(wrong))
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
