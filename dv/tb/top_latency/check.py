#!/usr/bin/env python3
"""Latencies of the top-level latency test against the interface specification."""

import argparse
import sys

import measure

# Chain latency table of the interface specification, per build and DEC_STAGES: clocks from the
# ADC sample at an item's strobe instant to the item leaving the frame unit, to the frame start, and
# from the ADC sample of a window's ready point to its assignment
FSC_OUT = {(4, 0): (245, 246), (1, 0): (654, 655), (4, 1): (268, 300), (1, 1): (732, 860)}
FRAME_START_ADC = {(4, 0): (226, 227), (1, 0): (634, 635), (4, 1): (249, 281), (1, 1): (710, 838)}
ASSIGN = {(4, 0): (266, 267), (1, 0): (682, 683), (4, 1): (297, 329), (1, 1): (788, 916)}
# Mixed batches after a swap, with the reference network in both banks, delay the assignment by
# at most this much more
ASSIGN_AFTER_SWAP = 137
FSC_DELAY = 19
# Frame start in lock, in clocks after the first unique-word item leaves timing recovery
FRAME_START = {(4, 0): (0, 1), (1, 0): (-2, -1), (4, 1): (-1, 0), (1, 1): (-4, -3)}
# Injected skip (code 1) and insert (code 2) at DEC_STAGES 0: clocks from the marked symbol's centre
# ADC sample to the control strobe at the unit, and from the strobe to the marked item leaving
# timing recovery, each allowed 2 clocks either way
MARK = {(4, 1): (209, 17), (4, 2): (203, 24), (1, 1): (616, 19), (1, 2): (587, 50)}
MARK_SLACK = 2
# A swap applies to windows assigned after the control strobe at the unit
SWAP_FIRST = 1
# Windows of the tentative frame that wait for the declaration of lock are assigned from this many
# clocks after fsc_lock rises, at most one per clock
HELD_FIRST = 4


def within(name, value, bounds, failures):
    low, high = bounds
    good = low <= value <= high
    print("check: %s %s, specified %d to %d: %s" % (name, value, low, high,
                                                  "ok" if good else "ERROR"), flush=True)
    if not good:
        failures.append(name)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", required=True)
    args = parser.parse_args()
    result = measure.measure(args.out)
    setup = result["setup"]
    key = (args.lanes, setup["stages"])
    failures = []
    print("check: %s, %d lanes, %d halfband stages" % (args.case, args.lanes, setup["stages"]),
          flush=True)

    # Fixed delays through the chain
    if result["fsc_delay"] != [FSC_DELAY]:
        failures.append("frame unit delay %s" % result["fsc_delay"])
    print("check: frame unit delay %s clocks" % result["fsc_delay"], flush=True)
    within("ADC to frame unit output, least", min(result["fsc_out"]), FSC_OUT[key], failures)
    within("ADC to frame unit output, most", max(result["fsc_out"]), FSC_OUT[key], failures)
    within("frame start after the ADC, earliest", min(result["frame_start_adc"]),
           FRAME_START_ADC[key], failures)
    within("frame start after the ADC, latest", max(result["frame_start_adc"]),
           FRAME_START_ADC[key], failures)
    within("frame start after timing recovery, earliest", min(result["frame_start"]),
           FRAME_START[key], failures)
    within("frame start after timing recovery, latest", max(result["frame_start"]),
           FRAME_START[key], failures)

    # Assignment, swap and injected steps, on the run without backpressure
    if args.case.startswith("flow"):
        # A window that would be assigned before the hold of the tentative frame ends waits for it,
        # and the windows that waited are assigned at most one per clock from then on
        low, high = ASSIGN[key]
        held = []
        regular = []
        for clock, latency, after_rise in result["assign_all"]:
            if after_rise - latency + low < HELD_FIRST:
                held.append((after_rise, latency))
            else:
                regular.append((clock, latency))
        print("check: episode begun on a tentative frame: %s, %d windows held for the lock, "
              "assigned %s clocks after its rise" % (result["first_tentative"], len(held),
                                                     [h for h, _ in held]), flush=True)
        if not result["first_tentative"]:
            failures.append("the first frame start of the episode is not tentative")
        for k, (after_rise, latency) in enumerate(held):
            if after_rise < HELD_FIRST + k or (after_rise > HELD_FIRST + k and latency > high):
                failures.append("held window %d assigned %d clocks after the lock rise" % (
                    k, after_rise))
        strobe = result["swap_strobe"]
        before = [latency for clock, latency in regular if clock <= strobe]
        after = [latency for clock, latency in regular if clock > strobe]
        within("window assignment before the swap, least", min(before), ASSIGN[key], failures)
        within("window assignment before the swap, most", max(before), ASSIGN[key], failures)
        within("window assignment after the swap, most", max(after),
               (low, high + ASSIGN_AFTER_SWAP), failures)
        swap = result["swap"]
        print("check: swap strobe at clock %d, last window on bank %d at %+d, first on bank %d "
              "at %+d" % (swap["strobe"], swap["old_primary"], swap["last_old"],
                          swap["new_primary"], swap["first_new"]), flush=True)
        if swap["last_old"] > SWAP_FIRST - 1 or swap["first_new"] < SWAP_FIRST or \
                swap["old_primary"] != 1 or swap["new_primary"] != 0:
            failures.append("swap")
        if len(result["marks"]) != 2:
            failures.append("%d marks found, 2 injected" % len(result["marks"]))
        for mark in result["marks"]:
            print("check: %s mark leaves timing recovery %d clocks after the strobe, at frame "
                  "position %d" % ("skip" if mark["code"] == 1 else "insert", mark["str_out"],
                                   mark["position"]), flush=True)
            if setup["stages"] == 0:
                centre, out = MARK[(args.lanes, mark["code"])]
                within("marked symbol's centre before the strobe", -mark["symbol_arrival"],
                       (centre - MARK_SLACK, centre + MARK_SLACK), failures)
                within("marked item after the strobe", mark["str_out"],
                       (out - MARK_SLACK, out + MARK_SLACK), failures)

    # Output stall: report the drops and the first clean frame after it
    if "stall" in result:
        stall = result["stall"]
        print("check: %d-clock stall, first drop %d clocks into it, last %d clocks after it, "
              "%d segments, frames %s erased, first clean frame %s, its unique word %s clocks "
              "after the stall" % (stall["length"], stall["first_drop"], stall["last_drop"],
                                   stall["segments"], stall["erased_frames"],
                                   stall["first_clean_after"], stall["first_clean_arrival"]),
              flush=True)
        if stall["first_clean_after"] is None:
            failures.append("no clean frame after the stall")

    # Idle flush at the end of the file, where no segment was dropped
    flush = result["flush"]
    print("check: idle flush after %d ADC samples, %d symbols formed, %d windows ready, %d kept, "
          "first erased data symbol at position %s, rule %d" % (
              flush["samples"], flush["formed"], flush["ready_windows"], flush["kept"],
              flush["first_erased_position"], flush["predicted_position"]), flush=True)
    if "stall" not in result and flush["first_erased_position"] != flush["predicted_position"]:
        failures.append("first erased symbol of the flushed frame")

    if failures:
        print("TEST FAILED: %s" % ", ".join(failures), flush=True)
        return 1
    print("TEST PASSED", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
