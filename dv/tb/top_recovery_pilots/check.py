#!/usr/bin/env python3
"""Check of the pilot layout recovery test: the checks of the lock frame recovery test, and the
loop frequency from every lock frame on."""

import importlib.util
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_common"))

import toplib  # noqa: E402

# Largest loop frequency error from the lock frame on, in turns per pilot period (Fine frequency in
# the frame sync interface)
FREQ_LIMIT = 1.0 / 16
FSC_FINE = 1 << 2
STATE_LOCK = 2


def load_lock_check():
    """The lock frame test's check, loaded under its own name beside this one."""
    spec = importlib.util.spec_from_file_location(
        "recovery_lock_check", os.path.join(HERE, "..", "top_recovery_lock", "check.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def signed(word):
    return word - (1 << 32) if word >> 31 else word


def frequency_checks(context, failures, notes):
    """FREQ against the carrier offset at every poll of each lock episode from its lock frame on,
    and the last frame in which FINE was seen."""
    setup = context["setup"]
    polls = context["polls"]
    poll_symbol = context["poll_symbol"]
    frame_len = setup["frame_len"]
    period = setup["pilot_len"] + setup["pilot_spacing"]
    build = "small" if setup["lanes"] == 1 else "large"
    windows = context["windows"]
    if polls and len(polls[0]) < 6:
        failures.append("the polls hold no FREQ word")
        return
    for number, window in enumerate(windows):
        if "lock_frame" not in window:
            continue
        begin = window["lock_frame"] * frame_len
        end = None
        if number + 1 < len(windows):
            frame, position = windows[number + 1]["affected"][0]
            end = frame * frame_len + position
        after = [p for p in polls if p[0] > window["bench_end"]]
        lock_clock = next((p[0] for p in after if p[4] & 0x3 == STATE_LOCK), None)
        episode = []
        for poll in after:
            if lock_clock is None or poll[0] < lock_clock:
                continue
            if poll[4] & 0x3 != STATE_LOCK or (end is not None and poll_symbol(poll) >= end):
                break
            if poll_symbol(poll) >= begin:
                episode.append(poll)
        fine = [p for p in after if p[4] & FSC_FINE and (end is None or poll_symbol(p) < end)]
        last_fine = int(np.floor(poll_symbol(fine[-1]) / frame_len)) if fine else None
        if not episode:
            failures.append("%s: no poll of FREQ in lock from the lock frame (sent frame %d) on" % (
                window["name"], window["lock_frame"]))
            continue
        errors = np.array([(signed(p[5]) / 2.0 ** 32 - setup["offset"]) * period
                           for p in episode])
        worst = int(np.argmax(np.abs(errors)))
        print("%s [%s]: FREQ from the lock frame (sent frame %d) to sent frame %d, %d polls, error "
              "up to %+.4f turn per pilot period (limit %.4f) in sent frame %d, %+.4f at the last "
              "poll, FINE last seen in sent frame %s" % (
                  window["name"], build, window["lock_frame"],
                  int(poll_symbol(episode[-1]) // frame_len), len(episode), errors[worst],
                  FREQ_LIMIT, int(poll_symbol(episode[worst]) // frame_len), errors[-1],
                  last_fine), flush=True)
        if abs(errors[worst]) > FREQ_LIMIT:
            failures.append("%s: FREQ %.4f turn per pilot period off in sent frame %d, after the "
                            "lock frame %d" % (window["name"], errors[worst],
                                               int(poll_symbol(episode[worst]) // frame_len),
                                               window["lock_frame"]))
    event = context["events"][0]
    figure = event.get("figure")
    print("RESULT %s [%s]: pilot blocks %s; first clean frame after the dropout %s, %s frame "
          "lengths after the first clean ADC sample; lock frame %s" % (
              setup["case"], build, ", ".join("%d (%d)" % tuple(b) for b in setup["blocks"]),
              event.get("clean_frame"), "%.3f" % figure if figure is not None else "none",
              event.get("lock_frame")), flush=True)


def main():
    return load_lock_check().main(extra=frequency_checks, named=True)


if __name__ == "__main__":
    sys.exit(main())
