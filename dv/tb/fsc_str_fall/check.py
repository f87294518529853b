#!/usr/bin/env python3
"""Items from the clock of a timing-lock fall leave with fsc_lock low, and lock is lost once."""

import argparse
import os
import sys

LOCK_COLUMN = 9
# Items before the fall that must still carry lock
LOCKED_BEFORE = 64


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed")
    parser.add_argument("--case")
    args = parser.parse_args()

    fall, before, low = [int(x) for x in open(os.path.join(args.out, "fall.txt")).read().split()]
    rows = [line.split() for line in open(os.path.join(args.out, "out.txt"))]
    lock = [int(row[LOCK_COLUMN]) for row in rows]
    failures = []

    # Check the items on both sides of the fall
    print("fall at stimulus clock %d, first item of that clock is item %d" % (fall, before), flush=True)
    if len(lock) < before + low:
        failures.append("only %d items out, %d needed" % (len(lock), before + low))
    else:
        early = [k for k in range(before - LOCKED_BEFORE, before) if not lock[k]]
        if early:
            failures.append("items %d to %d before the fall carry no lock" % (early[0], early[-1]))
        late = [k for k in range(before, before + low // 2) if lock[k]]
        if late:
            failures.append("%d items from the clock of the fall on carry lock, the first item %d"
                            % (len(late), late[0]))
        print("items %d to %d locked, items from %d on unlocked: %s" % (
            before - LOCKED_BEFORE, before - 1, before, "yes" if not late else "no"), flush=True)

    # Count the losses of lock
    events = [line.split() for line in open(os.path.join(args.out, "events.txt"))]
    unlocks = [int(event[0]) for event in events if event[1] == "unlock"]
    print("unlock events at clocks %s" % unlocks, flush=True)
    if len(unlocks) != 1:
        failures.append("%d unlock events, 1 expected" % len(unlocks))

    for failure in failures:
        print("check: ERROR " + failure, flush=True)
    print("TEST FAILED: %d checks failed" % len(failures) if failures else "TEST PASSED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
