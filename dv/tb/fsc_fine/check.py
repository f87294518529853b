#!/usr/bin/env python3
"""Checks of the fine frequency test."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import (CHECK_FROM, CHUNK, CONFIRM_N, PILOT_LEN, PILOT_SPACING,  # noqa: E402
                    RELOCK_CHECK_FROM, RELOCK_LOCK_FRAME, UW_LEN)

PERIOD = PILOT_LEN + PILOT_SPACING
# Data chunk phase and loop frequency bounds after the fine stage
CHUNK_BOUND_DEG = 30.0
FREQ_BOUND_TURNS = 1.0 / 16


def split_runs(out, relocked):
    """Output, truth and events of each run, where a relocked run follows the one before it
    without a reset and so shares its items in order."""
    res = fsclib.load_out(out)
    truth = fsclib.load_truth(out)
    events = fsclib.load_events(out)
    bounds = [-1]
    for cycle in [c for c, name, _ in events if name == "reset"]:
        if cycle != bounds[-1] + 1:
            bounds.append(cycle)
        else:
            bounds[-1] = cycle
    starts = list(truth["segment_start"]) + [len(truth["pos"])]
    groups = []
    for run, flag in enumerate(relocked):
        if flag and groups:
            groups[-1].append(run)
        else:
            groups.append([run])
    if len(bounds) != len(groups) or len(starts) - 1 != len(relocked):
        fsclib.fail("saw %d resets and %d segments for %d runs"
                    % (len(bounds) - 1, len(starts) - 1, len(relocked)))
    bounds.append(1 << 62)
    parts = [None] * len(relocked)
    for g, members in enumerate(groups):
        keep = (res["cycle"] > bounds[g]) & (res["cycle"] < bounds[g + 1])
        r_all = {name: v[keep] for name, v in res.items()}
        base = starts[members[0]]
        count = len(r_all["cycle"])
        if count > starts[members[-1] + 1] - base:
            fsclib.fail("run %d has more items out than in" % members[0])
        ev_all = [e for e in events if bounds[g] < e[0] < bounds[g + 1]]
        edges = []
        for run in members:
            lo = min(starts[run] - base, count)
            hi = min(starts[run + 1] - base, count)
            edges.append((run, lo, hi))
        for n, (run, lo, hi) in enumerate(edges):
            r = {name: v[lo:hi] for name, v in r_all.items()}
            t = {name: v[base + lo:base + hi] for name, v in truth.items()
                 if name != "segment_start"}
            first_cycle = r_all["cycle"][lo] if lo < count and n else -1
            last_cycle = (r_all["cycle"][edges[n + 1][1]]
                          if n + 1 < len(edges) and edges[n + 1][1] < count else 1 << 62)
            ev = [e for e in ev_all if first_cycle <= e[0] < last_cycle]
            parts[run] = (r, t, ev)
    return parts


def data_chunks(res, truth, first_frame):
    """Phase of the derotated data against the sent symbols, in chunks of CHUNK symbols."""
    pick = np.nonzero((truth["frame"] >= first_frame) & (truth["kind"] == 3)
                      & (truth["mid"] == 0) & (truth["tag"] == 0))[0]
    y = (res["i"][pick] + 1j * res["q"][pick]) * np.conj(truth["sym"][pick])
    count = len(y) // CHUNK
    sums = y[:count * CHUNK].reshape(count, CHUNK).sum(axis=1)
    return np.degrees(np.angle(sums))


def main():
    args = fsclib.parse_args()
    runs = np.loadtxt(os.path.join(args.out, "runs.txt"), ndmin=2)
    parts = split_runs(args.out, [int(v) for v in runs[:, 2]])
    failures = []
    worst_chunk = {}
    worst_freq = {}
    for run, ((res, truth, events), (esn0, freq, relock)) in enumerate(zip(parts, runs)):
        kind = "relock" if relock else "reset"
        label = "run %d (%.0f dB, %+.5f turn per symbol, from %s)" % (run, esn0, freq, kind)
        check_from = RELOCK_CHECK_FROM if relock else CHECK_FROM
        lock_expected = RELOCK_LOCK_FRAME if relock else CONFIRM_N
        # A relocked run starts in the old lock, so its own lock begins after the first drop
        drop = np.nonzero(res["lock"] == 0)[0]
        begin = drop[0] if relock and len(drop) else 0
        on = begin + np.nonzero(res["lock"][begin:] == 1)[0]
        if len(on) == 0:
            failures.append("%s never locked" % label)
            print("%s: never locked" % label, flush=True)
            continue
        first = on[0]
        lock_frame = truth["frame"][first]
        if lock_frame != lock_expected or truth["pos"][first] < UW_LEN - 1:
            failures.append("%s locked in frame %d" % (label, lock_frame))
        if np.any(res["lock"][first:] == 0):
            failures.append("%s lost lock" % label)
        chunks = data_chunks(res, truth, check_from)
        check_item = np.nonzero(truth["frame"] >= check_from)[0][0]
        check_cycle = res["cycle"][check_item]
        omegas = np.array([v[1] for c, name, v in events if name == "loop" and c >= check_cycle])
        if len(omegas) == 0 or len(chunks) == 0:
            failures.append("%s has no loop update or data after frame %d" % (label, check_from))
            continue
        error = np.abs(omegas / 2.0 ** 32 - freq) * PERIOD
        peak = float(np.max(np.abs(chunks)))
        print("%s: lock in frame %d, %d data chunks from frame %d, largest phase %.1f degrees, "
              "loop frequency error up to %.4f turn per pilot period"
              % (label, lock_frame, len(chunks), check_from, peak, error.max()), flush=True)
        key = (esn0, kind)
        worst_chunk[key] = max(worst_chunk.get(key, 0.0), peak)
        worst_freq[key] = max(worst_freq.get(key, 0.0), float(error.max()))
        if peak > CHUNK_BOUND_DEG:
            failures.append("%s data chunk phase %.1f degrees" % (label, peak))
        if error.max() > FREQ_BOUND_TURNS:
            failures.append("%s loop frequency %.4f turn per pilot period off" % (label, error.max()))
    for key in sorted(worst_chunk):
        print("%.0f dB from %s: largest data chunk phase %.1f degrees (bound %.0f), largest "
              "frequency error %.4f turn per pilot period (bound %.4f)"
              % (key[0], key[1], worst_chunk[key], CHUNK_BOUND_DEG, worst_freq[key],
                 FREQ_BOUND_TURNS), flush=True)
    if failures:
        fsclib.fail("%d checks failed: %s" % (len(failures), "; ".join(failures[:6])))
    print("TEST PASSED", flush=True)


if __name__ == "__main__":
    main()
