#!/usr/bin/env python3
"""Script, streams and networks of the top-level test of capture writes whose data come first."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
import srclib  # noqa: E402
from caplib import capture  # noqa: E402

IMAGE = (0x0001_0000, 0x0002_0000)
SRC_BASE = (0x000C_0000, 0x000D_0000)
# Records of 64 bytes, then 128 bytes, in rings that wrap and never cross 4 KB
RUNS = (dict(count=40, k1=48, step=16, ring=(0x000A_0000, 64 * 16), bank=0),
        dict(count=24, k1=64, step=32, ring=(0x000B_0000, 128 * 12), bank=1))
RUN_BUDGET = 200000
# Write channel timing: awready on 40% of clocks, wready on every clock, responses 1 to 60 late
AW_READY = 40
W_READY = 100
B_LATENCY = (1, 60)


def main():
    args = srclib.arguments(__doc__)
    rng = np.random.default_rng(args.seed * 43 + args.lanes)
    nets = {0: caplib.random_network(rng, [48, 32, 32, 16], [1, 2, 0]),
            1: caplib.random_network(rng, [64, 32, 32], [2, 0])}
    runs = []
    streams = []
    for index, run in enumerate(RUNS):
        samples = srclib.stream(rng, run["count"], run["k1"], run["step"])
        runs.append(srclib.Run("run%d" % (index + 1), run["count"], run["k1"], run["step"],
                               run["ring"], SRC_BASE[index], run["bank"], samples))
        streams.append((SRC_BASE[index], capture.stream_beats(samples)))
    caplib.write_memory(args.out, [(IMAGE[0], nets[0]), (IMAGE[1], nets[1])], streams)
    print("gen: runs of %d and %d windows, records of %d and %d bytes"
          % (runs[0].count, runs[1].count, runs[0].length, runs[1].length), flush=True)

    # Write data may come before the address, which waits on a slow awready
    s = caplib.Script()
    s.add("memory", "mem.hex")
    s.add("memtiming", 40, 70, W_READY)
    s.add("writetiming", AW_READY, W_READY, B_LATENCY[0], B_LATENCY[1], 1)
    s.say("first run: STEP 16, records of 64 bytes, write data taken before the address")
    srclib.configure(s, runs[0])
    s.expect(caplib.A_CST, 0, 0x000FFF00, "no_commit_refused")
    s.write(caplib.A_SEQ_CTL, 0x0)
    s.add("load", "%x" % IMAGE[0], 0, caplib.LOAD_OK)
    s.add("poll", 32)
    srclib.start(s, runs[0], RUN_BUDGET)
    srclib.settle(s, runs[0])
    s.add("require", "%04x" % caplib.A_SPAD_STATUS, "%08x" % (1 << srclib.BIT_SRC_BUSY), "0",
          "run1_ended")

    # A SEQ commit to STEP 32 with capture idle, bank 1 loaded for it and made primary
    s.say("SEQ commit to STEP 32 with capture idle, second run with records of 128 bytes")
    s.add("wait_bit_soft", "%04x" % caplib.A_SPAD_STATUS, srclib.BIT_CAP_BUSY, 0, RUN_BUDGET,
          "capture_idle")
    s.add("require", "%04x" % caplib.A_SPAD_STATUS, "%08x" % (1 << srclib.BIT_CAP_BUSY), "0",
          "capture_idle_read")
    srclib.configure(s, runs[1])
    s.expect(caplib.A_CST, 0, 0x000FFF00, "no_commit_refused")
    s.write(caplib.A_SEQ_CTL, 0x0)
    s.add("load", "%x" % IMAGE[1], 1, caplib.LOAD_OK)
    s.write(caplib.A_SEQ_CTL, 0x1)
    srclib.start(s, runs[1], RUN_BUDGET)
    srclib.settle(s, runs[1])
    expected = {"case": args.case, "runs": runs, "nets": nets, "budget": RUN_BUDGET}
    srclib.save(args.out, s, expected)
    return 0


if __name__ == "__main__":
    sys.exit(main())
