#!/usr/bin/env python3
"""Stimulus for the frame sync model comparison"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                "..", "..", "model"))
from pkd_model import fsc, waveform  # noqa: E402

AMP = 12000.0
FREQ = 0.002
PHASE0 = 0.3
LEAD = 300
TAIL = 120
MODES = [0, 3, 0, 3, 3, 0, 2, 1, 3, 0, 1, 3, 0, 2]
RESET_AT = (7, 600)
SLIPS = {(4, 400): fsc.SLIP_SKIP, (5, 500): fsc.SLIP_INSERT,
         (10, 450): fsc.SLIP_SKIP, (11, 350): fsc.SLIP_INSERT}
PAGE0_TABLE = [0, 1, 2, 3] * 4
PAGE1_TABLE = [3, 2, 1, 0] * 4


def config():
    return fsc.Config(frame_len=1024, uw_len=64, hdr_rep=3, pilot_len=16,
                      pilot_spacing=224, confirm_n=2, miss_n=3, fine_en=0)


def mode_word(table):
    word = 0
    for mode, modulation in enumerate(table):
        word |= modulation << (2 * mode)
    return word


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    cfg = config()

    # Build the frames
    fmt = waveform.FrameFormat(frame_len=cfg.frame_len, uw_len=cfg.uw_len,
                               uw_pattern=cfg.uw_pattern, hdr_rep=cfg.hdr_rep,
                               pilot_len=cfg.pilot_len,
                               pilot_spacing=cfg.pilot_spacing,
                               mode_table=tuple(PAGE0_TABLE))
    frames = waveform.build_frames(fmt, MODES, rng)
    qpsk = np.exp(1j * np.pi / 4) * (1 - 2 * rng.integers(0, 2, LEAD + TAIL))
    symbols = np.concatenate([qpsk[:LEAD], frames["symbols"], qpsk[LEAD:]])
    blank = np.full(LEAD, -1)
    tail = np.full(TAIL, -1)
    kind = np.concatenate([blank, frames["types"], tail])
    pos = np.concatenate([blank, frames["positions"], tail])
    number = np.concatenate([blank, frames["frames"], tail])
    mode = np.concatenate([blank, np.asarray(MODES)[frames["frames"]], tail])
    print("built %d frames, %d symbols" % (len(MODES), len(symbols)), flush=True)

    # Form the T/2 items with the carrier
    count = len(symbols)
    theta = PHASE0 + 2 * np.pi * FREQ * np.arange(count + 1)
    nxt = np.concatenate([symbols[1:], [0]])
    on = symbols * np.exp(1j * theta[:-1])
    mid = 0.5 * (symbols + nxt) * np.exp(1j * 0.5 * (theta[:-1] + theta[1:]))
    slip_at = {LEAD + f * cfg.frame_len + p: kind_ for (f, p), kind_ in SLIPS.items()}
    reset_symbol = LEAD + RESET_AT[0] * cfg.frame_len + RESET_AT[1]
    items = {name: [] for name in ("i", "q", "mid", "slip", "kind", "pos",
                                   "frame", "mode", "sym", "segment")}
    pending_skip = False
    for k in range(count):
        code = slip_at.get(k, 0)
        if code == fsc.SLIP_SKIP:
            pending_skip = True
            continue
        for repeat in range(2 if code == fsc.SLIP_INSERT else 1):
            pair = ((0, on[k], symbols[k]), (1, mid[k], 0.5 * (symbols[k] + nxt[k])))
            for is_mid, value, truth in pair:
                slip = 0
                if not is_mid and pending_skip:
                    slip = fsc.SLIP_SKIP
                    pending_skip = False
                elif not is_mid and repeat == 1:
                    slip = fsc.SLIP_INSERT
                items["i"].append(int(np.clip(np.round(value.real * AMP), -32768, 32767)))
                items["q"].append(int(np.clip(np.round(value.imag * AMP), -32768, 32767)))
                items["mid"].append(is_mid)
                items["slip"].append(slip)
                items["kind"].append(kind[k])
                items["pos"].append(pos[k])
                items["frame"].append(number[k])
                items["mode"].append(mode[k])
                items["sym"].append(truth)
                items["segment"].append(int(k >= reset_symbol))
    items = {name: np.array(value) for name, value in items.items()}
    total = len(items["i"])

    # Pack into clocks, full rate before the reset and random counts after it
    weights = np.ones(args.lanes + 1)
    weights[-1] = 3.0 * args.lanes
    weights /= weights.sum()
    lines = []
    index = 0
    in_reset = False
    while index < total:
        segment = items["segment"][index]
        if segment == 1 and not in_reset:
            for _ in range(8):
                lines.append("3 0" + " 0 0 0" * args.lanes)
            in_reset = True
        width = args.lanes if segment == 0 else int(rng.choice(args.lanes + 1, p=weights))
        stop = min(index + width, total)
        if segment == 0:
            stop = min(stop, int(np.argmax(items["segment"])) if items["segment"].any() else stop)
        fields = []
        for j in range(index, stop):
            flag = (items["mid"][j] << 1) | (items["slip"][j] << 2)
            fields.append("%x %x %x" % (items["i"][j] & 0xFFFF, items["q"][j] & 0xFFFF, flag))
        fields += ["0 0 0"] * (args.lanes - len(fields))
        lines.append("%x %x %s" % (2 * segment, stop - index, " ".join(fields)))
        index = stop
    with open(os.path.join(args.out, "stim.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    # Write registers and truth
    with open(os.path.join(args.out, "cfg.txt"), "w") as handle:
        for word in cfg.words():
            handle.write("%08x\n" % word)
        handle.write("%08x\n%08x\n" % (mode_word(PAGE0_TABLE), mode_word(PAGE1_TABLE)))
    np.savez(os.path.join(args.out, "truth.npz"), cfg=np.array(cfg.words()),
             table0=np.array(PAGE0_TABLE), table1=np.array(PAGE1_TABLE),
             amp=AMP, **items)
    print("wrote %d clocks of %d items, reset before item %d"
          % (len(lines), total, int(np.argmax(items["segment"]))), flush=True)


if __name__ == "__main__":
    main()
