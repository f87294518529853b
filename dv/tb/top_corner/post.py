#!/usr/bin/env python3
"""Erasures and decisions of the timing corners against the model's slip repair."""

import argparse
import json
import os
import subprocess
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top"))

import numpy as np  # noqa: E402

import scenario  # noqa: E402
from pkd_model import waveform  # noqa: E402

import gen  # noqa: E402
from gen import FAST_PER_KIND, FORMAT, PER_KIND, SLIP_ERASE  # noqa: E402

STEP = 16
# Isolated decision errors are noise, a dense group is a symbol out of place
CLUSTER = 3
SPAN = 16
NEAR = 32
# Symbols on each side of a slip in which every wrong decision must be erased
SLIP_REACH = 64
# Erased data positions at most this far apart belong to one slip, across a pilot block
GROUP_GAP = 40
# Limit in seconds of the second run of the slip section
AIMED_TIMEOUT = 600


def data_positions(frames, fmt):
    """Global positions of the dumped data symbols, and of those erased."""
    data = np.flatnonzero(fmt.layout() == waveform.TYPE_DATA)
    present, erased = [], []
    for index, _, symbols in frames:
        for n, (flag, _, _) in enumerate(symbols):
            position = index * fmt.frame_len + int(data[n])
            present.append(position)
            if flag:
                erased.append(position)
    return np.array(present), np.array(erased)


def clean_fraction(present, erased, slips):
    """Fraction of data symbols erased further than SLIP_REACH from every slip."""
    far = np.ones(len(present), dtype=bool)
    for lo, hi in slips:
        far &= (present < lo - SLIP_REACH) | (present > hi + SLIP_REACH)
    far_erased = np.isin(present[far], erased).sum()
    return int(far_erased), int(far.sum())


def repairs(frames, fmt, what):
    """Matched repairs of a dump, printed, and the number of runs no slip explains."""
    matches, unexplained, offsets = scenario.slip_runs(frames, fmt, SLIP_ERASE)
    print("%s: %d frames, model repair erases offsets %s around a skip, %s around an insert" % (
        what, len(frames), offsets["skip"], offsets["insert"]))
    for kind, position in matches:
        frame, pos = divmod(position, fmt.frame_len)
        print("  %-6s frame %3d position %3d, %2d into its window" % (kind, frame, pos, pos % STEP))
    for run in unexplained:
        print("TEST FAILED: %s: erased positions %s match no slip" % (what, run))
    return matches, len(unexplained)


