#!/usr/bin/env python3
"""Phases and expected counts of the memory-sourced run test."""

import argparse
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from pkd_model import capture  # noqa: E402

SRC = 0
LIVE = 1
OKAY = 0
SLVERR = 2
DECERR = 3

# Ring bases in 64-byte lines, each ring inside one 4 KB page so a record is one burst
BASE = (0x0400, 0x0800, 0x0C00, 0x1000)
SRC_BASE = 0x2000

# Phases of each case: kind, STEP, ring base and size in lines, windows, the record whose write
# gets an error response and that response, the stream burst whose read gets one and that response
CASES = {
    "ring_r": [
        dict(kind=SRC, step=16, base=BASE[0], size=1, count=6),
    ],
    "ring_wrap": [
        dict(kind=SRC, step=32, base=BASE[1], size=3, count=6),
        dict(kind=LIVE, step=32, base=BASE[1], size=3, count=6),
        dict(kind=SRC, step=32, base=BASE[2], size=4, count=12),
    ],
    "write_err": [
        dict(kind=SRC, step=16, base=BASE[0], size=16, count=16, werr=9, wresp=SLVERR),
        dict(kind=SRC, step=16, base=BASE[3], size=16, count=20, werr=0, wresp=DECERR),
        dict(kind=SRC, step=16, base=BASE[0], size=16, count=12),
    ],
    "read_err": [
        dict(kind=SRC, step=16, base=BASE[2], size=16, count=14, rerr=1, rresp=SLVERR),
        dict(kind=SRC, step=32, base=BASE[1], size=8, count=12, rerr=2, rresp=DECERR),
        dict(kind=SRC, step=16, base=BASE[3], size=1, count=8, rerr=0, rresp=SLVERR),
    ],
}


def expect(phase):
    """Counts and CAP_PTR after the phase, from the ring model.

    The software reader keeps up with the ring, so CAP_RD stands at the write position whenever a
    record is placed, and a record of a run never waits for room except in a ring too short for it.
    """
    length = capture.record_length(phase["step"])
    ring = capture.Ring(phase["size"] * capture.LINE, length)
    for window in range(phase["count"]):
        _, offset = ring.offer(ring.position)
        if offset is not None:
            ring.respond(offset, window != phase.get("werr", -1))
    result = 0
    if phase["kind"] == SRC:
        result = capture.SRC_DONE_ERRORS if "rerr" in phase else capture.SRC_DONE
    return dict(written=ring.written, dropped=ring.dropped, errors=ring.errors, result=result,
                ptr=ring.pointer // capture.LINE, lines=length // capture.LINE)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    args = parser.parse_args()

    phases = CASES[args.case]
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "phases.txt"), "w") as handle:
        handle.write("%d\n" % len(phases))
        for phase in phases:
            want = expect(phase)
            handle.write(" ".join("%d" % value for value in (
                phase["kind"], phase["step"], phase["base"], phase["size"], phase["count"],
                phase.get("werr", -1), phase.get("wresp", OKAY), SRC_BASE,
                phase.get("rerr", -1), phase.get("rresp", OKAY), want["lines"],
                want["written"], want["dropped"], want["errors"], want["result"],
                want["ptr"])) + "\n")
            print("gen: %s %s, STEP %d, ring of %d lines for %d-line records, %d windows: "
                  "%d written, %d dropped, %d failed, CAP_PTR line %d" % (
                      args.case, "run" if phase["kind"] == SRC else "live", phase["step"],
                      phase["size"], want["lines"], phase["count"], want["written"],
                      want["dropped"], want["errors"], want["ptr"]))


if __name__ == "__main__":
    main()
