#!/usr/bin/env python3
"""Check that every frame that starts in lock or tentatively is either delivered whole, with its
symbols as the NumPy reference gives them, or reported as not taken, whatever slip falls on or next
to its first symbol."""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "seq_common"))
sys.path.insert(0, HERE)
import seqlib  # noqa: E402
import gen  # noqa: E402


def events(out):
    """Frames reported as not taken and frames dropped whole, as (clock, descriptor)."""
    reports, drops = [], []
    with open(os.path.join(out, "untaken.txt")) as handle:
        for line in handle:
            parts = line.split()
            if len(parts) != 3:
                raise ValueError("unparsed event line '%s'" % line.strip())
            kind, clock, desc = parts[0], int(parts[1]), int(parts[2])
            if kind == "report":
                reports.append((clock, desc))
            elif kind == "drop":
                drops.append((clock, desc))
    return reports, drops


def check_plain(out, lanes, extra):
    """An episode taken from its first frame, slips repaired as the reference gives."""
    exp, got, stats = seqlib.load(out)
    reports, drops = events(out)
    print("check: %d symbols, %d expected, %d reports, %d drops"
          % (len(got), len(exp), len(reports), len(drops)), flush=True)
    allow, runs = seqlib.killed_suffix(exp, got, 4 * 4 * lanes + 30)
    print("check: windows discarded at the end of the episode: %s" % runs, flush=True)
    errors = seqlib.compare(exp, got, allow=allow)
    if reports or drops:
        errors.append("frames reported %s or dropped %s where every frame is taken"
                      % (reports, drops))
    if stats["overflow"]:
        errors.append("unexpected overflow of %d segments" % stats["overflow"])
    return errors


def check_drain(out, lanes, extra):
    """The frames that start while the sequencer drains are reported, the episodes are exact."""
    exp, got, stats = seqlib.load(out)
    reports, drops = events(out)
    lost_at = extra["lost_at"]
    first = extra["first_count"]
    want = [(extra["untaken_first"] + k) % 16 for k in range(extra["untaken_count"])]
    print("check: %d symbols, %d expected, lock lost at symbol %d of %d, reports %s"
          % (len(got), len(exp), lost_at, first, reports), flush=True)
    must = np.zeros(len(exp), dtype=bool)
    must[lost_at:first] = True
    allow, runs = seqlib.killed_suffix(exp, got, 4 * 4 * lanes + 30)
    print("check: windows discarded at the end of each episode: %s" % runs, flush=True)
    errors = seqlib.compare(exp, got, must_erase=must, allow=allow)
    if [desc for _, desc in reports] != want:
        errors.append("frames reported as not taken %s, expected the frames started while "
                      "draining %s" % ([desc for _, desc in reports], want))
    if drops:
        errors.append("frames dropped whole %s" % drops)
    if len(got) and np.any(np.isin(got[:, 4], want)):
        errors.append("a frame started while draining reached the output")
    return errors


def check_dropped(out, lanes, seed, name):
    """Frames dropped whole are reported once, every other frame leaves as the reference of the
    frames kept gives it, and the episode resumes after a drop."""
    cfg, _, layers, _, extra = gen.build(name, lanes, seed)
    ep = cfg.episode
    exp, got, stats = seqlib.load(out)
    reports, drops = events(out)
    first = ep.symbols[0]["frame"]
    frames = list(range(first, first + extra["frames"]))
    dropped = {first + (desc - first) % 16 for _, desc in drops}
    kept = [f for f in frames if f not in dropped]
    print("check: %d frames sent, dropped %s, %d reports, %d segments dropped, %d symbols out"
          % (len(frames), sorted(dropped), len(reports), stats["overflow"], len(got)), flush=True)
    errors = []
    if not drops:
        errors.append("the stall dropped no frame whole")
    if sorted(drops) != sorted(reports):
        errors.append("the frames reported as not taken %s are not the frames dropped %s"
                      % (reports, drops))
    if len(dropped) != len(drops) or not dropped <= set(frames):
        errors.append("drops %s name a frame twice or a frame that was not sent" % drops)
    starts = [first + (int(desc) - first) % 16 for desc in got[got[:, 6] == 1, 4]]
    if starts != kept:
        errors.append("frames out %s, expected every frame not dropped %s" % (starts, kept))
    resumed = [f for f in starts if f - 1 in dropped]
    if not resumed:
        errors.append("no frame was taken right after a dropped frame")
    print("check: frames out %s, taken right after a dropped frame %s" % (starts, resumed),
          flush=True)
    episode = seqlib.Episode()
    episode.symbols = [s for s in ep.symbols if s["frame"] not in dropped]
    rows = seqlib.expected(cfg, [episode], layers)
    exp = np.array([[int(r[k]) for k in seqlib.ROW_KEYS] for r in rows], dtype=np.int64)
    print("check: %d symbols expected from %d kept frames" % (len(exp), len(kept)), flush=True)
    errors += seqlib.compare(exp, got, allow_extra_erase=True)
    return errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    failed = 0
    for name in gen.SCENARIOS:
        out = os.path.join(args.out, name)
        print("check: scenario %s" % name, flush=True)
        try:
            extra = {}
            with open(os.path.join(out, "extra.txt")) as handle:
                for line in handle:
                    key, value = line.split()
                    extra[key] = int(value)
            if extra["kind"] == 0:
                errors = check_plain(out, args.lanes, extra)
            elif extra["kind"] == 1:
                errors = check_drain(out, args.lanes, extra)
            else:
                errors = check_dropped(out, args.lanes, args.seed, name)
        except (OSError, ValueError, KeyError) as error:
            errors = ["unreadable results: %s" % error]
        for error in errors:
            print("check: %s: %s" % (name, error), flush=True)
        if not errors:
            print("check: %s passed" % name, flush=True)
        failed += len(errors)
    if failed:
        print("TEST FAILED: %d errors" % failed)
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
