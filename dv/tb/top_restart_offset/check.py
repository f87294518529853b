#!/usr/bin/env python3
"""Count every unerased wrong hard decision of the restart run by its frame in the lock episode."""

import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402

LLR_W = 6


def slot_llrs(word, bits):
    """Signed LLRs of the first bits of a slot word."""
    out = []
    for k in range(bits):
        value = (word >> (LLR_W * k)) & ((1 << LLR_W) - 1)
        out.append(value - (1 << LLR_W) if value >> (LLR_W - 1) else value)
    return out


def main():
    args = toplib.parse_args(__doc__)
    folder = os.path.abspath(args.out)
    with open(os.path.join(folder, "setup.json")) as handle:
        setup = json.load(handle)
    sent = np.load(os.path.join(folder, "sent.npy"))
    trace = toplib.read_trace(os.path.join(folder, "trace.txt"))
    lanes = setup["lanes"]
    bits = setup["bits"]
    polls = trace["polls"]
    print("%s build, %.4f samples per symbol, %+.0f ppm, RESTART %.2f frames after frame lock" % (
        "small" if lanes == 1 else "large", setup["sps"], setup["ppm"], setup["restart_frames"]),
        flush=True)

    # Place every frame and compare its unerased decisions with the sent frame
    frames, failures = toplib.frames_from_beats(trace["beats"], lanes)
    toplib.place_frames(frames, sent, bits)
    toplib.infer_indices(frames, polls, setup["frame_len"] * setup["period"] / lanes)
    toplib.judge_symbols(frames, sent, bits)
    toplib.check_shape(frames, sent.shape[1], lanes, failures)
    toplib.check_placement(frames, failures)
    toplib.check_order(frames, polls, failures)
    if not frames:
        return toplib.fail("no frame received")

    # Count each wrong decision by its frame in the lock episode, a frame that follows a loss of
    # frame lock starting a new episode at 0
    faults, ties, unerased = [], [], 0
    episode = 0
    for number, frame in enumerate(frames):
        if number and toplib.lock_lost_between(polls, frames[number - 1]["end"], frame["clock"]):
            episode = 0
        elif number:
            episode += 1
        if frame["index"] < 0:
            if np.any(~frame["erased"]):
                failures.append("frame %d at clock %d matches no sent frame" % (number,
                                                                                 frame["clock"]))
            continue
        unerased += int(np.count_nonzero(~frame["erased"]))
        for position in frame["wrong"]:
            llrs = slot_llrs(frame["words"][position], bits)
            diff = int(sent[frame["index"], position] ^ frame["labels"][position])
            wrong_bits = [k for k in range(bits) if (diff >> k) & 1]
            entry = (number, int(frame["index"]), episode, int(position), llrs, wrong_bits)
            (faults if any(llrs[k] for k in wrong_bits) else ties).append(entry)
            print("  frame %d (sent frame %d, frame %d of its lock episode), data symbol %d: bits "
                  "%s wrong, LLRs %s%s" % (number, frame["index"], episode, position, wrong_bits,
                                           llrs, "" if entry in faults else ", a tie"), flush=True)
    by_episode = {}
    for entry in faults:
        by_episode[entry[2]] = by_episode.get(entry[2], 0) + 1
    print("%d unerased data symbols, %d wrong: %d with every wrong bit at LLR 0 and %d with a "
          "nonzero LLR (by frame of the lock episode %s)" % (
              unerased, len(faults) + len(ties), len(ties), len(faults),
              dict(sorted(by_episode.items()))), flush=True)

    for failure in failures:
        print("  %s" % failure)
    if faults:
        failures.append("%d unerased wrong decisions with a nonzero LLR" % len(faults))
    if failures:
        return toplib.fail("; ".join(failures))
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
