#!/usr/bin/env python3
"""Checks that the segment check stays off for a pilot layout the demapper buffer cannot hold."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from layout import LAYOUTS  # noqa: E402
from pkd_model import fsc as frame_model  # noqa: E402


def main():
    args = fsclib.parse_args()
    events = fsclib.load_events(args.out)
    layout = LAYOUTS[args.case]
    cfg = frame_model.Config(frame_len=layout["FRAME_LEN"], pilot_len=layout["PILOT_LEN"],
                             pilot_spacing=layout["PILOT_SPACING"])
    failures = []

    # Take the rule from the model
    on = frame_model.segment_check_on(cfg, args.lanes)
    print("pilot period %d symbols, PILOT_LEN %d, limit %d: the model has the check %s"
          % (cfg.pilot_spacing + cfg.pilot_len, cfg.pilot_len,
             frame_model.segment_period_max(args.lanes), "on" if on else "off"), flush=True)
    if on:
        failures.append("the layout of this case leaves the check on in the model")

    # Count the frames, the status bit at each start, the bounds judged and the entries opened
    starts = [v[0] for _, name, v in events if name == "seg_off"]
    judged = [v for _, name, v in events if name == "seg"]
    opened = [v for _, name, v in events if name in ("segopen", "segclose")]
    print("%d frame starts in lock, SEG_OFF read %s, %d bounds measured, %d entries opened or closed"
          % (len(starts), sorted(set(starts)), len(judged), len(opened)), flush=True)
    if len(starts) < 5:
        failures.append("only %d frame starts in lock" % len(starts))
    if any(v != 1 for v in starts):
        failures.append("SEG_OFF read 0 at %d frame starts" % sum(v != 1 for v in starts))
    if opened:
        failures.append("%d segment entries waited, so data would be held" % len(opened))
    for failure in failures:
        print("  %s" % failure)
    if failures:
        fsclib.fail("%d checks failed" % len(failures))
    print("TEST PASSED")


if __name__ == "__main__":
    main()
