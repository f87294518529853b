#!/usr/bin/env python3
"""Frames through the frame sync unit into the sequencer from a clean start, at small-build rates
with 32-symbol and 128-symbol unique words, with the unique word of the frame in which lock would be
declared missing, and with timing slips on and next to the first symbol of the frame in which lock is
declared and of later frames."""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "fsc_common"))
sys.path.insert(0, os.path.join(HERE, "..", "seq_common"))
import fsclib  # noqa: E402
import seqlib  # noqa: E402
from pkd_model import waveform as wf  # noqa: E402

FRAME_LEN = 512
HDR_REP = 3
PILOT_LEN = 8
PILOT_SPACING = 100
LEAD = 40
TAIL = 200
IDLE_CLOCKS = 1500
UW_128 = 0x6B1D4F2A_93C85E17_1EE69D58_F3C2A64B

# Slips as (frame, position, kind) of the missing or repeated symbol. The lock frame is frame 2. A
# skip of the last symbol of a frame puts the next frame's first item at position 0 with a step of
# 2, and skips of the symbols before and after a frame start give two skip marks in a row.
SKIP_START = [(2, 0, "skip"), (4, FRAME_LEN - 1, "skip"), (5, FRAME_LEN - 2, "skip"),
              (6, 0, "skip")]
INSERT_START = [(2, 0, "insert"), (4, 0, "skip"), (4, 1, "insert"),
                (5, FRAME_LEN - 1, "insert")]

# Name, unique-word length, T/2 items per clock, frames, frame whose unique word is removed, slips
SCENARIOS = [
    ("uw32", 32, 0.9, 7, None, []),
    ("uw128", 128, 0.9, 7, None, []),
    ("uw32_miss", 32, 0.9, 9, 2, []),
    ("uw128_miss", 128, 0.3, 9, 2, []),
    ("uw32_skip0", 32, 0.9, 8, None, SKIP_START),
    ("uw128_insert0", 128, 0.9, 8, None, INSERT_START),
]


def pack(stream, rng, rate, lanes):
    """One item in a clock with probability rate, then the input-idle flag."""
    lines = []
    index = 0
    total = len(stream.i)
    while index < total:
        if rng.random() < rate:
            flag = stream.tag[index] | (stream.mid[index] << 1) | (stream.slip[index] << 2)
            lines.append((0, [(stream.i[index] & 0xFFFF, stream.q[index] & 0xFFFF, flag)]))
            index += 1
        else:
            lines.append((0, []))
    lines += [(0x40, [])] * IDLE_CLOCKS
    text = []
    for op, fields in lines:
        parts = ["%x %x" % (op, len(fields))]
        for lane in range(lanes):
            parts.append("%x %x %x" % fields[lane] if lane < len(fields) else "0 0 0")
        text.append(" ".join(parts))
    return text


def scenario(out, lanes, rng, name, uw_len, rate, frames, kill, slips):
    pattern = UW_128 if uw_len == 128 else UW_128 & ((1 << 64) - 1)
    fmt = fsclib.default_format(frame_len=FRAME_LEN, uw_len=uw_len, uw_pattern=pattern,
                                hdr_rep=HDR_REP, pilot_len=PILOT_LEN, pilot_spacing=PILOT_SPACING,
                                mode_table=tuple([wf.MOD_QPSK] * 16))
    modes = [k % 16 for k in range(frames + 1)]
    stream = fsclib.Stream()
    kill_uw = () if kill is None else (kill,)
    places = [(LEAD + frame * FRAME_LEN + pos, kind) for frame, pos, kind in slips]
    fsclib.add_segment(stream, fmt, modes, rng, esn0_db=30.0, freq=0.0, phase0=0.3, lead=LEAD,
                       kill_uw=kill_uw, slips=places)
    # Stop the input part way into the last frame, so the input-idle flush completes it
    shift = sum(1 if kind == "insert" else -1 for _, _, kind in slips)
    keep = 2 * (LEAD + frames * FRAME_LEN + TAIL + shift)
    for field in ("i", "q", "tag", "mid", "slip", "kind", "pos", "frame", "sym"):
        setattr(stream, field, getattr(stream, field)[:keep])
    cfg = seqlib.Config(lanes, frame_len=FRAME_LEN, uw_len=uw_len, hdr_rep=HDR_REP,
                        pilot_len=PILOT_LEN, pilot_spacing=PILOT_SPACING, net="select_on",
                        drop_ok=1)
    layers = seqlib.network(cfg, rng)
    # The harness reads each pattern word as a signed 32-bit number
    words = {}
    for k in range(4):
        word = (pattern >> (32 * k)) & 0xFFFFFFFF
        words["uw_pat%d" % k] = word - (1 << 32) if word >= 1 << 31 else word
    words["expect"] = (frames + 1) * FRAME_LEN
    folder = os.path.join(out, name)
    seqlib.write_run(folder, cfg, [], layers, [], params_extra=words)
    lines = pack(stream, rng, rate, lanes)
    with open(os.path.join(folder, "stim.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    np.savez(os.path.join(folder, "truth.npz"),
             sym=np.array(stream.sym)[0::2], frame=np.array(stream.frame)[0::2],
             pos=np.array(stream.pos)[0::2], kind=np.array(stream.kind)[0::2],
             layout=fmt.layout(), frames=frames, kill=-1 if kill is None else kill,
             uw_len=uw_len,
             slips=np.array([(frame, pos, kind == "skip") for frame, pos, kind in slips],
                            dtype=np.int64).reshape(-1, 3))
    print("gen: %s, %d-symbol unique word, %.2f items per clock, %d frames and %d symbols, "
          "unique word removed in frame %s, slips %s, %d clocks"
          % (name, uw_len, rate, frames, TAIL, kill, slips, len(lines)), flush=True)


def main():
    args = fsclib.parse_args()
    with open(os.path.join(args.out, "scenarios.txt"), "w") as handle:
        for number, (name, uw_len, rate, frames, kill, slips) in enumerate(SCENARIOS):
            rng = np.random.default_rng(args.seed + 100 * args.lanes + 1000 * number)
            scenario(args.out, args.lanes, rng, name, uw_len, rate, frames, kill, slips)
            handle.write(name + "\n")


if __name__ == "__main__":
    main()
