#!/usr/bin/env python3
"""Held front-end samples against the sent reference symbols, through the whole chain."""

import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from common import GUARD_PRE, MEASURED_MIN, TOLERANCE, parse_args  # noqa: E402


def reference_ranges(fmt, guard):
    """Held symbol ranges of one frame, guard included, as frame positions."""
    frame_len, pilot_len = fmt["frame_len"], fmt["pilot_len"]
    head = fmt["uw_len"] + 4 * fmt["hdr_rep"]
    ranges = [(-guard, head + guard)]
    start = head + fmt["pilot_spacing"]
    while pilot_len and start < frame_len:
        ranges.append((start - guard, min(start + pilot_len, frame_len) + guard))
        start += pilot_len + fmt["pilot_spacing"]
    return ranges


def read_runs(path):
    """Held group runs after the last reset, and the lanes per group."""
    runs, lanes = [], None
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if words[0] == "lanes":
                lanes = int(words[1])
            elif words[0] == "reset":
                runs = []
            elif words[0] == "held":
                runs.append((int(words[1]), int(words[2])))
    return runs, lanes


def main():
    args = parse_args(__doc__)
    with open(os.path.join(args.out, "hold_run.json")) as handle:
        run = json.load(handle)
    groups, lanes = read_runs(os.path.join(args.out, "hold.log"))
    sps, guard, fmt = run["sps"], run["guard"], run["format"]
    frame_len = fmt["frame_len"]
    print("%s: %.4f samples per symbol, %d halfband stages, guard %d, %d held runs" % (
        run["case"], sps, run["stages"], guard, len(groups)))
    if not groups:
        print("no group was held")
        print("TEST FAILED")
        return 1

    # Held runs as ADC samples, first inclusive and last exclusive. The front end delays its samples
    # by GUARD_PRE, so loop-stage sample n is ADC sample n - GUARD_PRE.
    held = [(first * lanes - GUARD_PRE, (last + 1) * lanes - GUARD_PRE) for first, last in groups]

    # Samples of every held range: those whose nearest symbol centre lies in the range
    expected = []
    for frame in range(-1, run["frames"] + 1):
        for low, high in reference_ranges(fmt, guard):
            base = run["lead_symbols"] + frame * frame_len
            expected.append(((base + low - 0.5) * sps, (base + high - 0.5) * sps))
    joined = []
    for low, high in sorted(expected):
        if joined and low <= joined[-1][1]:
            joined[-1] = (joined[-1][0], max(high, joined[-1][1]))
        else:
            joined.append((low, high))
    expected = joined

    # Measure the ranges between the first and the last held run
    widen = lanes // 2
    first, last = held[0][0], held[-1][1]
    failures = 0
    measured = 0
    starts, ends = [], []
    for low, high in expected:
        if low < first or high > last:
            continue
        cover = [h for h in held if h[1] > low and h[0] < high]
        if len(cover) != 1:
            print("range %.1f to %.1f: held in %d runs" % (low / sps, high / sps, len(cover)))
            failures += 1
            continue
        start = (low - cover[0][0]) / sps
        end = (cover[0][1] - high) / sps
        starts.append(start)
        ends.append(end)
        measured += 1
        # Every sample whose symbol lies more than the tolerance inside the range is held, and the
        # run reaches no further out than the widening and a group allow
        must = (np.ceil(low + TOLERANCE * sps), np.ceil(high - TOLERANCE * sps))
        may = (np.floor(low - (widen + TOLERANCE) * sps) - lanes,
               np.ceil(high + TOLERANCE * sps) + lanes)
        if not (may[0] <= cover[0][0] <= must[0] and must[1] <= cover[0][1] <= may[1]):
            print("range of symbols %.1f to %.1f: hold starts %.2f early and ends %.2f late" % (
                low / sps + 0.5, high / sps + 0.5, start, end))
            failures += 1

    # Nothing is held outside the ranges
    for h in held[1:-1]:
        if not any(h[1] > low and h[0] < high for low, high in expected):
            print("held run %.1f to %.1f symbols covers no range" % (h[0] / sps, h[1] / sps))
            failures += 1

    print("%d ranges measured, the hold starts %.2f to %.2f symbols ahead of the guard and ends "
          "%.2f to %.2f symbols after it" % (measured, min(starts or [0]), max(starts or [0]),
                                             min(ends or [0]), max(ends or [0])))
    if measured < MEASURED_MIN:
        print("only %d ranges measured, %d needed" % (measured, MEASURED_MIN))
        failures += 1
    print("TEST PASSED" if not failures else "TEST FAILED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
