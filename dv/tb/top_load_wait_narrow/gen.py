#!/usr/bin/env python3
"""Script, stream and networks of a bank load during a memory-sourced run with a narrow layer."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
import srclib  # noqa: E402
from caplib import bank, capture  # noqa: E402

IMAGE = (0x0010_0000, 0x0011_0000)
SRC_BASE = 0x0080_0000
RING = (0x00C0_0000, 128 * 64)
A_LOAD_ADDR = caplib.BASE_SPAD + caplib.SEC_CTL + 0x000
A_LOAD_START = caplib.BASE_SPAD + caplib.SEC_CTL + 0x004
COUNT, K1, STEP, BATCH = 120, 4, 2, 1
# Two layers in each bank, the hidden one a single output
SIZES = ([K1, 1, STEP], [K1, 1, STEP])
# Clocks from SRC_START to the load request, while batches of both banks are queued
LOAD_AT = 300
LEVELS = (30, 3)


def wait_bound(networks):
    """Load wait bound W of the interface specification for both banks valid."""
    steps = 0
    for sizes in networks:
        for layer in range(len(sizes) - 1):
            k, n = sizes[layer], sizes[layer + 1]
            wait = n + 16 if layer == len(sizes) - 2 else max(13, n)
            steps += k + (max(0, wait - k) + 1) // 2
    return 9 * steps + max(sizes[-1] for sizes in networks) + 14


def source_samples(rng):
    """Sample stream whose windows lie inside or below the power range, so both banks run."""
    length = 2 * STEP * (COUNT - 1) + K1
    level = np.repeat(rng.choice(LEVELS, size=COUNT + 1, p=[0.7, 0.3]), 2 * STEP)[:length, None]
    mag = rng.integers(np.maximum(1, level // 2), level + 1, size=(length, 2))
    values = mag * rng.choice([-1, 1], size=(length, 2))
    return values[:, 0] + 1j * values[:, 1]


def main():
    args = srclib.arguments(__doc__)
    rng = np.random.default_rng(args.seed * 41 + args.lanes)
    nets = {b: caplib.random_network(rng, SIZES[b], [1, 0]) for b in (0, 1)}
    samples = source_samples(rng)
    caplib.write_memory(args.out, [(IMAGE[0], nets[0]), (IMAGE[1], nets[1])],
                        [(SRC_BASE, capture.stream_beats(samples))])
    fb = bank.FallbackConfig(pwr_lo=64, pwr_hi=4096, hyst_enter=1, hyst_exit=1, fill_mark=0xFFFF)
    print("gen: %d windows of K1 %d at STEP %d, BATCH %d, layers %s and %s, wait bound %d clocks"
          % (COUNT, K1, STEP, BATCH, SIZES[0], SIZES[1], wait_bound(SIZES)), flush=True)

    # Set the geometry, fallback on the power metric and output capture
    s = caplib.Script()
    s.add("memory", "mem.hex")
    s.say("K1 %d, LEAD 0, STEP %d, BATCH %d, %d windows from memory" % (K1, STEP, BATCH, COUNT))
    s.seq("K1", K1)
    s.seq("LEAD", 0)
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
    s.write(caplib.A_CAP_RD, 0)
    s.commit(caplib.SEQ)
    s.read(caplib.A_CST, "cst")

    # Load both banks, bank 0 primary with fallback on
    s.add("load", "%x" % IMAGE[0], 0, caplib.LOAD_OK)
    s.add("load", "%x" % IMAGE[1], 1, caplib.LOAD_OK)
    s.write(caplib.A_SEQ_CTL, 0x2)
    s.add("memtiming", 20, 90, 100)
    s.add("writetiming", 100, 100, 1, 8, 0)
    s.counters("before")
    s.add("capture", "%x" % RING[0], "%x" % RING[1], "%x" % capture.record_length(STEP))
    s.add("poll", 64)
    s.write(caplib.A_IRQ_STATUS, 0xFFFFFFFF)
    s.write(caplib.A_SRC_START, 1)

    # Load bank 1 again with its own image while windows of both banks run
    s.add("wait", LOAD_AT)
    s.say("load of bank 1, which is not primary, during the run")
    s.write(A_LOAD_ADDR, IMAGE[1])
    s.write(A_LOAD_START, 0x100 | 1)
    s.add("wait_bit_soft", "%04x" % srclib.A_SPAD_STATUS, srclib.BIT_SRC_BUSY, 0, 100000,
          "run_end")
    s.add("wait_bit_soft", "%04x" % srclib.A_SPAD_STATUS, 4, 0, 40000, "load_end")
    s.add("serve")
    s.read(srclib.A_SPAD_STATUS, "run_status")
    s.read(caplib.A_IRQ_STATUS, "run_irq")
    s.read(caplib.A_CAP_SEQ, "run_seq")
    s.counters("after")
    srclib.save(args.out, s, {"nets": nets, "samples": [complex(v) for v in samples]})
    return 0


if __name__ == "__main__":
    sys.exit(main())
