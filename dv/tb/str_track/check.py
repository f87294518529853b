#!/usr/bin/env python3
"""Lock time, timing error and EVM of the tracking runs, and skip marking at two samples per symbol."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "str_common"))
import strlib  # noqa: E402

LOCK_SYMBOLS_MAX = 4096
SETTLE_SYMBOLS = 1024
TIMING_RMS_MAX = 0.02
EVM_DB_MAX = -25.0
BLOCK = 64
DECISION_ERRORS_MAX = 0.001


def check_track(name, on, lock_at, symbols, res, start, end, failures):
    lock_symbols = int((on[:, 0] < lock_at).sum())
    losses = [c for c, v in res.locks if lock_at < c < end and v == 0]
    slips = int((on[:, 6] != 0).sum())
    track = on[lock_symbols + SETTLE_SYMBOLS:]
    y = strlib.complex_items(track)
    k = strlib.align(y[:256], symbols, 0, len(symbols) - 256)
    a = symbols[k:k + len(y)]
    y = y[:len(a)]
    taus, evm_db = strlib.timing_and_evm(y, a, symbols, k)
    tau_rms = float(np.sqrt(np.mean(taus ** 2)))
    print("check: %s, lock after %d symbols, %d symbols tracked, timing rms %.4f T "
          "(mean %+.4f), EVM %.1f dB, %d slips, %d losses" % (
              name, lock_symbols, len(a), tau_rms, taus.mean(), evm_db, slips, len(losses)))
    if lock_symbols > LOCK_SYMBOLS_MAX:
        failures.append("%s: lock after %d symbols" % (name, lock_symbols))
    if tau_rms > TIMING_RMS_MAX:
        failures.append("%s: timing rms %.4f T" % (name, tau_rms))
    if evm_db > EVM_DB_MAX:
        failures.append("%s: EVM %.1f dB" % (name, evm_db))
    if slips or losses:
        failures.append("%s: %d slips and %d lock losses while tracking" % (name, slips,
                                                                           len(losses)))


def check_sps2(name, on, lock_at, symbols, failures):
    first = int((on[:, 0] < lock_at).sum()) + SETTLE_SYMBOLS
    first += strlib.clean_start(on[first:, 6], BLOCK)
    track = on[first:]
    y = strlib.complex_items(track)
    slip = track[:, 6]
    k0 = strlib.align(y[:BLOCK], symbols, 0, len(symbols) - BLOCK)
    index_of, extra = strlib.walk(slip, k0)
    if extra.any():
        failures.append("%s: insert code at two samples per symbol" % name)
    keep = index_of < len(symbols)
    y, index_of, slip = y[keep], index_of[keep], slip[keep]
    wrong = strlib.decisions_wrong(y, symbols[index_of])
    spanned = int(index_of[-1] - index_of[0] + 1)
    skips = int((slip == strlib.SLIP_SKIP).sum())

    # Check the alignment of every block that holds no skip after its first item
    shifted = 0
    for b in range(len(y) // BLOCK):
        sl = slice(BLOCK * b, BLOCK * b + BLOCK)
        if (slip[sl][1:] == strlib.SLIP_SKIP).any():
            continue
        base = int(index_of[sl][0])
        if strlib.align(y[sl], symbols, base - 4, base + 5) != base:
            shifted += 1
    print("check: %s, %d items from symbol %d, %d symbols spanned, %d marked skips, "
          "%d decision errors, %d misaligned blocks" % (
              name, len(y), k0, spanned, skips, int(wrong.sum()), shifted))
    if skips == 0:
        failures.append("%s: no symbol was dropped, the run does not reach the limit" % name)
    if len(y) + skips != spanned:
        failures.append("%s: %d items and %d skips for %d symbols" % (name, len(y), skips, spanned))
    if wrong.mean() > DECISION_ERRORS_MAX or shifted:
        failures.append("%s: %d decision errors, %d misaligned blocks" % (name, int(wrong.sum()),
                                                                        shifted))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    res = strlib.Result(os.path.join(args.out, "out.txt"))
    meta = strlib.load_json(os.path.join(args.out, "meta.json"))
    names = [m["name"] for m in meta] + ["end"]
    failures = []
    for index, m in enumerate(meta):
        start = res.mark_clock(m["name"])
        end = res.mark_clock(names[index + 1])
        symbols = np.load(os.path.join(args.out, m["name"] + ".npy"))
        got = res.between(start, end)
        on = got[got[:, 5] == 0]
        lock_at = strlib.first_lock(res, start, end)
        if lock_at is None:
            failures.append("%s: never locked" % m["name"])
            continue
        if m["kind"] == "track":
            check_track(m["name"], on, lock_at, symbols, res, start, end, failures)
        else:
            check_sps2(m["name"], on, lock_at, symbols, failures)
    strlib.finish(failures)


if __name__ == "__main__":
    main()
