#!/usr/bin/env python3
"""Check that the frame in which lock is declared is the first frame the sequencer delivers, also
when a timing slip falls on or next to its first symbol, that a tentative frame whose unique word is
missing leaves nothing and gives its entry back, that every delivered frame carries its own symbols in
order, and that the register block's count of frames in flight per page returns to zero, so that a
FRAME commit after a page flip applies."""

import argparse
import os
import sys

import numpy as np

CONFIRM_N = 2
FRAME_LEN = 512
STEP = 16
K1 = 48
LEAD = 8
SLIP_ERASE = 2
TAIL = 200
TYPE_DATA = 3


class Failure(Exception):
    """A failed check of one scenario."""


def fail(reason):
    raise Failure(reason)


def load_events(folder):
    events = []
    with open(os.path.join(folder, "fsc.txt")) as handle:
        for line in handle:
            parts = line.split()
            if len(parts) < 3:
                fail("%s: unparsed event line '%s'" % (folder, line.strip()))
            events.append((parts[0], int(parts[1]), [int(v) for v in parts[2:]]))
    return events


def load_frames(folder):
    """Output symbols grouped into frames from each frame start to its last symbol."""
    path = os.path.join(folder, "out.txt")
    rows = np.loadtxt(path, dtype=np.int64, ndmin=2) if os.path.getsize(path) else np.zeros((0, 9))
    frames = []
    current = None
    for row in rows:
        i, q, erase, kind, desc, _, fstart, flast, _ = (int(v) for v in row)
        if fstart:
            if current is not None:
                fail("%s: frame start inside an open frame" % folder)
            current = []
        if current is None:
            fail("%s: output symbol outside a frame" % folder)
        current.append((i, q, erase, kind, desc))
        if flast:
            frames.append(np.array(current))
            current = None
    if current is not None:
        fail("%s: the last output frame has no last symbol" % folder)
    return frames


