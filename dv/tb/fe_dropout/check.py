#!/usr/bin/env python3
"""Dropout tags and status against the bounds of the front-end interface section"""

import argparse
import json
import os
import sys

import numpy as np

MARGIN = 512


def read_phases(path, lanes):
    """Output tags, dropout status and event counts of each phase, split at the resets."""
    phases = []
    current = None
    with open(path) as handle:
        for line in handle:
            clock, rst_n, cnt, tag, evt, pwr, flags = line.split()
            if int(rst_n) == 0:
                if current is None or current["tags"] or current["events"]:
                    current = {"tags": [], "pwr": [], "events": 0}
                    phases.append(current)
                continue
            current["events"] += int(evt)
            if int(cnt):
                bits = int(tag, 16)
                current["tags"].extend((bits >> lane) & 1 for lane in range(lanes))
                current["pwr"].append(int(pwr, 16))
    for phase in phases:
        phase["tags"] = np.array(phase["tags"], bool)
        phase["pwr"] = np.array(phase["pwr"], np.int64)
    return phases


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    with open(os.path.join(args.out, "info.json")) as handle:
        info = json.load(handle)
    lanes = info["lanes"]
    pre = info["guard_pre"]
    post = info["guard_post"]
    block = info["block"]
    level = info["drop_level"]
    delay_bound = 2 * block - 1
    failures = []

    phases = read_phases(os.path.join(args.out, "dump.txt"), lanes)
    print("check: %d phases read" % len(phases), flush=True)
    if len(phases) != len(info["phases"]):
        failures.append("%d phases in the dump, expected %d" % (len(phases), len(info["phases"])))
        phases = phases[:len(info["phases"])]

    for phase, spec in zip(phases, info["phases"]):
        tags = phase["tags"][pre:]
        # Status sampled once per output group, placed at the group's newest sample
        pwr = np.repeat(phase["pwr"], lanes)[pre:]
        allowed = np.zeros(len(tags), bool)
        drops = [seg for seg in spec["segments"] if seg["dropout"]]
        print("check: phase %s, %d output samples, %d dropout events" % (
            spec["name"], len(tags), phase["events"]), flush=True)

        # Every dropout sample is tagged and the tag ends within its bound
        for seg in drops:
            first, last = seg["first"], seg["last"]
            if last > len(tags):
                failures.append("%s: output ends before the dropout" % seg["name"])
                continue
            missed = int(np.count_nonzero(~tags[first:last]))
            start = first
            while start > 0 and tags[start - 1]:
                start -= 1
            end = last
            while end < len(tags) and tags[end]:
                end += 1
            delay = start + pre - first
            overhang = end - last
            allowed[start:end] = True
            print("check:   %s, samples %d to %d, %d untagged, detection delay at most %d "
                  "samples, tag ends %d samples after it" % (seg["name"], first, last, missed,
                                                             max(delay, 0), overhang), flush=True)
            if missed:
                failures.append("%s: %d samples untagged" % (seg["name"], missed))
            if delay > delay_bound:
                failures.append("%s: detection delay %d above %d" % (seg["name"], delay,
                                                                     delay_bound))
            if overhang > 2 * block + post:
                failures.append("%s: tag ends %d samples late, bound %d" % (
                    seg["name"], overhang, 2 * block + post))
            if last - first > 2 * MARGIN:
                inner = pwr[first + MARGIN:last - MARGIN]
                print("check:   DROP_PWR inside the dropout at most %d" % inner.max(), flush=True)
                if inner.max() >= level:
                    failures.append("%s: DROP_PWR %d not below DROP_LEVEL" % (seg["name"],
                                                                            inner.max()))

        # Traffic is never tagged outside the dropout tags
        for seg in spec["segments"]:
            if seg["dropout"] or not seg["checked"]:
                continue
            first, last = seg["first"], min(seg["last"], len(tags))
            stray = int(np.count_nonzero(tags[first:last] & ~allowed[first:last]))
            inner = pwr[first + MARGIN:last - MARGIN]
            print("check:   %s, samples %d to %d, %d stray tags, lowest DROP_PWR %d" % (
                seg["name"], first, last, stray, inner.min()), flush=True)
            if stray:
                failures.append("%s: %d traffic samples tagged" % (seg["name"], stray))
            if inner.min() < level:
                failures.append("%s: DROP_PWR %d below DROP_LEVEL" % (seg["name"], inner.min()))

        # One dropout event per dropout
        if phase["events"] != len(drops):
            failures.append("phase %s: %d dropout events, expected %d" % (
                spec["name"], phase["events"], len(drops)))

    for failure in failures:
        print("FAIL: " + failure)
    if failures:
        print("TEST FAILED: %d checks" % len(failures))
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
