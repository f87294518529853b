#!/usr/bin/env python3
"""Script, sample streams and networks of the top-level memory-sourced capture test."""

import argparse
import os
import pickle
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
from caplib import bank, capture  # noqa: E402

IMAGE = (0x0001_0000, 0x0002_0000, 0x0003_0000)
RING = ((0x000A_0000, 64 * 12), (0x000E_0F80, 128 * 20))
SRC_BASE = (0x000C_0000, 0x000D_0000)
RUNS = ((64, 48, 16), (40, 64, 32))
ERROR_BURST = 5


def source_samples(rng, count, k1, step):
    """Sample stream of a run, segments in and out of the power range in runs."""
    length = 2 * step * (count - 1) + k1
    stream = np.zeros(length, dtype=complex)
    seg = 2 * step
    level = 30
    for start in range(0, length, seg):
        if rng.random() < 0.2:
            level = int(rng.choice([30, 3, 120], p=[0.6, 0.2, 0.2]))
        size = min(seg, length - start)
        mag = rng.integers(max(1, level // 2), level + 1, size=(size, 2))
        sign = rng.choice([-1, 1], size=(size, 2))
        values = np.clip(mag * sign, -128, 127)
        stream[start:start + size] = values[:, 0] + 1j * values[:, 1]
    return stream


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed * 31 + args.lanes)

    # Networks: ReLU and the table in different layers, a linear one, and four of the largest size
    reference = caplib.random_network(rng, [48, 32, 32, 16], [1, 2, 0])
    linear = caplib.random_network(rng, [48, 16], [0])
    largest = caplib.random_network(rng, [64, 32, 32, 32, 32], [2, 1, 0, 2])

    # Streams, and the read error on one burst of the first
    streams = []
    runs = []
    for index, (count, k1, step) in enumerate(RUNS):
        stream = source_samples(rng, count, k1, step)
        streams.append((SRC_BASE[index], capture.stream_beats(stream)))
        runs.append({"stream": [complex(v) for v in stream], "count": count, "k1": k1,
                     "step": step, "erased": []})
    bursts = capture.source_bursts(SRC_BASE[0], len(runs[0]["stream"]))
    error_burst = bursts[ERROR_BURST]
    runs[0]["erased"] = capture.erased_by_burst(SRC_BASE[0], error_burst, RUNS[0][0], 48, 16)
    caplib.write_memory(args.out, [(IMAGE[0], reference), (IMAGE[1], linear),
                                   (IMAGE[2], largest)], streams)
    print("gen: runs of %d and %d windows, read error on burst %s erasing windows %s"
          % (RUNS[0][0], RUNS[1][0], error_burst, runs[0]["erased"]))

    # First run: reference network, banks by the power metric, read error, ring held full
    fb = bank.FallbackConfig(pwr_lo=64, pwr_hi=4096, hyst_enter=2, hyst_exit=2, fill_mark=0xFFFF)
    s = caplib.Script()
    s.add("memory", "mem.hex")
    s.say("first run: reference network with ReLU and table, read error, full ring")
    s.seq("PWR_LO", fb.pwr_lo)
    s.seq("PWR_HI", fb.pwr_hi)
    s.seq("HYST_ENTER", fb.hyst_enter)
    s.seq("HYST_EXIT", fb.hyst_exit)
    s.seq("FILL_MARK", fb.fill_mark)
    s.spad("CAP_BASE", RING[0][0])
    s.spad("CAP_SIZE", RING[0][1])
    s.spad("CAP_MODE", capture.MODE_OUTPUT)
    s.spad("SRC_BASE", SRC_BASE[0])
    s.spad("SRC_COUNT", RUNS[0][0])
    s.commit(caplib.SEQ)
    s.expect(caplib.A_CST, 0, 0x000FFF00, "no_commit_refused")
    s.add("load", "%x" % IMAGE[0], 0, caplib.LOAD_OK)
    s.add("load", "%x" % IMAGE[1], 1, caplib.LOAD_OK)
    s.counters("src1_before")
    s.add("capture", "%x" % RING[0][0], "%x" % RING[0][1], "%x" % capture.record_length(16))
    s.add("poll", 100)
    s.add("capture_hold", 1)
    s.add("error", "%x" % error_burst[0], "%x" % (error_burst[0] + 16 * error_burst[1] - 1), 3)
    s.write(caplib.A_IRQ_STATUS, 0xFFFFFFFF)
    s.write(caplib.A_SRC_START, 1)
    s.add("wait", 6000)
    s.read(caplib.A_CAP_SEQ, "src1_held_seq")
    s.add("capture_hold", 0)
    s.add("wait_bit", "%04x" % caplib.A_SPAD_STATUS, 14, 0, 400000, "src1_done")
    s.add("serve")
    s.read(caplib.A_SPAD_STATUS, "src1_status")
    s.read(caplib.A_IRQ_STATUS, "src1_irq")
    s.counters("src1")
    s.add("clear_errors")

    # Second run: four layers of 64 inputs and 32 outputs on bank 1 alone
    s.say("second run: four layers of the largest size")
    s.seq("K1", 64)
    s.seq("STEP", 32)
    s.spad("CAP_BASE", RING[1][0])
    s.spad("CAP_SIZE", RING[1][1])
    s.spad("SRC_BASE", SRC_BASE[1])
    s.spad("SRC_COUNT", RUNS[1][0])
    s.write(caplib.A_CAP_RD, 0)
    s.commit(caplib.SEQ)
    s.expect(caplib.A_CST, 0, 0x000FFF00, "no_commit_refused")
    s.write(caplib.A_SEQ_CTL, 0x0)
    s.add("load", "%x" % IMAGE[2], 1, caplib.LOAD_OK)
    s.write(caplib.A_SEQ_CTL, 0x1)
    s.counters("src2_before")
    s.add("capture", "%x" % RING[1][0], "%x" % RING[1][1], "%x" % capture.record_length(32))
    s.write(caplib.A_IRQ_STATUS, 0xFFFFFFFF)
    s.write(caplib.A_SRC_START, 1)
    s.add("wait_bit", "%04x" % caplib.A_SPAD_STATUS, 14, 0, 400000, "src2_done")
    s.add("serve")
    s.read(caplib.A_SPAD_STATUS, "src2_status")
    s.read(caplib.A_IRQ_STATUS, "src2_irq")
    s.counters("src2")

    # A start while capture is off is refused
    s.say("SRC_START refused with CAP_MODE 0")
    s.spad("CAP_MODE", capture.MODE_OFF)
    s.commit(caplib.SEQ)
    s.write(caplib.A_IRQ_STATUS, 0xFFFFFFFF)
    s.write(caplib.A_SRC_START, 1)
    s.add("wait", 40)
    s.expect(caplib.A_SPAD_STATUS, 3 << 16, 3 << 16, "src_refused")
    s.expect(caplib.A_IRQ_STATUS, 1 << caplib.IRQ["SRC_ERR"], 1 << caplib.IRQ["SRC_ERR"],
             "src_err_irq")
    s.counters("refused")
    s.save(os.path.join(args.out, "script.txt"))

    expected = {"lanes": args.lanes, "cols": 4 * args.lanes, "runs": runs, "fb": fb,
                "nets": [{0: reference, 1: linear}, {0: reference, 1: largest}],
                "rings": RING, "error_burst": error_burst}
    with open(os.path.join(args.out, "expected.pkl"), "wb") as handle:
        pickle.dump(expected, handle)
    print("gen: script of %d lines" % len(s.lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