def check_edge(out, fmt):
    frames = scenario.read_dump(os.path.join(out, "frames_edge.txt"))
    matches, failed = repairs(frames, fmt, "2 samples per symbol")
    log = os.path.join(out, "run.log")
    skips = scenario.counter_from_log(log, scenario.CNT["TIMING_SKIP"])
    inserts = scenario.counter_from_log(log, scenario.CNT["TIMING_INSERT"])
    print("  %d repairs, counters TIMING_SKIP %s and TIMING_INSERT %s since reset" % (
        len(matches), skips, inserts))
    if skips is None or inserts is None:
        print("TEST FAILED: slip counters missing from the log")
        failed += 1
    elif len(matches) > skips + inserts:
        print("TEST FAILED: more repairs than counted slips")
        failed += 1
    if not any(kind in ("skip", "burst") for kind, _ in matches):
        print("TEST FAILED: no dropped symbol was marked, so the strobe limit was never reached")
        failed += 1
    wrong = scenario.decision_errors(frames, fmt)
    print("  %d unerased symbols decided wrong" % len(wrong))
    for n in range(len(wrong) - CLUSTER + 1):
        if wrong[n + CLUSTER - 1] - wrong[n] < SPAN:
            print("TEST FAILED: %d wrong decisions within %d symbols from frame %d position %d" % (
                CLUSTER, SPAN, wrong[n] // fmt.frame_len, wrong[n] % fmt.frame_len))
            failed += 1
            break
    return failed


def landing_offsets(matches, plan, fmt):
    """Landing offset of every injection, its repair's frame position less the planned one, by
    kind, from the repair of its kind in the injection's frame."""
    seen = {"skip": [], "insert": []}
    for injection in plan:
        found = [p for k, p in matches if k == injection["kind"]
                 and p // fmt.frame_len == injection["frame"]]
        if len(found) == 1:
            seen[injection["kind"]].append(found[0] % fmt.frame_len - injection["position"])
    return seen


def run_aimed(out, lanes, seed, fmt, seen):
    """Run the slip section again in a folder of its own, with the kinds of seen aimed at window
    starts from their landing offsets. Returns the folder, or None when the run failed."""
    command = os.environ.get("PKD_SIM_COMMAND")
    if not command:
        print("TEST FAILED: PKD_SIM_COMMAND is not set, so the aimed run cannot be made")
        return None
    path = os.path.join(out, "aimed")
    os.makedirs(path, exist_ok=True)
    for name in os.listdir(path):
        os.remove(os.path.join(path, name))
    print("aimed run in %s" % path, flush=True)
    script = scenario.Script()
    script.add("mem", "mem.hex")
    gen.slip_part(script, path, lanes, seed, fmt, aim=seen)
    script.save(os.path.join(path, "script.txt"))
    started = time.time()
    with open(os.path.join(path, "run.log"), "w") as log:
        try:
            code = subprocess.run(command.split(), cwd=path, stdout=log,
                                  stderr=subprocess.STDOUT, timeout=AIMED_TIMEOUT).returncode
        except subprocess.TimeoutExpired:
            print("TEST FAILED: the aimed run timed out after %d s" % AIMED_TIMEOUT)
            return None
    with open(os.path.join(path, "run.log")) as handle:
        text = handle.read()
    print("aimed run ended with code %d after %.0f s" % (code, time.time() - started), flush=True)
    if code or "TEST FAILED" in text or "TEST PASSED" not in text:
        print("TEST FAILED: the aimed run failed, see %s" % os.path.join(path, "run.log"))
        return None
    return path


def check_slips(out, fmt, lanes, seed, aimed=False):
    """Repairs, landing offsets and decisions of the slip section, then the same of a second run
    aimed at window starts from the landing offsets. Every kind must land on a window start in
    one of the two runs."""
    what = "aimed slips" if aimed else "injected slips"
    frames = scenario.read_dump(os.path.join(out, "frames_slip.txt"))
    matches, failed = repairs(frames, fmt, what)
    with open(os.path.join(out, "slip_plan.json")) as handle:
        plan = json.load(handle)
    seen = landing_offsets(matches, plan, fmt)
    hits = {}
    for kind in ("skip", "insert"):
        count = sum(1 for k, _ in matches if k == kind)
        starts = [p % fmt.frame_len for k, p in matches if k == kind and p % STEP == 0]
        hits[kind] = sorted(set(starts))
        print("  %d %s repairs, %d at window starts %s, landing offsets %s" % (
            count, kind, len(starts), hits[kind], sorted(set(seen[kind]))))
        if count != PER_KIND:
            print("TEST FAILED: %d %s repairs seen, %d injected" % (count, kind, PER_KIND))
            failed += 1
        if len(seen[kind]) != PER_KIND:
            print("TEST FAILED: %d of %d %s repairs lie in the frame of their injection" % (
                len(seen[kind]), PER_KIND, kind))
            failed += 1

    # A slip marked away from the symbol it concerns leaves symbols one place off, unflagged
    wrong = scenario.decision_errors(frames, fmt)
    places = [p for _, p in matches]
    lags = [w - min(places, key=lambda p: abs(p - w)) for w in wrong] if places else []
    near = sorted({lag for lag in lags if abs(lag) <= NEAR})
    print("  %d unerased symbols decided wrong, %d within %d symbols of a repair, offsets %s" % (
        len(wrong), sum(1 for lag in lags if abs(lag) <= NEAR), NEAR, near))
    if wrong:
        print("TEST FAILED: unerased symbols decided wrong around the injected slips")
        failed += 1
    present, erased = data_positions(frames, fmt)
    far_erased, far = clean_fraction(present, erased, [(p, p) for p in places])
    print("  %d of %d data symbols (%.5f) erased further than %d symbols from every repair" % (
        far_erased, far, far_erased / max(far, 1), SLIP_REACH))
    if aimed:
        return failed, hits

    # Aim every injection at a window start from the landing offsets, in a second run
    if not all(seen.values()):
        print("TEST FAILED: a kind has no landing offset, so the aimed run cannot be planned")
        return failed + 1
    path = run_aimed(out, lanes, seed, fmt, seen)
    if path is None:
        return failed + 1
    aimed_failed, aimed_hits = check_slips(path, fmt, lanes, seed, aimed=True)
    failed += aimed_failed
    for kind in ("skip", "insert"):
        print("  %s repairs at window starts %s in the first run and %s in the aimed run" % (
            kind, hits[kind], aimed_hits[kind]))
        if not hits[kind] and not aimed_hits[kind]:
            print("TEST FAILED: no %s fell on a window boundary" % kind)
            failed += 1
    return failed


def check_fast(out, fmt):
    """Every wrong decision within SLIP_REACH of a slip at 2.13 samples per symbol is erased."""
    frames = scenario.read_dump(os.path.join(out, "frames_fast.txt"))
    present, erased = data_positions(frames, fmt)
    groups = []
    for position in erased:
        if groups and position - groups[-1][1] <= GROUP_GAP:
            groups[-1][1] = position
        else:
            groups.append([position, position])
    print("slips at 2.13 samples per symbol: %d frames, %d erased groups" % (
        len(frames), len(groups)))
    for lo, hi in groups:
        print("  frame %3d positions %3d to %3d, %2d data symbols erased" % (
            lo // fmt.frame_len, lo % fmt.frame_len, hi % fmt.frame_len,
            int(((erased >= lo) & (erased <= hi)).sum())))
    failed = 0
    if len(groups) != 2 * FAST_PER_KIND:
        print("TEST FAILED: %d erased groups, %d slips injected" % (len(groups),
                                                                   2 * FAST_PER_KIND))
        failed += 1
    wrong = np.array(scenario.decision_errors(frames, fmt), dtype=np.int64)
    near = np.zeros(len(wrong), dtype=bool)
    for lo, hi in groups:
        near |= (wrong >= lo - SLIP_REACH) & (wrong <= hi + SLIP_REACH)
    print("  %d unerased symbols decided wrong, %d of them within %d symbols of a slip" % (
        len(wrong), int(near.sum()), SLIP_REACH))
    for position in wrong[near]:
        print("    frame %3d position %3d" % (position // fmt.frame_len, position % fmt.frame_len))
    if near.any():
        print("TEST FAILED: unerased symbols decided wrong near the slips")
        failed += 1
    elif len(wrong):
        print("TEST FAILED: unerased symbols decided wrong away from the slips")
        failed += 1
    far_erased, far = clean_fraction(present, erased, groups)
    print("  %d of %d data symbols (%.5f) erased further than %d symbols from every slip" % (
        far_erased, far, far_erased / max(far, 1), SLIP_REACH))
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    fmt = waveform.FrameFormat(**FORMAT)
    failed = (check_edge(args.out, fmt) + check_slips(args.out, fmt, args.lanes, args.seed)
              + check_fast(args.out, fmt))
    if failed:
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
