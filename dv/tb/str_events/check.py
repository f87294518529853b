#!/usr/bin/env python3
"""Slip marks of injected steps, loop hold, lock rule and recovery from reset."""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "str_common"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import strlib  # noqa: E402
from pkd_model import waveform  # noqa: E402

SETTLE_SYMBOLS = 1024
LOCK_SYMBOLS_MAX = 4096
STEP_WINDOW_CLOCKS = 480
DECISION_ERRORS_MAX = 0.001
# Symbols the sequencer erases on each side of a repair at its reset SLIP_ERASE
SLIP_ERASE = 2
SPLIT_REACH = 48
SPLIT_TOLERANCE = 1e-3
# On-time items on each side of a mark in which every wrong decision must be erased
SLIP_REACH = 64
# Largest fraction of on-time items erased in clean tracking
CLEAN_ERASED_MAX = 0.001


def constellation(data):
    if data == "qpsk":
        return None
    points = waveform.default_constellation(waveform.MOD_32APSK)
    return points / np.sqrt(np.mean(np.abs(points) ** 2))


def decisions_wrong(y, a, points):
    """Wrong decisions, by sign for QPSK and by the nearest point otherwise."""
    if points is None:
        return strlib.decisions_wrong(y, a)
    nearest = np.argmin(np.abs(y[:, None] - points[None, :]), axis=1)
    return np.abs(points[nearest] - a) > 1e-6


def aligned_errors(rows, symbols, skip_clocks=(), points=None, gain=1.0):
    """Walk the on-time items from their first 64, and count wrong decisions and tagged items
    outside windows."""
    rows = rows[strlib.clean_start(rows[:, 6], 64):]
    y = strlib.complex_items(rows) / gain
    k0 = strlib.align(y[:64], symbols, 0, len(symbols) - 64)
    index_of, extra = strlib.walk(rows[:, 6], k0)
    use = ~extra & (index_of < len(symbols))
    for lo, hi in skip_clocks:
        use &= ~((rows[:, 0] >= lo) & (rows[:, 0] < hi))
    wrong = decisions_wrong(y[use], symbols[index_of[use]], points)
    return int(wrong.sum()), int(use.sum()), int(rows[use, 4].sum())


def split_point(y, symbols, index_old, shift):
    """Range of first items that fit the shifted alignment best, by squared distance."""
    d_old = np.abs(y - symbols[index_old]) ** 2
    d_new = np.abs(y - symbols[index_old + shift]) ** 2
    cost = np.concatenate(([0.0], np.cumsum(d_old))) + np.concatenate(
        (np.cumsum(d_new[::-1])[::-1], [0.0]))
    best = np.flatnonzero(cost <= cost.min() + SPLIT_TOLERANCE)
    return int(best[0]), int(best[-1])


def repaired_errors(slip, tag, wrong):
    """Decision errors left unerased by the timing erasure tags and the sequencer's repair of
    every mark."""
    erased = tag != 0
    for m in np.flatnonzero(slip != 0):
        hi = m + SLIP_ERASE if slip[m] == strlib.SLIP_SKIP else m + SLIP_ERASE + 1
        erased[max(0, m - SLIP_ERASE):hi] = True
    return int((wrong & ~erased).sum()), int(erased.sum())


def ramp_symbols(step, kind, sps):
    """Length of an injected ramp in symbols, from the rate rule of the design section."""
    if kind == "skip":
        rate = 1 if step < 0x1000_0000 else 0
    else:
        rate = next(r for r, top in enumerate((0x2000_0000, 0x3000_0000, 0x3800_0000, 1 << 32))
                    if step <= top)
    return (8 << rate) / sps


