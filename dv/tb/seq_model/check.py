#!/usr/bin/env python3
"""Compare the logged equalized symbols with the sequencer model."""

import argparse
import os
import pickle
import sys


def read_log(path):
    phases = [{"symbols": [], "overflow": 0, "primary": []}]
    done = False
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            kind, values = fields[0], [int(v) for v in fields[1:]]
            phase = phases[-1]
            if kind == "R":
                phases.append({"symbols": [], "overflow": 0, "primary": []})
            elif kind == "E":
                cyc, i, q, erase, kind_, desc, bank, fstart, flast, wlast = values
                phase["symbols"].append({"cyc": cyc, "value": complex(i, q), "erase": bool(erase),
                                         "type": kind_, "desc": desc, "bank": bank,
                                         "fstart": bool(fstart), "flast": bool(flast),
                                         "wlast": bool(wlast)})
            elif kind == "O":
                phase["overflow"] += values[1]
            elif kind == "P":
                phase["primary"].append((values[0], values[1]))
            elif kind == "D":
                done = True
    return phases, done


class Checker:
    def __init__(self):
        self.errors = 0

    def error(self, text):
        self.errors += 1
        if self.errors <= 30:
            print("check: ERROR " + text)


def check_phase(chk, number, expected, received, cfg, truncated, primary_at):
    windows = []
    for episode_index, episode in enumerate(expected):
        for w in episode["windows"]:
            windows.append((episode_index, episode, w))
    symbols = received["symbols"]
    step = cfg.step
    if len(symbols) > step * len(windows):
        chk.error("phase %d: %d symbols out, model has %d" % (number, len(symbols), step * len(windows)))
        return
    if not truncated and len(symbols) != step * len(windows):
        chk.error("phase %d: %d symbols out, expected %d" % (number, len(symbols), step * len(windows)))
    count = (len(symbols) + step - 1) // step
    print("check: phase %d, %d windows out of %d in the model, %d symbols"
          % (number, count, len(windows), len(symbols)))

    whole = []
    extra = []
    compared = 0
    banks = []
    for n in range(count):
        episode_index, episode, window = windows[n]
        got = symbols[step * n:step * (n + 1)]
        tags = window["tags"]
        all_erased = all(s["erase"] for s in got) and len(got) == step
        whole.append(all_erased)
        window_banks = {s["bank"] for s in got}
        if len(window_banks) != 1:
            chk.error("phase %d window %d: banks %s inside one window" % (number, n, window_banks))
        bank = got[0]["bank"]
        banks.append((n, bank, got[0]["cyc"], window["batch"], window["index"], episode_index))
        unexplained = False
        for j, (s, t) in enumerate(zip(got, tags)):
            where = "phase %d episode %d window %d symbol %d" % (number, episode_index,
                                                                 window["index"], j)
            for key in ("type", "desc", "fstart", "flast", "wlast"):
                if s[key] != t[key]:
                    chk.error("%s: %s %s, expected %s" % (where, key, s[key], t[key]))
            if t["erase"]:
                if not s["erase"]:
                    chk.error("%s: not erased, the model erases it" % where)
                continue
            if s["erase"]:
                unexplained = True
                continue
            want = window["values"][bank][j]
            compared += 1
            if s["value"] != want:
                chk.error("%s: value %s, expected %s (bank %d)" % (where, s["value"], want, bank))
        if unexplained:
            if not all_erased:
                chk.error("phase %d window %d: erased symbols the model keeps, not the whole window"
                          % (number, n))
            extra.append(n)

    # Windows discarded at a loss of lock
    discard = set()
    for n in range(count):
        episode_index, episode, window = windows[n]
        if window["discarded"]:
            m = n - 1
            while m >= 0 and windows[m][0] == episode_index and whole[m] and m not in discard:
                discard.add(m)
                m -= 1
    discard_extra = [n for n in extra if n in discard]
    overflow_extra = [n for n in extra if n not in discard]
    print("check: phase %d, %d values bit-exact, %d windows erased by discard on loss of lock, "
          "%d by dropped segments, %d segments dropped"
          % (number, compared, len(discard_extra), len(overflow_extra), received["overflow"]))

    # Windows erased by dropped segments
    reach = cfg.span_before + cfg.span_after + 1
    dropped = received["overflow"]
    if overflow_extra and not dropped:
        chk.error("phase %d: windows %s erased with no segment dropped" % (number, overflow_extra[:8]))
    if dropped and not overflow_extra:
        chk.error("phase %d: %d segments dropped and no window erased for them" % (number, dropped))
    if len(overflow_extra) > dropped * reach:
        chk.error("phase %d: %d windows erased for %d dropped segments" % (number, len(overflow_extra),
                                                                        dropped))
    for n in overflow_extra:
        low = n
        while low > 0 and whole[low - 1] and windows[low - 1][0] == windows[n][0]:
            low -= 1
        high = n
        while high + 1 < count and whole[high + 1] and windows[high + 1][0] == windows[n][0]:
            high += 1
        at_edge = high + 1 >= count or windows[high][2]["discarded"] or low == 0
        if high - low + 1 < reach and not at_edge:
            chk.error("phase %d: run of %d erased windows at %d is shorter than a segment's reach %d"
                      % (number, high - low + 1, low, reach))

    # Banks change only after the PRIMARY write. The windows assigned from the fourth clock after
    # the write take the new primary, so the batch being filled at the write can be mixed, with each
    # window on its own bank. Every later change falls at a batch boundary.
    previous = None
    changes = 0
    for n, bank, cyc, batch, index, episode_index in banks:
        if n in discard or whole[n]:
            continue
        if previous is not None and bank != previous[1]:
            same_batch = previous[5] == episode_index and previous[3] == batch
            if same_batch and changes:
                chk.error("phase %d window %d: bank changes inside batch %d" % (number, n, batch))
            if not primary_at or cyc < primary_at[0][0]:
                chk.error("phase %d window %d: bank %d before any PRIMARY write" % (number, n, bank))
            changes += 1
        if previous is None and bank != 0:
            chk.error("phase %d window %d: first bank is %d" % (number, n, bank))
        previous = (n, bank, cyc, batch, index, episode_index)
    if primary_at and changes == 0 and count > 0:
        chk.error("phase %d: PRIMARY was written and no window took the new bank" % number)

    frames = sum(1 for s in symbols if s["fstart"])
    print("check: phase %d, %d frame starts, %d bank changes" % (number, frames, changes))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
    with open(os.path.join(args.out, "expected.pkl"), "rb") as handle:
        expected = pickle.load(handle)
    phases, done = read_log(os.path.join(args.out, "eq_out.txt"))
    chk = Checker()
    if not done:
        chk.error("the log has no end mark")
    if len(phases) != 2:
        chk.error("%d phases in the log, expected 2" % len(phases))
    else:
        for number in range(2):
            check_phase(chk, number, expected["phases"][number], phases[number],
                        expected["configs"][number], number == 0,
                        [p for p in phases[number]["primary"] if p[1] == 1])
    if chk.errors:
        print("TEST FAILED: %d mismatches against the sequencer model" % chk.errors)
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
