#!/usr/bin/env python3
"""Compare the sequencer's banks, outputs, counters and status with the bank-choice model."""

import argparse
import copy
import os
import pickle
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from pkd_model import bank  # noqa: E402

FALLBACK_BIT = 1
PRIMARY_NOW_BIT = 4
COUNTER_NAMES = ("FB_WINDOW", "FB_ENTRY", "MIXED_FB", "FB_REDIRECT", "NO_BANK", "SWAP_REFUSED")


def read_log(path):
    log = {"symbols": [], "reports": {}, "writes": [], "status": [], "commits": [], "loads": [],
           "overflow": 0, "done": False}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            kind = fields[0]
            if kind == "E":
                v = [int(x) for x in fields[1:]]
                log["symbols"].append({"cyc": v[0], "value": complex(v[1], v[2]),
                                       "erase": bool(v[3]),
                                       "type": v[4], "desc": v[5], "bank": v[6],
                                       "fstart": bool(v[7]), "flast": bool(v[8]),
                                       "wlast": bool(v[9])})
            elif kind == "X":
                v = [int(x) for x in fields[1:]]
                log["reports"][v[1]] = (v[3], v[4], v[2])
            elif kind == "W":
                log["writes"].append([int(x) for x in fields[1:]])
            elif kind == "S":
                v = fields[1:]
                log["status"].append({"cyc": int(v[0]), "phase": int(v[1]), "stat": int(v[2], 16),
                                      "counts": dict(zip(COUNTER_NAMES, [int(x) for x in v[3:9]])),
                                      "overflow": int(v[9])})
            elif kind == "C":
                log["commits"].append([int(x) for x in fields[1:]])
            elif kind == "L":
                log["loads"].append(fields[1:])
            elif kind == "O":
                log["overflow"] += int(fields[2])
            elif kind == "D":
                log["done"] = True
    return log


class Checker:
    def __init__(self):
        self.errors = 0

    def error(self, text):
        self.errors += 1
        if self.errors <= 40:
            print("check: ERROR " + text)


class EpisodeRun:
    """The model over one episode for a choice of event boundaries."""

    def __init__(self, phase, episode, marks, reports, base):
        self.phase = phase
        self.episode = episode
        self.marks = marks
        self.reports = reports
        self.base = base

    def run(self, chooser, usable, boundaries, stop=None):
        """Choices of the episode's windows, events placed at the given window indices."""
        cfg = self.phase["cfg"]
        size = cfg.batch_size
        mark_fill = self.phase["fb"].fill_mark == 0
        chooser.flush()
        usable = dict(usable)
        windows = self.episode["windows"]
        choices = []
        batch = []
        count = len(windows) if stop is None else min(stop, len(windows))
        for index in range(count):
            for mark, at in zip(self.marks, boundaries):
                if at != index:
                    continue
                apply_mark(chooser, usable, mark)
            w = windows[index]
            choice = chooser.assign(w["inputs"], w["held"], current_usable(usable))
            batch.append(choice)
            if len(batch) == size or index == len(windows) - 1:
                chooser.issue(batch, mark_fill)
                for c in batch:
                    entry = self.reports.get(self.base + c.index)
                    if entry is not None:
                        chooser.report(c.index, entry[0], entry[1], entry[2])
                choices.extend(batch)
                batch = []
        if batch:
            chooser.issue(batch, mark_fill)
            choices.extend(batch)
        return choices, usable


def apply_mark(chooser, usable, mark):
    kind, value = mark["kind"], mark["value"]
    if kind == "primary":
        chooser.write_primary(value, current_usable(usable))
    elif kind == "fb_en":
        chooser.write_fb_en(value)
    elif kind == "load":
        usable["load%d" % value[0]] = bool(value[1])
    elif kind == "invalid":
        usable["invalid%d" % value[0]] = bool(value[1])


def current_usable(usable):
    return [not usable.get("load%d" % b, False) and not usable.get("invalid%d" % b, False)
            for b in range(2)]


