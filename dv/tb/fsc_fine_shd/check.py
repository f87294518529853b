#!/usr/bin/env python3
"""With the answer ok the first fine step comes from the backup's measurement, the stage ends in
the frame of that measurement and the lock frame leaves clean. An answer that comes after the first
pilot block of its frame forms no unique-word pair, so the stage ends in the next frame. Without a
measurement the stage runs exactly as when no answer is driven."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import (CLEAN_FRAME, END_FRAME, FINE_UW, FRAME_LEN, FREQ, HDR_REP, LATE,  # noqa: E402
                    LOCK_FRAME, MODE, PILOT_LEN, PILOT_SPACING, RELOAD, SEGMENTS, SHD_FRAME,
                    UW_LEN)
from lockframe import fine_checks, fine_trace, landing_check  # noqa: E402

TYPE_PILOT = 2
TYPE_DATA = 3
# Error of the first step against the angle arithmetic of the stage: a few 2^-16 turn of CORDIC
# error on each angle, and the 1% of the reciprocal table
STEP_TOL_LSB = 4
STEP_TOL_REL = 0.015
# Items leave the unit this many clocks after they arrived (frame sync design, tagging)
LATENCY = 19


def wrap16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def angle16(x, y):
    return int(np.round(np.angle(x + 1j * y) / (2 * np.pi) * 65536)) & 0xFFFF


LAG = UW_LEN // 2 + 2 * HDR_REP


def header_angle(sums):
    """Header angle of one frame from its sums, unwrapped by the half-word slope, in 2^-16 turn."""
    uw, h1, h2, hdr = [(sums[2 * k], sums[2 * k + 1]) for k in range(4)]
    log2h = 4
    slope = wrap16(angle16(*h2) - angle16(*h1))
    predicted = (slope * LAG) >> log2h
    gap = wrap16(predicted - ((angle16(*hdr) - angle16(*uw)) & 0xFFFF))
    return predicted - gap


def frame_sums(res, truth, frame):
    """Sums of the unique word, its halves and the header of a frame from the derotated output
    items, which are the items that the carrier loop sums."""
    fmt = fsclib.default_format(frame_len=FRAME_LEN, uw_len=UW_LEN, hdr_rep=HDR_REP,
                                pilot_len=PILOT_LEN, pilot_spacing=PILOT_SPACING)
    header = UW_LEN + 4 * HDR_REP
    pick = np.nonzero((truth["frame"] == frame) & (truth["mid"] == 0) & (truth["pos"] < header))[0]
    y = res["i"][pick] + 1j * res["q"][pick]
    uw = fmt.uw_symbols()
    half = 16
    sums = [np.sum(uw * y[:UW_LEN]), np.sum(uw[:half] * y[:half]),
            np.sum(uw[half:2 * half] * y[half:2 * half]),
            np.sum(fmt.header_symbols(MODE) * y[UW_LEN:header])]
    return [v for s in sums for v in (s.real, s.imag)]


def load_answers(out):
    sums = []
    with open(os.path.join(out, "shd.txt")) as handle:
        for line in handle:
            words = [int(v, 16) for v in line.split()]
            sums.append([signed(v, 24) for v in words[2:10]])
    events = []
    with open(os.path.join(out, "shd_events.txt")) as handle:
        for line in handle:
            parts = line.split()
            events.append((int(parts[0]), parts[1], int(parts[2])))
    return sums, events


def freq_changes(events, since):
    """Loop frequency values after a clock, each with the clock it was first seen."""
    out = []
    for cycle, name, v in events:
        if name == "stat" and cycle >= since:
            value = signed(v[1], 32)
            if not out or out[-1][1] != value:
                out.append((cycle, value))
    return out


def leaving(res, truth, cycle):
    """Frame and position of the item that leaves the unit at a clock."""
    k = min(int(np.searchsorted(res["cycle"], cycle)), len(res["cycle"]) - 1)
    return int(truth["frame"][k]), int(truth["pos"][k])


def arriving(res, truth, cycle):
    """Frame and position of the item that reaches the unit at a clock."""
    return leaving(res, truth, cycle + LATENCY)


def main():
    args = fsclib.parse_args()
    parts = fsclib.segments(args.out)
    sums, shd_events = load_answers(args.out)
    if len(parts) != len(SEGMENTS):
        fsclib.fail("%d segments for %d" % (len(parts), len(SEGMENTS)))
    per = PILOT_SPACING + PILOT_LEN
    failures = []
    runs = {}
    for (name, forced, ok), (res, truth, events), answer in zip(SEGMENTS, parts, sums):
        fsclib.check_lock_start(name, res, truth, LOCK_FRAME, UW_LEN)
        begin, end = int(res["cycle"][0]), int(res["cycle"][-1])
        rejected = [c for c, kind, _ in events if kind == "unconfirmed"]
        coarse = [(c, v) for c, kind, v in shd_events if kind == "coarse" and begin - 30 <= c <= end]
        answers = [(c, v) for c, kind, v in shd_events if kind == "answer" and begin <= c <= end]
        if len(rejected) != 1 or len(coarse) != 2:
            fsclib.fail("%s: %d rejections and %d coarse loads, expected one rejection and the "
                        "switch to the backup after it" % (name, len(rejected), len(coarse)))
        switch_cycle, switch_flag = coarse[1]
        frame, pos = arriving(res, truth, switch_cycle)
        print("%s: candidate rejected at clock %d, coarse load of the switch at clock %d as frame %d "
              "position %d arrives, qualified %d" % (name, rejected[0], switch_cycle, frame, pos,
                                                    switch_flag), flush=True)
        if frame != SHD_FRAME:
            failures.append("%s: the switch came as frame %d arrived, expected frame %d"
                            % (name, frame, SHD_FRAME))
        want_answers = 2 if name in RELOAD else forced
        if switch_flag != forced or len(answers) != want_answers or any(v != ok for _, v in answers):
            fsclib.fail("%s: switch qualified %d with answers %s, expected %d and %d with ok %d"
                        % (name, switch_flag, answers, forced, want_answers, ok))
        if name in RELOAD:
            # The second coarse load must come while the first answer's results are in the CORDIC
            reloads = [c for c, kind, _ in shd_events if kind == "reload" and begin <= c <= end]
            results = [(c, v) for c, kind, v in shd_events if kind == "shd_result"
                       and begin <= c <= end]
            print("%s: first answer at clock %d, second coarse load at clock %s, second answer at "
                  "clock %d, results of the measurement at clocks %s (used %s)"
                  % (name, answers[0][0], reloads, answers[1][0], [c for c, _ in results],
                     [v for _, v in results]), flush=True)
            # Results come back in request order, so the first ones answer the requests made up
            # to the clock of the second load
            issued = len([c for c, kind, _ in shd_events if kind == "shd_issue"
                          and answers[0][0] <= c <= (reloads[0] if reloads else end)])
            late = [(c, v) for c, v in results[:issued] if reloads and c > reloads[0]]
            print("%s: %d requests of the first answer, %d of their results after the second load"
                  % (name, issued, len(late)), flush=True)
            if len(reloads) != 1 or not late:
                fsclib.fail("%s: no result of the first answer left the CORDIC after the second "
                            "coarse load" % name)
            if any(v for _, v in late):
                failures.append("%s: %d results of the first answer reached the fine stage after "
                                "the second coarse load" % (name, sum(v for _, v in late)))
        # A late answer comes after the result of the first pilot block of the switch's frame
        blocks = [(c, v) for c, kind, v in shd_events if kind == "first_block"
                  and switch_cycle < c <= end]
        if name in LATE:
            entry = int(res["desc"][np.nonzero((truth["frame"] == SHD_FRAME)
                                               & (truth["kind"] == TYPE_PILOT))[0][0]])
            print("%s: first pilot block result after the switch at clock %s (descriptor %s, frame "
                  "%d has %d), answer at clock %d"
                  % (name, blocks[0][0] if blocks else None, blocks[0][1] if blocks else None,
                     SHD_FRAME, entry, answers[0][0]), flush=True)
            if not blocks or blocks[0][1] != entry or answers[0][0] <= blocks[0][0]:
                fsclib.fail("%s: the answer did not come after the first pilot block of frame %d"
                            % (name, SHD_FRAME))

        # The stage ends at the last complete block of the frame that completes the second step
        falls = [c for c, v in fine_trace(events) if v == 0 and c > switch_cycle]
        if not falls:
            fsclib.fail("%s: FINE did not fall after the switch" % name)
        end_frame = leaving(res, truth, falls[0])[0]
        if end_frame != END_FRAME[name]:
            failures.append("%s: the fine stage ended in frame %d, expected frame %d"
                            % (name, end_frame, END_FRAME[name]))
        failures += landing_check(name, res, truth, events, END_FRAME[name] + 1, FRAME_LEN,
                                  PILOT_LEN)

        # The loop frequency is loaded, then moved by the two fine steps
        steps = freq_changes(events, switch_cycle)
        if len(steps) < 3:
            fsclib.fail("%s: %d frequency changes after the switch" % (name, len(steps)))
        step1 = steps[1][1] - steps[0][1]
        step_frame, step_pos = leaving(res, truth, steps[1][0])
        print("%s: first step %+d (2^-32 turn per symbol) at clock %d as frame %d position %d "
              "leaves, second step %+d at clock %d" % (name, step1, steps[1][0], step_frame,
                                                        step_pos, steps[2][1] - steps[1][1],
                                                        steps[2][0]), flush=True)
        if ok:
            # The answer gives the first frame of the step and the main path the ones after it
            angles = [header_angle(answer)]
            angles += [header_angle(frame_sums(res, truth, SHD_FRAME + k))
                       for k in range(1, 1 << FINE_UW[name])]
            want = np.mean(angles) * 65536.0 / LAG
            tol = STEP_TOL_REL * abs(want) + STEP_TOL_LSB * 65536.0 / LAG
            print("%s: first step from the answer's sums%s %+.0f, tolerance %.0f"
                  % (name, " and the main path's next frame" if FINE_UW[name] else "", want, tol),
                  flush=True)
            if abs(step1 - want) > tol:
                failures.append("%s: first step %+d, the answer gives %+.0f" % (name, step1, want))
            last = SHD_FRAME + (1 << FINE_UW[name]) - 1
            if step_frame != last:
                failures.append("%s: first step as frame %d leaves, expected frame %d"
                                % (name, step_frame, last))

        # The first frame with a decided header, and every later one, leaves clean
        clean = CLEAN_FRAME[name]
        pick = np.nonzero((truth["frame"] == LOCK_FRAME) & (truth["kind"] == TYPE_DATA)
                          & (truth["mid"] == 0))[0]
        erased = int(np.count_nonzero(res["tag"][pick]))
        print("%s: lock frame %d, %d of %d data symbols erased" % (name, LOCK_FRAME, erased,
                                                                   len(pick)), flush=True)
        if clean > LOCK_FRAME and erased != len(pick):
            failures.append("%s: %d of %d data symbols of lock frame %d erased, expected all, "
                            "because its header is decided in the fine stage"
                            % (name, erased, len(pick), LOCK_FRAME))
        failures += fine_checks(name, res, truth, events, clean, int(truth["frame"].max()), FREQ,
                                per)
        runs[name] = (res, events, begin)

    # Without a measurement the stage runs as when no answer is driven, item for item
    base, other = runs["main"], runs["ok0"]
    fields = ("i", "q", "tag", "type", "pos", "desc", "lock", "dtab")
    same = len(base[0]["cycle"]) == len(other[0]["cycle"]) and np.array_equal(
        base[0]["cycle"] - base[2], other[0]["cycle"] - other[2])
    same = same and all(np.array_equal(base[0][f], other[0][f]) for f in fields)
    # The status returns to zero at the reset before a segment, which the first one has not seen
    loops = [[(c - run[2], tuple(v)) for c, kind, v in run[1]
              if kind in ("loop", "stat", "seg") and c >= run[2]] for run in (base, other)]
    print("ok0 against main: %d output items, %d loop, status and segment events, %s"
          % (len(other[0]["cycle"]), len(loops[1]), "identical" if same and loops[0] == loops[1]
             else "different"), flush=True)
    if not same or loops[0] != loops[1]:
        failures.append("ok0 differs from main")
    if failures:
        fsclib.fail("%d checks failed: %s" % (len(failures), "; ".join(failures[:4])))
    print("TEST PASSED", flush=True)


if __name__ == "__main__":
    main()