def slip_windows(slips, lock_frame, count):
    """Symbols of the delivered frames whose window reads a sample tagged by a slip repair.

    A skip places an erased placeholder and tags SLIP_ERASE symbols on each side of it, an insert
    tags SLIP_ERASE symbols before the dropped symbol and SLIP_ERASE from the one after it on, and
    every symbol of a window with a tagged input is erased at the reset ERASE_REACH."""
    tagged = set()
    for frame, pos, is_skip in slips:
        at = (int(frame) - lock_frame) * FRAME_LEN + int(pos)
        low = at - SLIP_ERASE if is_skip else at + 1 - SLIP_ERASE
        tagged.update(range(low, at + SLIP_ERASE + 1))
    hit = np.zeros(count * FRAME_LEN, dtype=bool)
    for window in range(count * FRAME_LEN // STEP):
        first = STEP * window - LEAD // 2
        if any(first <= k < first + K1 // 2 for k in tagged):
            hit[STEP * window:STEP * (window + 1)] = True
    return hit.reshape(count, FRAME_LEN)


def check_scenario(folder, name):
    truth = dict(np.load(os.path.join(folder, "truth.npz")))
    sent_frames = int(truth["frames"])
    kill = int(truth["kill"])
    layout = truth["layout"]
    events = load_events(folder)
    frames = load_frames(folder)
    locks = [v for kind, _, v in events if kind == "lock"]
    unconfirmed = [c for kind, c, _ in events if kind == "unconfirmed"]
    tentative = [(c, v[0]) for kind, c, v in events if kind == "tentative"]
    lasts = [v for kind, _, v in events if kind == "flast"]
    reports = [(c, v[0]) for kind, c, v in events if kind == "report"]
    starts = sum(1 for kind, _, _ in events if kind == "start")
    untaken = sum(1 for kind, _, _ in events if kind == "untaken")
    busy = [v[0] for kind, _, v in events if kind == "busy"]
    print("%s: %d lock, %d unconfirmed, tentative flag %s, %d frames out" % (
        name, len(locks), len(unconfirmed), tentative, len(frames)), flush=True)

    # Acquisition at the first unique word, so lock comes in frame CONFIRM_N, or after a second
    # acquisition when the unique word of that frame is missing
    lock_frame = CONFIRM_N if kill < 0 else kill + 1 + CONFIRM_N
    want_unconfirmed = 0 if kill < 0 else 1
    if len(locks) != 1 or len(unconfirmed) != want_unconfirmed:
        fail("%s: %d locks and %d unconfirmed candidates, expected 1 and %d"
             % (name, len(locks), len(unconfirmed), want_unconfirmed))
    lock_desc = locks[0][0] % 16

    # Delivered frames are the sent frames from the frame in which lock is declared
    if len(lasts) != len(frames):
        fail("%s: %d frame ends logged for %d frames" % (name, len(lasts), len(frames)))
    sent = [(word >> 16) & 0xF for _, word in lasts]
    want = list(range(lock_frame, sent_frames + 1))
    print("%s: lock declared in the frame of descriptor %d, frames out are sent frames %s"
          % (name, lock_desc, sent), flush=True)
    if not frames or int(frames[0][0][4]) != lock_desc:
        fail("%s: the first frame out has descriptor %s, the frame in which lock was declared %d"
             % (name, int(frames[0][0][4]) if frames else "none", lock_desc))
    if sent != want:
        fail("%s: frames out are sent frames %s, expected %s" % (name, sent, want))

    # Every frame is whole, with its own symbols in order, and only the flushed tail and the
    # windows of slip repairs are erased
    types = layout.astype(np.int64)
    repaired = slip_windows(truth["slips"], lock_frame, len(frames))
    for number, (frame, index) in enumerate(zip(frames, sent)):
        if len(frame) != FRAME_LEN:
            fail("%s: sent frame %d left with %d symbols" % (name, index, len(frame)))
        if np.any(frame[:, 3] != types):
            fail("%s: sent frame %d has symbol types off the frame layout" % (name, index))
        if np.any(frame[:, 4] != frame[0, 4]):
            fail("%s: sent frame %d changes descriptor inside the frame" % (name, index))
        # The last frame is completed by the input-idle flush, and its computed part depends on
        # the batch open at the stop, so only its erased end is checked. The first window of the
        # episode reads samples before the episode, so its unique-word symbols are erased.
        last = number == len(frames) - 1
        clean = np.full(FRAME_LEN, not last)
        if number == 0:
            clean[:STEP] = False
        clean &= ~repaired[number]
        if np.any(frame[clean, 2] != 0):
            fail("%s: sent frame %d has %d erased symbols where none is expected"
                 % (name, index, int(np.count_nonzero(frame[clean, 2]))))
        if last and not np.all(frame[TAIL:, 2] != 0):
            fail("%s: the flushed frame is not erased after the input stop" % name)
        # Sent symbols by frame position, a skipped one missing and an inserted one repeated
        own = truth["frame"] == index
        sym = np.full(FRAME_LEN, np.nan + 0j)
        sym[truth["pos"][own]] = truth["sym"][own]
        data = clean & (types == TYPE_DATA) & ~np.isnan(sym.real)
        wrong = (np.sign(frame[data, 0]) != np.sign(sym[data].real)) | \
            (np.sign(frame[data, 1]) != np.sign(sym[data].imag))
        if np.any(wrong):
            fail("%s: sent frame %d has %d data symbols off their sent quadrant"
                 % (name, index, int(np.count_nonzero(wrong))))
    print("%s: %d frames of %d symbols, each in order on its own symbols, first one clean"
          % (name, len(frames), FRAME_LEN), flush=True)

    # Each candidate that can declare lock marks its frame tentative, and a tentative frame given
    # up is reported as not taken and holds no entry afterwards
    want_flags = [1, 0] * (1 + want_unconfirmed)
    if [flag for _, flag in tentative] != want_flags:
        fail("%s: tentative flag changes %s, expected %s" % (name, tentative, want_flags))
    if kill >= 0:
        fall = tentative[1][0]
        given_up = [desc for clock, desc in reports if fall <= clock <= fall + 8]
        if len(given_up) != 1:
            fail("%s: %d reports in the clocks after the tentative frame ended, expected 1"
                 % (name, len(given_up)))
        if given_up[0] in [int(frame[0][4]) for frame in frames]:
            fail("%s: the abandoned frame's descriptor %d reached the output" % (name, given_up[0]))
        print("%s: the abandoned frame of descriptor %d was reported as not taken at clock %d"
              % (name, given_up[0], fall), flush=True)
    if starts - untaken != len(frames):
        fail("%s: %d descriptor pulses less %d given back for %d frames out"
             % (name, starts, untaken, len(frames)))
    if busy != [0]:
        fail("%s: descriptor entries %s still held at the end" % (name, busy))
    print("%s: %d descriptor pulses, %d given back, no entry held at the end"
          % (name, starts, untaken), flush=True)

    # The register block counts every frame until it ends or is given back, per page, and a FRAME
    # commit waits while the page it overwrites holds a frame
    pages = [v for kind, _, v in events if kind == "pages"]
    commits = [(c, v[0]) for kind, c, v in events if kind == "commit"]
    if pages != [[0, 0]]:
        fail("%s: frames in flight per page %s at the end, expected [0, 0]" % (name, pages))
    if [number for _, number in commits] != [1, 2]:
        fail("%s: FRAME commits applied %s, expected the first and the one after the page flip"
             % (name, commits))
    print("%s: no frame left in flight on either page, both FRAME commits applied at clocks %s"
          % (name, [clock for clock, _ in commits]), flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    with open(os.path.join(args.out, "scenarios.txt")) as handle:
        names = [line.strip() for line in handle if line.strip()]
    if not names:
        print("TEST FAILED: no scenarios", flush=True)
        sys.exit(1)
    failed = 0
    for name in names:
        try:
            check_scenario(os.path.join(args.out, name), name)
        except (Failure, OSError, ValueError) as error:
            print("%s: FAILED: %s" % (name, error), flush=True)
            failed += 1
    if failed:
        print("TEST FAILED: %d of %d scenarios" % (failed, len(names)), flush=True)
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
