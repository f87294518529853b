#!/usr/bin/env python3
"""Checks of the commit test."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import CONFIRM_N  # noqa: E402

UW_LEN = 64


def main():
    args = fsclib.parse_args()
    parts = fsclib.segments(args.out)
    if len(parts) != 2:
        fsclib.fail("expected 2 segments, saw %d" % len(parts))
    for segment, (res, truth, events) in enumerate(parts):
        label = "segment %d" % segment
        commits = [c for c, name, _ in events if name == "commit"]
        if len(commits) != 1:
            fsclib.fail("%s: %d commits seen" % (label, len(commits)))
        searches = [c for c, name, v in events if name == "state" and v[0] == 0
                    and commits[0] <= c <= commits[0] + 4]
        on = [k for k in range(len(res["lock"])) if res["lock"][k] == 1]
        if not on:
            fsclib.fail("%s: never locked" % label)
        lock_frame = truth["frame"][on[0]]
        print("%s: commit at clock %d, %s, lock began in frame %d"
              % (label, commits[0], "search restarted" if searches else "candidate kept",
                 lock_frame), flush=True)
        if segment == 0:
            fsclib.check_lock_start(label, res, truth, CONFIRM_N, UW_LEN)
            if searches:
                fsclib.fail("%s: a commit without a layout change restarted the search" % label)
        elif not searches or lock_frame <= CONFIRM_N:
            fsclib.fail("%s: a commit that changes the layout did not restart the search" % label)
    print("TEST PASSED", flush=True)


if __name__ == "__main__":
    main()
