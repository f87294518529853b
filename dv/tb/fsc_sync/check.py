#!/usr/bin/env python3
"""Checks of the frame sync test."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import (FLIP_FRAMES, HDR_ERASED_FRAME, KILL_FROM, MISS_N, MODES, PAGE1_TABLE,  # noqa: E402
                    SLIP_MODES)

CONFIRM_N = 2
UW_LEN = 64


def check_noise(res, events):
    names = [name for _, name, _ in events]
    if "lock" in names or np.any(res["lock"] == 1):
        fsclib.fail("noise: frame sync locked on noise")
    candidates = sum(1 for _, name, value in events if name == "state" and value[0] == 1)
    rejected = names.count("unconfirmed")
    if candidates == 0 or rejected == 0:
        fsclib.fail("noise: the injected unique word was never a candidate")
    print("noise: %d candidates, %d rejected, never locked" % (candidates, rejected), flush=True)


def check_modes(res, truth, events):
    fsclib.check_lock_start("modes", res, truth, CONFIRM_N, UW_LEN)
    tables = (fsclib.MODE_TABLE, PAGE1_TABLE)
    locked = np.nonzero((res["lock"] == 1) & (truth["kind"] == 3))[0]
    frames_seen = set()
    for k in locked:
        fields = fsclib.desc_fields(int(res["dtab"][k]))
        want = int(truth["mode"][k])
        frame = int(truth["frame"][k])
        page = sum(1 for f in FLIP_FRAMES if frame >= f) % 2
        if fields["page"] != page:
            fsclib.fail("modes: data item %d of frame %d reads page %d, expected %d"
                        % (k, frame, fields["page"], page))
        if fields["mode"] != want or fields["mod"] != tables[page][want]:
            fsclib.fail("modes: data item %d of frame %d reads mode %d modulation %d, sent mode %d"
                        % (k, frame, fields["mode"], fields["mod"], want))
        frames_seen.add(frame)
    print("modes: %d data items of frames %s read their own mode" % (len(locked), sorted(frames_seen)),
          flush=True)
    # The frame in which lock is declared takes its entry at its start as a tentative frame
    starts = sum(1 for _, name, _ in events if name == "frame_start")
    expect = len(MODES) - CONFIRM_N
    if starts != expect:
        fsclib.fail("modes: %d descriptor pulses for %d frames started in lock or tentatively"
                    % (starts, expect))
    pages = [v[0] for _, name, v in events if name == "frame_start"]
    want_pages = [sum(1 for f in FLIP_FRAMES if frame >= f) % 2
                  for frame in range(CONFIRM_N, len(MODES))]
    if pages != want_pages:
        fsclib.fail("modes: descriptor pulse pages %s, expected %s" % (pages, want_pages))
    print("modes: %d frames started in lock or tentatively, one descriptor pulse each, pages %s"
          % (starts, pages), flush=True)


def check_slips(res, truth):
    first = fsclib.check_lock_start("slips", res, truth, CONFIRM_N, UW_LEN)
    if np.any(res["lock"][first:] == 0):
        fsclib.fail("slips: lock dropped")
    lo, hi = fsclib.frame_range(truth, CONFIRM_N + 1)
    fsclib.check_layout(res, truth, lo, hi, "slips")
    marked = int(np.count_nonzero(res["slip"][lo:hi]))
    print("slips: %d slip markers passed with the flywheel aligned" % marked, flush=True)

    # A header voted on erased symbols keeps the previous mode and erases its frame's data
    for frame in (HDR_ERASED_FRAME - 1, HDR_ERASED_FRAME, HDR_ERASED_FRAME + 1):
        data = np.nonzero((truth["frame"] == frame) & (truth["kind"] == 3))[0]
        data = data[data >= first]
        data = data[data < len(res["lock"])]
        if len(data) == 0:
            fsclib.fail("slips: no data items of frame %d" % frame)
        modes = {fsclib.desc_fields(int(res["dtab"][k]))["mode"] for k in data}
        sent = SLIP_MODES[frame]
        want = SLIP_MODES[frame - 1] if frame == HDR_ERASED_FRAME else sent
        untagged = int(np.count_nonzero(res["tag"][data] == 0))
        if modes != {want}:
            fsclib.fail("slips: data items of frame %d read modes %s, expected %d"
                        % (frame, sorted(modes), want))
        if frame == HDR_ERASED_FRAME and untagged:
            fsclib.fail("slips: %d data items of frame %d, whose header was erased, are not tagged"
                        % (untagged, frame))
        if frame != HDR_ERASED_FRAME and np.any(res["tag"][data] != truth["tag"][data]):
            fsclib.fail("slips: data items of frame %d are tagged where nothing was erased" % frame)
        print("slips: frame %d (sent mode %d) reads mode %d, %d of %d data items tagged"
              % (frame, sent, want, len(data) - untagged, len(data)), flush=True)


def check_relock(res, truth):
    fsclib.check_lock_start("reset", res, truth, CONFIRM_N, UW_LEN)
    lo, hi = fsclib.frame_range(truth, CONFIRM_N + 1)
    fsclib.check_layout(res, truth, lo, hi, "reset")


def check_segment(label, res, truth, lo, hi, kill_from=None):
    frame = truth["frame"][lo:hi]
    pos = truth["pos"][lo:hi]
    lock = res["lock"][lo:hi]
    on = np.nonzero(lock == 1)[0]
    if len(on) == 0:
        fsclib.fail("%s: never locked" % label)
    first = on[0]
    if frame[first] != CONFIRM_N or pos[first] < UW_LEN - 1:
        fsclib.fail("%s: lock began in frame %d at position %d, expected frame %d after its unique word"
                    % (label, frame[first], pos[first], CONFIRM_N))
    print("%s: lock began in frame %d at position %d" % (label, frame[first], pos[first]), flush=True)
    start = lo + np.nonzero(frame == CONFIRM_N + 1)[0][0]
    settled = lo + np.nonzero(frame == CONFIRM_N + 2)[0][0]
    if kill_from is None:
        stop = hi
    else:
        last = on[-1]
        expect = kill_from + MISS_N - 1
        if frame[last] != expect or pos[last] < UW_LEN - 1:
            fsclib.fail("%s: lock ended in frame %d at position %d, expected frame %d"
                        % (label, frame[last], pos[last], expect))
        if np.any(lock[first:last + 1] == 0):
            fsclib.fail("%s: lock dropped before the programmed misses" % label)
        print("%s: lock ended in frame %d after %d missed unique words" % (label, frame[last], MISS_N),
              flush=True)
        stop = lo + np.nonzero(frame == expect)[0][0]
    fsclib.check_layout(res, truth, start, stop, label)
    select = np.arange(settled, stop)
    select = select[(truth["kind"][select] == 2) & (truth["mid"][select] == 0)]
    err = fsclib.block_phase_errors(res, truth, select)
    worst = np.degrees(np.max(np.abs(err)))
    print("%s: %d pilot blocks in lock, largest block phase error %.2f degrees" % (label, len(err), worst),
          flush=True)
    if worst > 10.0:
        fsclib.fail("%s: pilot block phase error %.2f degrees above 10" % (label, worst))


def main():
    args = fsclib.parse_args()
    parts = fsclib.segments(args.out)
    check_noise(parts[0][0], parts[0][2])
    check_modes(*parts[1])
    check_slips(parts[2][0], parts[2][1])
    check_relock(parts[3][0], parts[3][1])
    check_segment("edge +", parts[4][0], parts[4][1], 0, len(parts[4][0]["cycle"]))
    check_segment("edge -", parts[5][0], parts[5][1], 0, len(parts[5][0]["cycle"]), KILL_FROM)
    locks = sum(1 for _, name, _ in parts[5][2] if name == "lock")
    unlocks = sum(1 for _, name, _ in parts[5][2] if name == "unlock")
    if locks != 1 or unlocks != 1:
        fsclib.fail("edge -: expected one lock and one unlock event, saw %d and %d" % (locks, unlocks))
    print("TEST PASSED")


if __name__ == "__main__":
    main()
