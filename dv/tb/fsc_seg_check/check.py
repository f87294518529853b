#!/usr/bin/env python3
"""Checks of the carrier segment check test."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import (CHECK_FROM, CLEAN_FRAMES, FRAME_LEN, HDR_REP, PILOT_LEN,  # noqa: E402
                    PILOT_SPACING, SEG_THRESH, UW_LEN, UW_PATTERN)
from pkd_model import fsc as frame_model  # noqa: E402

UW = 0
PILOT = 2
DATA = 3
# Bounds whose measured angle lies this close to the threshold may go either way
AMBIGUOUS = 8


def closed_entries(events):
    """Final segment verdicts of every frame, by frame number."""
    final = {}
    for _, name, values in events:
        if name == "segclose":
            _, frame, count, low, high, bad = values
            final[frame] = (count, low, high, bad)
    return final


def unjudged_words(events):
    """Descriptor index and verdict clock of each unique word whose phase the segment check does
    not judge: the first unique word after a fine stage that ended with its second step, when no
    pilot block was judged between the end of the stage and that word. The stage ends with its
    second step when its last loop update follows a pilot block's verdict."""
    ends = []
    fine_before = 0
    for clock, name, values in events:
        if name == "stat":
            fine = (values[0] >> 2) & 1
            if fine_before and not fine:
                ends.append(clock)
            fine_before = fine
    verdicts = [(clock, values) for clock, name, values in events if name == "seg"]
    loops = [clock for clock, name, _ in events if name == "loop"]
    words = []
    for end in ends:
        last = [c for c in loops if end - 8 <= c <= end]
        completed = bool(last) and any(c == last[-1] - 1 and not v[1] for c, v in verdicts)
        after = [(c, v) for c, v in verdicts if c > end]
        if completed and after and after[0][1][1]:
            words.append((after[0][1][0], after[0][0]))
    return words


def word_frames(res, words):
    """Frame number of each unjudged unique word, the latest frame of its index out before it."""
    frames = set()
    number = res["dtab"] & 0xFFFF
    for desc, clock in words:
        sel = (res["type"] == UW) & (res["cycle"] < clock) & ((number & 15) == desc)
        if np.any(sel):
            frames.add(int(number[np.nonzero(sel)[0][-1]]))
    return frames


def model_verdicts(cfg, res, truth, count, unjudged=frozenset()):
    """Verdict of every frame from the derotated unique words and pilot blocks of the output. The
    phase of a unique word of a frame in unjudged is not judged."""
    frame = res["dtab"] & 0xFFFF
    on = (truth["mid"][:count] == 0) & (res["lock"] == 1) & (res["tag"] == 0)
    uw = cfg.uw_symbols()
    period = cfg.pilot_spacing + cfg.pilot_len
    bounds = {}
    for number in np.unique(frame[on]):
        mine = on & (frame == number)
        pos = res["pos"]
        words = mine & (res["type"] == UW)
        if not np.any(words):
            continue
        y_i = uw[pos[words]] * res["i"][words]
        y_q = uw[pos[words]] * res["q"][words]
        angles = [frame_model.block_angle(y_i, y_q)]
        pilots = mine & (res["type"] == PILOT)
        block = (pos - cfg.header_end() - cfg.pilot_spacing) // period
        for k in sorted(set(block[pilots])):
            sel = pilots & (block == k)
            angles.append(frame_model.block_angle(res["i"][sel], res["q"][sel]))
        bounds[int(number)] = angles
    verdicts = {}
    for number, angles in bounds.items():
        if number + 1 not in bounds:
            continue
        closing = bounds[number + 1][0]
        every = angles + [closing]
        failed = [frame_model.bound_failed(cfg, a) for a in every]
        judged = list(every)
        if number in unjudged:
            failed[0] = False
            judged[0] = None
        if number + 1 in unjudged:
            failed[-1] = False
            judged[-1] = None
        unsure = any(abs(abs(a) - cfg.seg_thresh) <= AMBIGUOUS for a in judged if a is not None)
        verdicts[number] = (frame_model.segment_verdict(failed[:-1], failed[-1]), unsure)
    return verdicts


