#!/usr/bin/env python3
"""Lock gained only past LOCK_ON, and every span decision by the thresholds of its run."""

import argparse
import importlib.util
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "str_common"))
import strlib  # noqa: E402


def load_events_check():
    """The lock rule of the timing event test."""
    path = os.path.join(HERE, "..", "str_events", "check.py")
    spec = importlib.util.spec_from_file_location("str_events_check", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    res = strlib.Result(os.path.join(args.out, "out.txt"))
    meta = strlib.load_json(os.path.join(args.out, "meta.json"))
    marks = [res.mark_clock(m["name"]) for m in meta] + [res.mark_clock("end")]
    failures = []

    # Check lock against what each run allows
    for index, m in enumerate(meta):
        lock_at = strlib.first_lock(res, marks[index], marks[index + 1])
        print("check: %s, LOCK_ON %d, LOCK_OFF %d, lock %s" % (
            m["name"], m["lock_on"], m["lock_off"],
            "at clock %d" % lock_at if lock_at is not None else "never seen"), flush=True)
        if m["locks"] and lock_at is None:
            failures.append("%s: never locked" % m["name"])
        if not m["locks"] and lock_at is not None:
            failures.append("%s: locked at clock %d" % (m["name"], lock_at))

    load_events_check().check_lock_rule(res, meta, marks, failures)
    strlib.finish(failures)


if __name__ == "__main__":
    main()
