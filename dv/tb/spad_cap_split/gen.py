#!/usr/bin/env python3
"""Input-mode capture windows and their expected records for the split-record test."""

import argparse
import json
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from pkd_model import capture  # noqa: E402

K1_VALUES = range(4, 65, 4)
RING_LINES = 203
PAGE_LINES = capture.PAGE // capture.LINE
DESC_N = 16

# Window kinds as the capture reader sends them
NORMAL = 0
ZERO = 1
TAGGED = 2
VOID_FIRST = 3
VOID_LATE = 4

# Settings of the two passes: memory ready percentages, response latency, reader delay, input pace
PASSES = {
    "clean": dict(aw_pct=60, w_pct=60, b_lat=40, read_delay=20, pace=True),
    "stress": dict(aw_pct=30, w_pct=35, b_lat=90, read_delay=400, pace=False),
}


def signed8(value):
    return value - 256 if value >= 128 else value


def word_samples(word):
    """Four samples of a store word, sample k at bits 16k, real part in the low byte."""
    out = []
    for k in range(4):
        part = (word >> (16 * k)) & 0xFFFF
        out.append(complex(signed8(part & 0xFF), signed8(part >> 8)))
    return out


def make_phase(rng, index, k1, name, frames):
    cfg = PASSES[name]
    lines = capture.record_length(k1) // capture.LINE

    # Place the ring so a 4 KB boundary lies at an odd line offset below 10
    below = 1 + 2 * (index % 5)
    base = PAGE_LINES * (8 + 8 * index) - below
    count = int(2.5 * RING_LINES / lines / 0.85) + 1

    windows = []
    records = {}
    voids = []
    frame_left = 0
    frame_index = 0
    desc = 0
    for seq in range(count):
        if frame_left == 0:
            frame_left = int(rng.integers(3, 13))
            frame_index = 0
            desc = int(rng.integers(0, DESC_N))
        fstart = frame_index == 0
        draw = rng.random()
        kind = (VOID_FIRST if draw < 0.05 else VOID_LATE if draw < 0.10 else ZERO if draw < 0.16
                else TAGGED if draw < 0.24 else NORMAL)
        bank = int(rng.integers(0, 2))
        words = [int.from_bytes(rng.bytes(8), "little")
                 for _ in range(1 if kind == VOID_FIRST else k1 // 4)]

        # Space the windows so the writer keeps up in the clean pass
        if cfg["pace"]:
            lead = int(rng.integers(14 * lines + 8, 30 * lines + 12))
            gaps = [lead] + [int(rng.integers(0, 3)) if rng.random() < 0.3 else 0
                             for _ in words[1:]]
        else:
            gaps = [0] * len(words)
        windows.append(dict(kind=kind, bank=bank, desc=desc, fstart=int(fstart), words=words,
                            gaps=gaps))

        # Build the record the specification asks for
        if kind in (VOID_FIRST, VOID_LATE):
            voids.append(seq)
        else:
            values = [0j] * k1 if kind == ZERO else [s for w in words for s in word_samples(w)]
            record = capture.Record(sequence=seq, frame=frames[desc], window=frame_index % 256,
                                    mode=capture.MODE_INPUT, bank=bank,
                                    erased=kind in (ZERO, TAGGED), values=values)
            records[seq] = record.pack().hex()
        frame_index += 1
        frame_left -= 1

    settings = dict(name=name, k1=k1, lines=lines, base=base, size=RING_LINES, count=count,
                    aw_pct=cfg["aw_pct"], w_pct=cfg["w_pct"], b_lat=cfg["b_lat"],
                    read_delay=cfg["read_delay"], clean=int(name == "clean"))
    return settings, windows, records, voids


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed * 131 + 7)
    frames = [int(rng.integers(0, 1 << 16)) for _ in range(DESC_N)]

    # Draw both passes for every legal K1
    phases = []
    for name in ("clean", "stress"):
        for k1 in K1_VALUES:
            phases.append(make_phase(rng, len(phases), k1, name, frames))

    # Write the stimulus for the testbench and the expectation for the check
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "windows.txt"), "w") as handle:
        handle.write(" ".join("%x" % f for f in frames) + "\n")
        handle.write("%d\n" % len(phases))
        for settings, windows, _, _ in phases:
            handle.write("%d %d %d %d %d %d %d %d %d\n" % (
                settings["k1"], settings["base"], settings["size"], settings["count"],
                settings["aw_pct"], settings["w_pct"], settings["b_lat"], settings["read_delay"],
                settings["clean"]))
            for window in windows:
                handle.write("%d %d %d %d %d\n" % (window["kind"], window["bank"], window["desc"],
                                                   window["fstart"], len(window["words"])))
                for gap, word in zip(window["gaps"], window["words"]):
                    handle.write("%d %016x\n" % (gap, word))
    expect = [dict(settings, records=records, voids=voids)
              for settings, _, records, voids in phases]
    with open(os.path.join(args.out, "expect.json"), "w") as handle:
        json.dump(expect, handle)
    for settings, windows, records, voids in phases:
        print("gen: %-6s K1 %2d, %d-line records, ring at line %d, %d windows, %d void" % (
            settings["name"], settings["k1"], settings["lines"], settings["base"],
            settings["count"], len(voids)))


if __name__ == "__main__":
    main()
