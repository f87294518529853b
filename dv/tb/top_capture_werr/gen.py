#!/usr/bin/env python3
"""Script, stream and network of the top-level test of a capture write error in a memory run."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
import srclib  # noqa: E402
from caplib import capture  # noqa: E402

IMAGE = 0x0001_0000
# A ring of more records than the run, so every record has an address of its own
RING = (0x000A_0000, 64 * 32)
SRC_BASE = 0x000C_0000
K1 = 48
STEP = 16
RUN_BUDGET = 100000

# Case: windows of the run, the record whose write gets the error, and the response. The first
# two stop capture early in the run, the third while the last records are in flight.
CASES = {
    "slverr": dict(count=24, record=3, resp=2),
    "decerr": dict(count=24, record=5, resp=3),
    "slverr_late": dict(count=24, record=22, resp=2),
}


def main():
    args = srclib.arguments(__doc__)
    if args.case not in CASES:
        print("gen: unknown case %s" % args.case)
        return 1
    case = CASES[args.case]
    rng = np.random.default_rng(args.seed * 41 + args.lanes + 7 * case["resp"])
    net = caplib.random_network(rng, [K1, 32, 32, STEP], [1, 2, 0])
    samples = srclib.stream(rng, case["count"], K1, STEP)
    first = srclib.Run("first", case["count"], K1, STEP, RING, SRC_BASE, 0, samples)
    second = srclib.Run("second", case["count"], K1, STEP, RING, SRC_BASE, 0, samples)
    caplib.write_memory(args.out, [(IMAGE, net)], [(SRC_BASE, capture.stream_beats(samples))])
    address = RING[0] + case["record"] * first.length
    print("gen: %d windows, %s on the write response of record %d at 0x%08x"
          % (case["count"], args.case.upper(), case["record"], address), flush=True)

    # Geometry, ring and the one bank
    s = caplib.Script()
    s.add("memory", "mem.hex")
    s.say("SEQ group: K1 %d, STEP %d, output capture, %d windows from memory"
          % (K1, STEP, case["count"]))
    srclib.configure(s, first)
    s.expect(caplib.A_CST, 0, 0x000FFF00, "no_commit_refused")
    s.write(caplib.A_SEQ_CTL, 0x0)
    s.add("load", "%x" % IMAGE, 0, caplib.LOAD_OK)

    # First run: the record's burst gets the error response
    s.say("first run, %s on record %d" % (args.case.upper(), case["record"]))
    s.add("poll", 32)
    s.add("error", "%x" % address, "%x" % (address + first.length - 1), case["resp"])
    srclib.start(s, first, RUN_BUDGET)
    srclib.settle(s, first)
    s.add("require", "%04x" % caplib.A_SPAD_STATUS, "%08x" % (1 << srclib.BIT_SRC_BUSY), "0",
          "first_ended")

    # A SEQ commit once capture is idle clears the stop, and the same run writes every record
    s.say("SEQ commit after the write error and a second run")
    s.add("clear_errors")
    s.add("wait_bit_soft", "%04x" % caplib.A_SPAD_STATUS, srclib.BIT_CAP_BUSY, 0, RUN_BUDGET,
          "capture_idle")
    s.write(caplib.A_CAP_RD, 0)
    srclib.soft_commit(s, "after_commit")
    s.read(caplib.A_CAP_PTR, "after_commit_ptr")
    s.read(caplib.A_CAP_SEQ, "after_commit_seq")
    s.read(caplib.A_SPAD_STATUS, "after_commit_status")
    s.add("require", "%04x" % caplib.A_COMMIT, "4", "0", "after_commit_applied")
    srclib.start(s, second, RUN_BUDGET)
    srclib.settle(s, second)
    expected = {"case": args.case, "runs": [first, second], "nets": {0: net},
                "record": case["record"], "resp": case["resp"], "budget": RUN_BUDGET}
    srclib.save(args.out, s, expected)
    return 0


if __name__ == "__main__":
    sys.exit(main())