def check_step(res, name, meta, start, end, symbols, failures):
    got = res.between(start, end)
    on = got[got[:, 5] == 0]
    lock_at = strlib.first_lock(res, start, end)
    if lock_at is None:
        failures.append("%s: never locked" % name)
        return
    first = int((on[:, 0] < lock_at).sum()) + SETTLE_SYMBOLS
    rows = on[first:]
    rows = rows[strlib.clean_start(rows[:, 6], 64):]
    y = strlib.complex_items(rows)
    k0 = strlib.align(y[:64], symbols, 0, len(symbols) - 64)
    index_of, extra = strlib.walk(rows[:, 6], k0)

    # Scale APSK by the gain of the first aligned items, before any step
    points = constellation(meta.get("data", "qpsk"))
    gain = 1.0
    if points is not None:
        settled = slice(0, 1024)
        a = symbols[index_of[settled]]
        gain = np.vdot(a, y[settled]) / np.vdot(a, a)
        y = y / gain
    windows = []
    for kind, code, shift in (("skip", strlib.SLIP_SKIP, 1), ("insert", strlib.SLIP_INSERT, -1)):
        clock = res.mark_clock("%s_%s" % (name, kind))
        windows.append((clock, clock + STEP_WINDOW_CLOCKS))
        inside = (rows[:, 0] >= clock) & (rows[:, 0] < clock + STEP_WINDOW_CLOCKS)
        marks = np.flatnonzero(inside & (rows[:, 6] == code))
        others = int((inside & (rows[:, 6] != 0)).sum()) - len(marks)
        print("check: %s %s at clock %d, %d matching and %d other marks in the window" % (
            name, kind, clock, len(marks), others))
        if len(marks) != 1 or others:
            failures.append("%s %s: %d marks of the right kind, %d others" % (
                name, kind, len(marks), others))
            continue
        m = int(marks[0])
        lo, hi = m - SPLIT_REACH, m + SPLIT_REACH
        before = index_of[lo:hi] - np.where(np.arange(lo, hi) >= m, shift, 0)
        first_new, last_new = split_point(y[lo:hi], symbols, before, shift)
        first_new += lo
        last_new += lo
        offset = 0 if first_new <= m <= last_new else (
            m - last_new if m > last_new else m - first_new)
        near = slice(m - SLIP_REACH, m + SLIP_REACH + 1)
        wrong = decisions_wrong(y[near], symbols[index_of[near]], points) & ~extra[near]
        left, erased = repaired_errors(rows[near, 6], rows[near, 4], wrong)
        ramp = ramp_symbols(meta["step"], kind, 2.0 * strlib.ONE / meta["step"])
        print("check: %s %s ramp of %.1f symbols, marked %+d items from the first item of the new "
              "alignment (items %d to %d fit it equally), %d decision errors within %d items, "
              "%d items tagged, %d erased with the repair, %d errors left unerased" % (
                  name, kind, ramp, offset, first_new - m, last_new - m, int(wrong.sum()),
                  SLIP_REACH, int(rows[near, 4].sum()), erased, left))
        if abs(offset) > SLIP_ERASE:
            failures.append("%s %s: marked %+d items away from the symbol it concerns" % (
                name, kind, offset))
        if left:
            failures.append("%s %s: %d decision errors outside the timing and repair erasures" % (
                name, kind, left))
    wrong, used, tagged = aligned_errors(on[first:], symbols, windows, points, gain)
    print("check: %s, %d decision errors in %d aligned items away from the steps, %d items "
          "(%.5f) tagged" % (name, wrong, used, tagged, tagged / max(used, 1)))
    if wrong > DECISION_ERRORS_MAX * used:
        failures.append("%s: %d decision errors, the marks do not follow the symbols" % (
            name, wrong))
    if tagged > CLEAN_ERASED_MAX * used:
        failures.append("%s: %d of %d items tagged in clean tracking" % (name, tagged, used))


def stat_at(res, clock):
    for row in res.stats:
        if row[0] == clock and row[1] == "mark":
            return row
    raise KeyError(clock)


