#!/usr/bin/env python3
"""Erased headers and losses of lock by RELOCK, str_lock or an input stop."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import (CASES, EVENT_FRAMES, EVENTS, FRAMES, IDLE_CLOCKS, LEAD, OP_IDLE,  # noqa: E402
                    OP_RELOCK, OP_STR_UNLOCK, STR_LOW_CLOCKS, mode_of)

# A stimulus mark that only splits the clocks, replaced below
OP_MARK = 0x100


def main():
    args = fsclib.parse_args()
    if args.case not in CASES:
        fsclib.fail("unknown case %s" % args.case)
    rng = np.random.default_rng(args.seed)
    fmt = fsclib.default_format()
    fsclib.write_cfg(args.out, fmt)
    frame_len = fmt.frame_len

    # Erase the headers and place the events
    erase = []
    marks = {}
    for frame, (name, erased, pos) in zip(EVENT_FRAMES, EVENTS):
        if erased is not None:
            start = LEAD + (frame + erased) * frame_len + fmt.uw_len
            erase.append((start, 4 * fmt.hdr_rep))
        # Two T/2 items per symbol, and the clock of the event starts at its item
        marks[2 * (LEAD + frame * frame_len + pos)] = name
    stream = fsclib.Stream()
    fsclib.add_segment(stream, fmt, [mode_of(f) for f in range(FRAMES)], rng, esn0_db=20.0,
                       freq=0.002, lead=LEAD, erase=erase, dense=True)
    op = OP_RELOCK if args.case == "relock" else OP_MARK
    for index in marks:
        stream.ops[index] = stream.ops.get(index, 0) | op
    fsclib.write_stim(args.out, stream, args.lanes, rng)
    np.save(os.path.join(args.out, "modes.npy"), np.array([mode_of(f) for f in range(FRAMES)]))

    # Lower str_lock from the clock of the event, or stop the input before it and raise the
    # input-idle flag in the next clock
    path = os.path.join(args.out, "stim.txt")
    with open(path) as handle:
        lines = handle.read().splitlines()
    empty = " ".join(["0 0"] + ["0 0 0"] * args.lanes)
    idle = " ".join(["%x 0" % OP_IDLE] + ["0 0 0"] * args.lanes)
    out = []
    low = 0
    for line in lines:
        fields = line.split()
        code = int(fields[0], 16)
        if code & OP_MARK:
            code &= ~OP_MARK
            if args.case == "str_fall":
                low = STR_LOW_CLOCKS
            else:
                out.extend([idle] * IDLE_CLOCKS + [empty] * 16)
        if low:
            code |= OP_STR_UNLOCK
            low -= 1
        fields[0] = "%x" % code
        out.append(" ".join(fields))
    with open(path, "w") as handle:
        handle.write("\n".join(out) + "\n")
    for frame, (name, _, pos) in zip(EVENT_FRAMES, EVENTS):
        print("%s in frame %d at position %d: %s" % (args.case, frame, pos, name), flush=True)


if __name__ == "__main__":
    main()
