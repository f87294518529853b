#!/usr/bin/env python3
"""Matched-filter blocks after idle gaps, each block closing one clock later in the transform slot."""

import argparse
import importlib.util
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
spec = importlib.util.spec_from_file_location("mf_model_gen", os.path.join(HERE, "..", "mf_model",
                                                                             "gen.py"))
base = importlib.util.module_from_spec(spec)
spec.loader.exec_module(base)
mf = base.mf


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed + 11 * args.lanes)
    st = base.Stream(args.lanes, rng)

    # Space the blocks one clock more than a whole number of slots apart, so that the close of
    # block b falls at slot position b plus a constant. Each gap is longer than the output latency,
    # so every block finds the transform empty and may start at once. The small build's slot of 128
    # clocks would need more clock lines than the bench holds, so the test runs in the large build.
    slot = 256 // (2 * args.lanes)
    burst = mf.HOP // args.lanes
    period = slot * ((burst + 8 * slot) // slot + 1) + 1
    signal = base.source(rng, "rrc", 0.01, "full")
    st.initial(*base.rrc_coefficients(0.35, 4.0))
    print("%d blocks after gaps, slot %d clocks, one block every %d clocks" % (slot, slot, period))
    for _ in range(slot):
        st.run(signal, mf.HOP)
        for _ in range(period - burst):
            st.line()
    kept = st.close(False)
    print("  %d samples, %d outputs" % (st.samples, kept))

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "in.hex"), "w") as handle:
        for word in st.lines:
            handle.write("%048x\n" % word)
    with open(os.path.join(args.out, "exp.hex"), "w") as handle:
        for word in st.expected:
            handle.write("%09x\n" % word)
    with open(os.path.join(args.out, "switch.hex"), "w") as handle:
        for block in st.switches:
            handle.write("%04x\n" % block)
    with open(os.path.join(args.out, "sizes.txt"), "w") as handle:
        handle.write("%d %d %d\n" % (len(st.lines), len(st.expected), len(st.switches)))
    print("wrote %d clock lines, %d expected samples" % (len(st.lines), len(st.expected)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
