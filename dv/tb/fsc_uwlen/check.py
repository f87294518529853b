#!/usr/bin/env python3
"""Checks of the unique-word length test."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import CONFIRM_N, UW_LEN, UW_STEP  # noqa: E402


def main():
    args = fsclib.parse_args()
    parts = fsclib.segments(args.out)
    if len(parts) != 2:
        fsclib.fail("expected 2 segments, saw %d" % len(parts))
    for segment, (res, truth, events) in enumerate(parts):
        label = "segment %d" % segment
        uw_len = UW_LEN if segment == 0 else UW_LEN - UW_STEP
        commits = [c for c, name, _ in events if name == "commit"]
        if len(commits) != 1:
            fsclib.fail("%s: %d commits seen" % (label, len(commits)))
        first = fsclib.check_lock_start(label, res, truth, CONFIRM_N, uw_len)
        for name in ("unlock", "unconfirmed"):
            seen = [c for c, kind, _ in events if kind == name]
            if seen:
                fsclib.fail("%s: %s event at clock %d" % (label, name, seen[0]))
        off = np.nonzero(res["lock"][first:] == 0)[0]
        if len(off):
            fsclib.fail("%s: lock dropped at item %d of frame %d, after the commit at clock %d"
                        % (label, first + off[0], truth["frame"][first + off[0]], commits[0]))
        print("%s: commit at clock %d, lock held over %d items to the end of frame %d"
              % (label, commits[0], len(res["lock"]) - first, truth["frame"][-1]), flush=True)
    print("TEST PASSED", flush=True)


if __name__ == "__main__":
    main()