def mismatches(choices, groups, killed, limit=None):
    """Windows whose observed bank disagrees with the model, up to window ``limit``."""
    bad = 0
    for c in choices:
        if limit is not None and c.index >= limit:
            break
        got = groups[c.index]
        if len(got) == 0 or c.index in killed:
            continue
        erased = all(s["erase"] for s in got)
        if c.bank is bank.NO_BANK:
            bad += not erased
        elif any(s["bank"] != c.bank for s in got) or (erased and c.assigned is bank.NO_BANK):
            bad += 1
    return bad


def killed_suffix(groups):
    """Windows of the all-erased run at an episode's end, the unissued ones of the flush."""
    killed = set()
    n = len(groups) - 1
    while n >= 0 and groups[n] and all(s["erase"] for s in groups[n]):
        killed.add(n)
        n -= 1
    return killed


def check_phase(chk, number, phase, groups, reports, base, log, status_before, status_after):
    cfg = phase["cfg"]
    chooser = bank.BankChooser(phase["fb"], cfg.k1)
    chooser.primary = status_before["stat"] >> PRIMARY_NOW_BIT & 1
    chooser.primary_written = chooser.primary
    usable = {}
    window_base = base
    compared = 0
    uncertain = {name: 0 for name in COUNTER_NAMES}
    bank_counts = {0: 0, 1: 0, None: 0}
    for episode_index, episode in enumerate(phase["episodes"]):
        windows = episode["windows"]
        marks = [m for m in phase["marks"] if m.get("episode", 0) == episode_index]
        egroups = groups[window_base:window_base + len(windows)]
        if len(egroups) < len(windows):
            chk.error("phase %d episode %d: %d windows out, model has %d"
                      % (number, episode_index, len(egroups), len(windows)))
            return window_base + len(egroups), chooser
        runner = EpisodeRun(phase, episode, marks, reports, window_base)
        killed = killed_suffix(egroups)

        # Place each event, in order, at the candidate window that explains the banks seen best
        chosen = [m["window"] for m in marks]
        for j, mark in enumerate(marks):
            limit = marks[j + 1]["window"] if j + 1 < len(marks) else None
            floor = chosen[j - 1] if j else 0
            best = None
            for candidate in mark["candidates"]:
                if candidate < floor:
                    continue
                trial = chosen[:j] + [candidate] + [max(m["window"], candidate)
                                                    for m in marks[j + 1:]]
                probe = copy.deepcopy(chooser)
                choices, _ = runner.run(probe, usable, trial, stop=limit)
                bad = mismatches(choices, egroups, killed, limit)
                if best is None or bad < best[0]:
                    best = (bad, candidate)
            chosen[j] = best[1] if best is not None else max(floor, mark["window"])
            if mark.get("stalled"):
                write = [w for w in log["writes"] if w[0] >= mark["clock"] - 4]
                at = write[0][0] if write else mark["clock"]
                early = sum(1 for g in egroups if g and g[0]["cyc"] < at)
                size = phase["cfg"].batch_size
                stalled = (early // size + 1) * size
                print("check: phase %d, PRIMARY written at clock %d during the stall, %d windows "
                      "already out, stalled batch up to window %d, new primary from window %d"
                      % (number, at, early, stalled - 1, chosen[j]))
                if chosen[j] < stalled:
                    chk.error("phase %d: swap in a stall moved window %d of the stalled batch"
                              % (number, chosen[j]))
        choices, usable = runner.run(chooser, usable, chosen)
        for mark, at in zip(marks, chosen):
            print("check: phase %d episode %d, %s %s before window %d (candidates %s)"
                  % (number, episode_index, mark["kind"], mark["value"], at,
                     mark["candidates"][:4]))

        # Compare each window with its bank's outputs
        for c in choices:
            w = windows[c.index]
            got = egroups[c.index]
            where = "phase %d episode %d window %d" % (number, episode_index, c.index)
            if len(got) != cfg.step:
                chk.error("%s: %d symbols" % (where, len(got)))
                continue
            for j, (s, t) in enumerate(zip(got, w["tags"])):
                for key in ("type", "desc", "fstart", "flast", "wlast"):
                    if s[key] != t[key]:
                        chk.error("%s symbol %d: %s %s, expected %s"
                                  % (where, j, key, s[key], t[key]))
            doubtful = c.index in killed or w["discarded"]
            if doubtful:
                for name, hit in contributions(c).items():
                    uncertain[name] += hit
                continue
            bank_counts[c.bank] += 1
            if c.bank is bank.NO_BANK:
                if not all(s["erase"] for s in got):
                    chk.error("%s: no usable bank, and symbols are not erased" % where)
                continue
            for j, s in enumerate(got):
                if s["bank"] != c.bank:
                    chk.error("%s symbol %d: bank %d, model %d (class %s, state %d)"
                              % (where, j, s["bank"], c.bank, c.klass, c.state_after))
                    break
            for j, s in enumerate(got):
                if w["erase"][j]:
                    if not s["erase"]:
                        chk.error("%s symbol %d: not erased, the model erases it" % (where, j))
                    continue
                if s["erase"]:
                    chk.error("%s symbol %d: erased, the model keeps it" % (where, j))
                    continue
                want = w["values"][c.bank][j]
                compared += 1
                if s["value"] != want:
                    chk.error("%s symbol %d: value %s, expected %s (bank %d)"
                              % (where, j, s["value"], want, c.bank))
        window_base += len(windows)
        print("check: phase %d episode %d, %d windows, %d killed at the flush, final state %s"
              % (number, episode_index, len(windows), len(killed),
                 "FALLBACK" if chooser.state else "NEURAL"))

    # Counters over the phase
    print("check: phase %d (%s), %d values bit-exact, windows on bank 0 %d, bank 1 %d, none %d"
          % (number, phase["name"], compared, bank_counts[0], bank_counts[1], bank_counts[None]))
    for name in COUNTER_NAMES:
        got = status_after["counts"][name] - status_before["counts"][name]
        want = chooser.counts[name]
        low = want - uncertain[name]
        if not low <= got <= want:
            chk.error("phase %d: %s counted %d, model %d (%d of them uncertain)"
                      % (number, name, got, want, uncertain[name]))
    stat = status_after["stat"]
    if (stat >> FALLBACK_BIT) & 1 != chooser.state:
        chk.error("phase %d: FALLBACK status %d at the end, model %d"
                  % (number, (stat >> FALLBACK_BIT) & 1, chooser.state))
    if (stat >> PRIMARY_NOW_BIT) & 1 != chooser.primary:
        chk.error("phase %d: PRIMARY_NOW %d at the end, model %d"
                  % (number, (stat >> PRIMARY_NOW_BIT) & 1, chooser.primary))
    counted = ["%s %d" % (n, status_after["counts"][n] - status_before["counts"][n])
               for n in COUNTER_NAMES]
    print("check: phase %d counters %s" % (number, ", ".join(counted)))
    return window_base, chooser


def contributions(choice):
    return {"FB_WINDOW": int(choice.bank is not bank.NO_BANK and choice.bank != choice.primary),
            "FB_ENTRY": 0, "MIXED_FB": 0, "FB_REDIRECT": int(choice.redirect),
            "NO_BANK": int(choice.assigned is bank.NO_BANK), "SWAP_REFUSED": 0}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    with open(os.path.join(args.out, "expected.pkl"), "rb") as handle:
        expected = pickle.load(handle)
    log = read_log(os.path.join(args.out, "eq_out.txt"))
    chk = Checker()
    if not log["done"]:
        chk.error("the log has no end mark")
    phases = expected["phases"]
    if len(log["status"]) != len(phases) + 1:
        chk.error("%d status lines, expected %d" % (len(log["status"]), len(phases) + 1))
        print("TEST FAILED: the log does not cover every phase")
        sys.exit(1)
    # Split the symbols into windows phase by phase
    symbols = log["symbols"]
    groups = []
    cursor = 0
    for phase in phases:
        step = phase["cfg"].step
        for episode in phase["episodes"]:
            for _ in episode["windows"]:
                groups.append(symbols[cursor:cursor + step])
                cursor += step
    if cursor != len(symbols):
        chk.error("%d symbols out, the model has %d" % (len(symbols), cursor))
    if log["overflow"]:
        chk.error("%d segments dropped, the stimulus is paced to drop none" % log["overflow"])

    base = 0
    for number, phase in enumerate(phases):
        base, _ = check_phase(chk, number, phase, groups, log["reports"], base, log,
                              log["status"][number], log["status"][number + 1])
    if chk.errors:
        print("TEST FAILED: %d mismatches against the bank-choice model" % chk.errors)
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