def main():
    args = fsclib.parse_args()
    res = fsclib.load_out(args.out)
    truth = fsclib.load_truth(args.out)
    stim = np.load(os.path.join(args.out, "stim_iq.npz"))
    events = fsclib.load_events(args.out)
    count = len(res["cycle"])
    failures = []
    final = closed_entries(events)
    judged = [v for _, name, v in events if name == "seg"]
    print("%d items out, %d bounds judged (%d untrusted), %d frames closed"
          % (count, len(judged), sum(v[2] for v in judged), len(final)), flush=True)

    # Compare the closed entries with the model's verdicts on the same derotated items
    cfg = frame_model.Config(uw_pattern=UW_PATTERN, uw_len=UW_LEN, hdr_rep=HDR_REP,
                             frame_len=FRAME_LEN, pilot_len=PILOT_LEN,
                             pilot_spacing=PILOT_SPACING, seg_thresh=SEG_THRESH)
    unjudged = word_frames(res, unjudged_words(events))
    print("unique words after the fine stage whose phase is not judged: frames %s"
          % sorted(unjudged), flush=True)
    expected = model_verdicts(cfg, res, truth, count, unjudged)
    compared = differ = unsure = 0
    for number, (verdict, ambiguous) in sorted(expected.items()):
        got = final.get(number)
        if got is None:
            continue
        if ambiguous:
            unsure += 1
            if got[0] != verdict[0]:
                failures.append("frame %d: %d bounds judged, the model has %d"
                                % (number, got[0], verdict[0]))
            continue
        compared += 1
        if tuple(int(v) for v in got) != tuple(int(v) for v in verdict):
            differ += 1
            if differ <= 5:
                failures.append("frame %d: entry closed as %s, the model gives %s"
                                % (number, got, verdict))
    print("%d closed entries equal to the model's verdicts of %d compared, %d frames with a bound "
          "within %d of the threshold" % (compared - differ, compared, unsure, AMBIGUOUS),
          flush=True)
    if compared == 0:
        failures.append("no closed entry compared with the model")

    # Take the carrier error of every locked data symbol from the rotation applied to it
    frame = truth["frame"][:count]
    pos = truth["pos"][:count]
    x = stim["i"][:count] + 1j * stim["q"][:count]
    y = res["i"] + 1j * res["q"]
    data = ((truth["kind"][:count] == DATA) & (truth["mid"][:count] == 0)
            & (truth["tag"][:count] == 0) & (res["lock"] == 1) & (frame >= CHECK_FROM)
            & (np.abs(x) > 0))
    applied = np.angle(y * np.conj(x))
    error = np.angle(np.exp(1j * (applied + truth["phase"][:count])))
    wrong = np.abs(error) > np.pi / 4

    # Apply the demapper's segment rule with the closed verdicts of the item's frame
    desc_frame = res["dtab"] & 0xFFFF
    segment = np.array([frame_model.segment_of(cfg, p) for p in pos])
    erased = res["tag"] == 1
    unjudged = np.zeros(count, dtype=bool)
    for k in np.nonzero(data)[0]:
        verdict = final.get(int(desc_frame[k]))
        if verdict is None:
            unjudged[k] = True
            continue
        if frame_model.segment_erased(verdict, int(segment[k])):
            erased[k] = True
    checked = data & ~unjudged
    last = int(frame[count - 1])
    late = data & unjudged & (frame < last)
    if np.any(late):
        failures.append("%d locked data symbols of frames before the last one without a closed "
                        "verdict" % np.count_nonzero(late))

    # Count the erased share in clean tracking and the unerased wrong symbols everywhere
    settle = checked & (frame == CHECK_FROM)
    clean = checked & (frame > CHECK_FROM) & (frame < CHECK_FROM + CLEAN_FRAMES)
    print("first frame in lock: %d locked data symbols, %d erased, %d wrong by the carrier, %d "
          "of them unerased" % (np.count_nonzero(settle), np.count_nonzero(settle & erased),
                                np.count_nonzero(settle & wrong),
                                np.count_nonzero(settle & wrong & ~erased)), flush=True)
    events_part = checked & (frame >= CHECK_FROM + CLEAN_FRAMES)
    bad = checked & wrong & ~erased
    print("clean tracking: %d locked data symbols, %d erased (%.2f%%), %d wrong by the carrier"
          % (np.count_nonzero(clean), np.count_nonzero(clean & erased),
             100.0 * np.count_nonzero(clean & erased) / max(1, np.count_nonzero(clean)),
             np.count_nonzero(clean & wrong)), flush=True)
    print("with events: %d locked data symbols, %d erased (%.2f%%), %d wrong by the carrier, "
          "%d of them unerased" % (np.count_nonzero(events_part),
                                   np.count_nonzero(events_part & erased),
                                   100.0 * np.count_nonzero(events_part & erased)
                                   / max(1, np.count_nonzero(events_part)),
                                   np.count_nonzero(events_part & wrong),
                                   np.count_nonzero(events_part & wrong & ~erased)), flush=True)
    print("%d data symbols of the last frame not judged before the end of the stream"
          % np.count_nonzero(data & unjudged & (frame == last)), flush=True)
    if np.count_nonzero(events_part & wrong) == 0:
        failures.append("no data symbol was wrong by the carrier, so the events test nothing")
    if np.any(bad):
        first = np.nonzero(bad)[0][:5]
        failures.append("%d unerased wrong data symbols, first at frames %s positions %s"
                        % (np.count_nonzero(bad), [int(v) for v in frame[first]], [int(v) for v in pos[first]]))
    for failure in failures:
        print("  %s" % failure)
    if failures:
        fsclib.fail("%d checks failed" % len(failures))
    print("TEST PASSED")


if __name__ == "__main__":
    main()
