#!/usr/bin/env python3
"""Marks and flags of slow timing slips and excursions."""

import argparse
import importlib.util
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "str_common"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import strlib  # noqa: E402

spec = importlib.util.spec_from_file_location("events", os.path.join(HERE, "..", "str_events",
                                                                     "check.py"))
events = importlib.util.module_from_spec(spec)
spec.loader.exec_module(events)

SETTLE_SYMBOLS = 1024
TAIL = 512
BLOCK = 32
# Blocks a new alignment must hold before it counts as a slip
HOLD_BLOCKS = 4
# On-time items on each side of a slip in which every wrong decision must be flagged
SLIP_REACH = 64
# Es/N0 from which tracking away from slips makes no wrong decision, per data kind
CLEAN_ESN0 = {"qpsk": 20.0, "32apsk": 30.0}


def block_shifts(y, symbols, index_of, points):
    """Alignment shift of every block of items against the walk of the marks, by squared distance."""
    shifts = []
    for b in range(len(y) // BLOCK):
        sl = slice(b * BLOCK, (b + 1) * BLOCK)
        best = None
        for s in range(-3, 4):
            k = index_of[sl] + s
            if k.min() < 0 or k.max() >= len(symbols):
                continue
            cost = np.sum(np.abs(y[sl] - symbols[k]) ** 2)
            if best is None or cost < best[0]:
                best = (cost, s)
        shifts.append(best[1])
    return np.array(shifts)


def slips_of(shifts):
    """Items at which the block alignment moves to a value it then holds."""
    found = []
    current = shifts[0]
    for b in range(1, len(shifts) - HOLD_BLOCKS):
        if shifts[b] != current and (shifts[b:b + HOLD_BLOCKS] == shifts[b]).all():
            found.append((b * BLOCK, int(shifts[b] - current)))
            current = shifts[b]
    return found


def analyse(res, meta, start, end, symbols, failures):
    name = meta["name"]
    got = res.between(start, end)
    on = got[got[:, 5] == 0]
    lock_at = strlib.first_lock(res, start, end)
    if lock_at is None:
        failures.append("%s: never locked" % name)
        return
    losses = [c for c, v in res.locks if lock_at < c < end and v == 0]
    first = int((on[:, 0] < lock_at).sum()) + SETTLE_SYMBOLS
    rows = on[first:]
    y = strlib.complex_items(rows)
    points = events.constellation(meta["data"])
    k0 = strlib.align(y[:64], symbols, 0, len(symbols) - 64)
    if points is not None:
        a = symbols[k0:k0 + 1024]
        y = y / (np.vdot(a, y[:1024]) / np.vdot(a, a))
    index_of, extra = strlib.walk(rows[:, 6], k0)
    # Leave out the last items, whose samples run past the end of the waveform
    use = (index_of + TAIL < len(symbols)) & ~extra
    rows, y, index_of = rows[use], y[use], index_of[use]
    tag = rows[:, 4] != 0
    marks = np.flatnonzero(rows[:, 6] != 0)

    # Decide every item against the alignment of its block and of the blocks beside it, so an item
    # is wrong only when no nearby alignment explains it
    shifts = block_shifts(y, symbols, index_of, points)
    shifts = np.concatenate((shifts, np.full(len(y) - len(shifts) * BLOCK, shifts[-1])
                             if len(y) > len(shifts) * BLOCK else [])).astype(int)
    per_item = np.repeat(shifts[:len(y) // BLOCK + 1], BLOCK)[:len(y)]
    if len(per_item) < len(y):
        per_item = np.concatenate((per_item, np.full(len(y) - len(per_item), per_item[-1])))
    wrong = np.ones(len(y), dtype=bool)
    for lag in (-BLOCK, 0, BLOCK):
        near = per_item[np.clip(np.arange(len(y)) + lag, 0, len(y) - 1)]
        wrong &= events.decisions_wrong(y, symbols[index_of + near], points)
    unflagged = wrong & ~tag
    slips = slips_of(shifts)
    near_slip = np.zeros(len(y), dtype=bool)
    for item, _ in slips:
        near_slip[max(0, item - SLIP_REACH):item + SLIP_REACH] = True
    clean = meta["esn0"] >= CLEAN_ESN0[meta["data"]]
    print("check: %s, symbol clock %+d then %+d ppm, %d losses of lock, %d marks, %d slips of the "
          "alignment left unmarked %s" % (name, meta["before"], meta["after"], len(losses),
                                          len(marks), len(slips), slips[:4]))
    print("check: %s, %d wrong decisions, %d unflagged, %d of them within %d items of a slip, "
          "%d of %d items (%.4f) tagged" % (
              name, int(wrong.sum()), int(unflagged.sum()), int((unflagged & near_slip).sum()),
              SLIP_REACH, int(tag.sum()), len(tag), tag.mean()))
    if slips:
        failures.append("%s: %d slips of the alignment carry no mark" % (name, len(slips)))
    if (unflagged & near_slip).any():
        failures.append("%s: %d unflagged wrong decisions within %d items of a slip" % (
            name, int((unflagged & near_slip).sum()), SLIP_REACH))
    if clean and unflagged.any():
        failures.append("%s: %d unflagged wrong decisions at %.0f dB" % (
            name, int(unflagged.sum()), meta["esn0"]))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    res = strlib.Result(os.path.join(args.out, "out.txt"))
    meta = strlib.load_json(os.path.join(args.out, "meta.json"))
    names = [m["name"] for m in meta] + ["end"]
    marks = [res.mark_clock(n) for n in names]
    failures = []
    for index, m in enumerate(meta):
        analyse(res, m, marks[index], marks[index + 1],
                np.load(os.path.join(args.out, m["name"] + ".npy")), failures)
    strlib.finish(failures)


if __name__ == "__main__":
    main()