def check_hold(res, start, end, symbols, failures):
    got = res.between(start, end)
    on = got[got[:, 5] == 0]
    lock_at = strlib.first_lock(res, start, end)
    if lock_at is None:
        failures.append("hold: never locked")
        return
    burst_in = res.mark_clock("burst_in")
    burst_out = res.mark_clock("burst_out")
    freq_in, freq_out = stat_at(res, burst_in)[6], stat_at(res, burst_out)[6]
    inside = got[(got[:, 0] >= burst_in) & (got[:, 0] < burst_out)]
    losses = [c for c, v in res.locks if lock_at < c < end and v == 0]
    slips = int((on[:, 6] != 0).sum())
    first = int((on[:, 0] < lock_at).sum()) + SETTLE_SYMBOLS
    wrong, used, _ = aligned_errors(on[first:], symbols, [(burst_in - 400, burst_out + 400)])
    print("check: hold, frequency %d before and %d after the burst, %d of %d burst items tagged, "
          "%d slips, %d losses, %d decision errors in %d" % (
              freq_in, freq_out, int(inside[:, 4].sum()), len(inside), slips, len(losses), wrong,
              used))
    if freq_in != freq_out:
        failures.append("hold: loop frequency moved during the tagged burst")
    if len(inside) == 0 or not inside[:, 4].all():
        failures.append("hold: untagged items inside the burst")
    if slips or losses:
        failures.append("hold: %d slips and %d lock losses" % (slips, len(losses)))
    if wrong > DECISION_ERRORS_MAX * used:
        failures.append("hold: %d decision errors, timing lost across the burst" % wrong)


def check_lock_rule(res, meta, marks, failures):
    """Every span decision follows the thresholds of the run in force."""
    checked = 0
    prev_lock = 0
    prev_spans = 0
    for row in res.stats:
        clock, why, spans, lock, s_on, s_mid = row[:6]
        if why != "span":
            continue
        run = None
        for index, m in enumerate(meta):
            if marks[index] <= clock < marks[index + 1]:
                run = m
        if spans != (prev_spans + 1) % 256:
            prev_lock = 0
            prev_spans = spans
            if spans != 1:
                continue
        diff = 256 * (s_mid - s_on)
        if prev_lock == 0:
            want = 1 if diff >= s_mid * run["lock_on"] else 0
        else:
            want = 0 if diff < s_mid * run["lock_off"] else 1
        if lock != want:
            failures.append("lock rule broken at clock %d" % clock)
        checked += 1
        prev_lock = lock
        prev_spans = spans
    print("check: lock rule held at %d span decisions" % checked)
    if checked < 20:
        failures.append("too few span decisions")


def main():
    parser = argparse.ArgumentParser()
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
        start, end = marks[index], marks[index + 1]
        if m["kind"] == "step":
            check_step(res, m["name"], m, start, end,
                       np.load(os.path.join(args.out, m["name"] + ".npy")), failures)
        elif m["kind"] == "hold":
            check_hold(res, start, end, np.load(os.path.join(args.out, "hold.npy")), failures)
        elif m["kind"] == "nolock":
            locked = strlib.first_lock(res, start, end)
            print("check: nolock, lock %s" % ("seen" if locked else "never seen"))
            if locked is not None:
                failures.append("nolock: locked at clock %d" % locked)
        elif m["kind"] == "unlock":
            lock_at = strlib.first_lock(res, start, end)
            noise = res.mark_clock("noise")
            drops = [c for c, v in res.locks if noise <= c < end and v == 0]
            print("check: unlock, locked at %s, lost %s" % (lock_at, drops[:1]))
            if lock_at is None or lock_at > noise or not drops:
                failures.append("unlock: lock not gained on the signal or not lost on noise")
        elif m["kind"] == "reset":
            cut = res.mark_clock("reset_now")
            got = res.between(cut, end)
            on = got[got[:, 5] == 0]
            lock_at = strlib.first_lock(res, cut, end)
            if lock_at is None:
                failures.append("reset: no lock after reset")
                continue
            lock_symbols = int((on[:, 0] < lock_at).sum())
            first = lock_symbols + SETTLE_SYMBOLS
            wrong, used, _ = aligned_errors(on[first:],
                                            np.load(os.path.join(args.out, "reset.npy")))
            print("check: reset, lock %d symbols after reset, %d decision errors in %d" % (
                lock_symbols, wrong, used))
            if lock_symbols > LOCK_SYMBOLS_MAX or wrong > DECISION_ERRORS_MAX * used:
                failures.append("reset: lock after %d symbols, %d decision errors" % (
                    lock_symbols, wrong))
    check_lock_rule(res, meta, marks, failures)
    strlib.finish(failures)


if __name__ == "__main__":
    main()
