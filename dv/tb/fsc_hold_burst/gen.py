#!/usr/bin/env python3
"""Frames in lock with the loop hold on, delivered in bursts as at decimated rates, or smoothly with
a FRAME commit of a new pilot spacing and a lower lead at a frame start."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import (BURST_PERIOD, BURST_SYMBOLS, CASES, FRAMES, LEAD, REF_GUARD_LSB,  # noqa: E402
                    REF_HOLD_BIT, REF_LEAD_LSB, parse_args)

OP_COMMIT = 0x80


def hold_words(fmt, lead, guard):
    words = fsclib.cfg_words(fmt)
    words[4] |= 1 << REF_HOLD_BIT
    words[5] |= guard << REF_GUARD_LSB
    words[7] |= lead << REF_LEAD_LSB
    return words


def write_words(path, words):
    with open(path, "w") as handle:
        handle.write("".join("%08x\n" % word for word in words))


def write_bursts(out, stream, lanes):
    """Every BURST_SYMBOLS symbols in a burst at full rate, one burst every BURST_PERIOD clocks."""
    empty = " ".join(["0 0"] + ["0 0 0"] * lanes)
    lines = []
    total = len(stream.i)
    index = 0
    while index < total:
        stop = min(index + 2 * BURST_SYMBOLS, total)
        used = 0
        while index < stop:
            count = min(lanes, stop - index)
            fields = []
            for j in range(index, index + count):
                flag = stream.tag[j] | (stream.mid[j] << 1) | (stream.slip[j] << 2)
                fields.append("%x %x %x" % (stream.i[j] & 0xFFFF, stream.q[j] & 0xFFFF, flag))
            fields += ["0 0 0"] * (lanes - count)
            lines.append(" ".join(["0 %x" % count] + fields))
            index += count
            used += 1
        lines.extend([empty] * (BURST_PERIOD - used))
    with open(os.path.join(out, "stim.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("wrote %d clocks of %d items in bursts of %d symbols every %d clocks" % (
        len(lines), total, BURST_SYMBOLS, BURST_PERIOD), flush=True)


def main():
    args = parse_args()
    case = CASES[args.case]
    rng = np.random.default_rng(args.seed)
    fmt = fsclib.default_format(pilot_len=case["pilot_len"], pilot_spacing=case["pilot_spacing"])
    fsclib.write_cfg(args.out, fmt)
    write_words(os.path.join(args.out, "cfg.txt"),
                hold_words(fmt, case["ref_lead"], case["ref_guard"]) +
                [fsclib.mode_word(fmt), fsclib.mode_word(fmt)])
    if "new_spacing" in case:
        new = fsclib.default_format(pilot_len=case["pilot_len"], pilot_spacing=case["new_spacing"])
        write_words(os.path.join(args.out, "cfg2.txt"),
                    hold_words(new, case["new_lead"], case["ref_guard"]))
    print("case %s: %s" % (args.case, case), flush=True)

    stream = fsclib.Stream()
    fsclib.add_segment(stream, fmt, [0] * FRAMES, rng, esn0_db=20.0, freq=0.001, lead=LEAD)
    if "new_spacing" in case:
        # Ask for the commit in frame 4, so that it applies at the start of frame 5
        at = next(k for k in range(len(stream.i)) if stream.frame[k] == 4 and stream.pos[k] == 100)
        stream.ops[at] = stream.ops.get(at, 0) | OP_COMMIT
        print("commit requested at item %d" % at, flush=True)
    if case["burst"]:
        write_bursts(args.out, stream, args.lanes)
    else:
        fsclib.write_stim(args.out, stream, args.lanes, rng)


if __name__ == "__main__":
    main()
