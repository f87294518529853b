#!/usr/bin/env python3
"""Script, sample stream and networks of the memory-sourced run at K1 4."""

import argparse
import os
import pickle
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
from caplib import bank, capture  # noqa: E402

IMAGE = (0x0001_0000, 0x0002_0000)
RING = (0x000A_0000, 64 * 12)
SRC_BASE = 0x000C_0000
COUNT, K1, LEAD, STEP, BATCH = 12, 4, 0, 2, 1
LEVELS = (30, 3, 120)


def source_samples(rng):
    """Sample stream of the run, each window's new samples at a level in or out of the power range."""
    length = 2 * STEP * (COUNT - 1) + K1
    level = rng.choice(LEVELS, size=-(-length // (2 * STEP)), p=[0.5, 0.25, 0.25])
    level = np.repeat(level, 2 * STEP)[:length, None]
    mag = rng.integers(np.maximum(1, level // 2), level + 1, size=(length, 2))
    values = np.clip(mag * rng.choice([-1, 1], size=(length, 2)), -128, 127)
    return values[:, 0] + 1j * values[:, 1]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed * 37 + args.lanes)

    # Two one-layer networks of 4 inputs and 2 outputs, one with ReLU and one linear
    nets = {0: caplib.random_network(rng, [K1, STEP], [1]),
            1: caplib.random_network(rng, [K1, STEP], [0])}
    stream = source_samples(rng)
    caplib.write_memory(args.out, [(IMAGE[0], nets[0]), (IMAGE[1], nets[1])],
                        [(SRC_BASE, capture.stream_beats(stream))])
    print("gen: %d windows of K1 %d at STEP %d from %d samples" % (COUNT, K1, STEP, len(stream)))

    # Run with fallback on the power metric, so the windows take both banks
    fb = bank.FallbackConfig(pwr_lo=64, pwr_hi=4096, hyst_enter=1, hyst_exit=1, fill_mark=0xFFFF)
    s = caplib.Script()
    s.add("memory", "mem.hex")
    s.say("memory-sourced run: K1 4, LEAD 0, STEP 2, BATCH 1, one-layer 4 x 2 networks")
    s.seq("K1", K1)
    s.seq("LEAD", LEAD)
    s.seq("STEP", STEP)
    s.seq("BATCH", BATCH)
    s.seq("PWR_LO", fb.pwr_lo)
    s.seq("PWR_HI", fb.pwr_hi)
    s.seq("HYST_ENTER", fb.hyst_enter)
    s.seq("HYST_EXIT", fb.hyst_exit)
    s.seq("FILL_MARK", fb.fill_mark)
    s.spad("CAP_BASE", RING[0])
    s.spad("CAP_SIZE", RING[1])
    s.spad("CAP_MODE", capture.MODE_OUTPUT)
    s.spad("SRC_BASE", SRC_BASE)
    s.spad("SRC_COUNT", COUNT)
    s.commit(caplib.SEQ)
    s.expect(caplib.A_CST, 0, 0x000FFF00, "no_commit_refused")
    s.add("load", "%x" % IMAGE[0], 0, caplib.LOAD_OK)
    s.add("load", "%x" % IMAGE[1], 1, caplib.LOAD_OK)
    s.counters("src_before")
    s.add("capture", "%x" % RING[0], "%x" % RING[1], "%x" % capture.record_length(STEP))
    s.add("poll", 100)
    s.write(caplib.A_IRQ_STATUS, 0xFFFFFFFF)
    s.write(caplib.A_SRC_START, 1)
    s.add("wait_bit", "%04x" % caplib.A_SPAD_STATUS, 14, 0, 100000, "src_done")
    s.add("serve")
    s.read(caplib.A_SPAD_STATUS, "src_status")
    s.read(caplib.A_IRQ_STATUS, "src_irq")
    s.counters("src")
    s.save(os.path.join(args.out, "script.txt"))

    expected = {"stream": [complex(v) for v in stream], "fb": fb, "nets": nets}
    with open(os.path.join(args.out, "expected.pkl"), "wb") as handle:
        pickle.dump(expected, handle)
    print("gen: script of %d lines" % len(s.lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
