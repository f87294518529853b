#!/usr/bin/env python3
"""Item streams for the timing lock detector, with full-scale items, broken alternation, tags and skips."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
from pkd_model import str as strm  # noqa: E402

IDLE = 64
# Clocks from the change of the averages at a span to their swap after the decision of that span
SWAP_DELAY = 8
# Symbols per clock at 600 Mbaud on the 320 MHz clock
RATE_600M = 600.0 / 320.0

# Each segment: LOCK_SPAN, LOCK_AVG, LOCK_ON, LOCK_OFF, open loop, symbols per clock (None packs
# a random number of items into each clock), clean stream, then blocks of (kind, items)
LATE = [("timed", 6000), ("late", 6000), ("timed", 4000)]
CASES = {
    "mixed": [
        (6, 3, 23, 8, 0, None, False,
         [("timed", 6000), ("full", 4000), ("timed", 4000), ("noise", 4000), ("swapped", 6000)]),
        (2, 1, 40, 20, 1, None, False,
         [("timed", 4000), ("full", 4000), ("swapped", 4000), ("timed", 4000)]),
        (8, 0, 64, 0, 0, None, False,
         [("timed", 8000), ("full", 6000), ("noise", 6000), ("timed", 8000)]),
    ],
    # At two symbols per clock in the large build, a span update lands in the clock of every swap
    "late": [(4, 2, 23, 8, 0, 2.0, True, LATE)],
    "short_span": [(span, 2, 23, 8, 0, 2.0, True, LATE) for span in (1, 2, 3, 4)],
    "short_span_600m": [(span, 2, 23, 8, 0, RATE_600M, True, LATE) for span in (1, 2, 3, 4)],
    # Spans of 9 and 10 clocks put the update one and two clocks after the swap
    "short_span_slow": [(4, 2, 23, 8, 0, rate, True, LATE) for rate in (1.7, 1.6)],
}


def block_items(kind, count, clean, rng):
    """T/2 items (i, q, tag, mid, slip) of one block, on-time item first."""
    items = []
    if kind in ("timed", "swapped"):
        symbols = rng.choice([-1.0, 1.0], size=(count // 2 + 1, 2))
        for k in range(count // 2):
            on = symbols[k] * 12000 + rng.normal(0, 300, 2)
            mid = 0.5 * (symbols[k] + symbols[k + 1]) * 12000 + rng.normal(0, 300, 2)
            first, second = (mid, on) if kind == "swapped" else (on, mid)
            items.append([int(first[0]), int(first[1]), 0, 0, 0])
            items.append([int(second[0]), int(second[1]), 0, 1, 0])
    elif kind == "late":
        # Start one item into a timed stream, so the midpoints carry the on-time label
        timed = block_items("timed", count + 2, True, rng)
        items = [[i, q, 0, k & 1, 0] for k, (i, q, _, _, _) in enumerate(timed[1:count + 1])]
    else:
        for k in range(count):
            if kind == "full":
                # Rail values make the detector's saturating term reach its limit
                i, q = (int(v) for v in rng.choice([-32768, 32767], 2))
            else:
                amp = int(rng.choice([300, 8000, 32767]))
                i, q = (int(v) for v in rng.integers(-amp, amp, 2))
            items.append([i, q, 0, k & 1, 0])

    # Break the alternation, tag items and mark skips now and then
    for item in [] if clean else items:
        if rng.random() < 0.02:
            item[3] ^= 1
        item[2] = int(rng.random() < 0.02)
        if not item[3] and rng.random() < 0.02:
            item[4] = strm.SLIP_SKIP
    return items


def pack(items, rate, lanes, rng):
    """Items of each clock, a random number up to the lanes or a steady rate."""
    groups = []
    index = 0
    clock = 0
    per_clock = None if rate is None else min(2.0 * rate, lanes)
    while index < len(items):
        if per_clock is None:
            take = int(rng.integers(0, lanes + 1))
        else:
            take = int((clock + 1) * per_clock) - int(clock * per_clock)
        groups.append(items[index:index + take])
        index += len(groups[-1])
        clock += 1
    return groups + [[]] * IDLE


def visible_averages(events):
    """Values of SPREAD_ON and SPREAD_MID as the bench records them, from (clock, order, pair).

    A swap lands before an update of the same clock, and a clock shows only its last pair."""
    shown = []
    last = (0, 0)
    events = sorted(events)
    for number, (clock, _, pair) in enumerate(events):
        if number + 1 < len(events) and events[number + 1][0] == clock:
            continue
        if pair != last:
            shown.append(pair)
            last = pair
    return shown


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", default="mixed", choices=sorted(CASES))
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed + 11 * args.lanes)
    lines = []
    expected = []
    print("gen: case %s, %d lanes" % (args.case, args.lanes), flush=True)

    for span, avg, lock_on, lock_off, open_loop, rate, clean, blocks in CASES[args.case]:
        lines.append("C %d %d %d %d %d" % (span, avg, lock_on, lock_off, open_loop))
        lines.append("R")
        detector = strm.LockDetector(lock_span=span, lock_avg=avg, lock_on=lock_on,
                                     lock_off=lock_off)
        events = []
        decisions = []
        items = [item for kind, count in blocks
                 for item in block_items(kind, count, clean, rng)]
        groups = pack(items, rate, args.lanes, rng)

        # Run the model clock by clock and place each change of the averages at its clock
        for clock, group in enumerate(groups):
            lines.append("S %d" % len(group) + "".join(
                " %04x %04x %d %d %d" % (i & 0xFFFF, q & 0xFFFF, tag, mid, slip)
                for i, q, tag, mid, slip in group))
            spans = detector.spans
            before = detector.decisions
            detector.clock([strm.Item(i=i, q=q, tag=bool(tag), mid=bool(mid), slip=slip,
                                      clock=clock, known=True)
                            for i, q, tag, mid, slip in group])
            swapped = detector.swap
            if open_loop and swapped:
                # An open loop keeps the strobe labels, so the averages stay where they were
                detector.average_on, detector.average_mid = (detector.average_mid,
                                                             detector.average_on)
            pair = (detector.average_on, detector.average_mid)
            if detector.spans != spans:
                events.append((clock, 1, (pair[1], pair[0]) if swapped and not open_loop else pair))
                if swapped and not open_loop:
                    events.append((clock + SWAP_DELAY, 0, pair))
            if detector.decisions != before:
                decisions.append((detector.decisions, int(detector.lock),
                                  int(swapped and not open_loop)))
        expected.append(dict(spreads=visible_averages(events), decisions=decisions))

        # Count the swaps that meet the update of a later span, by its distance in clocks
        updates = {clock for clock, order, _ in events if order == 1}
        near = [sum(1 for clock, order, _ in events if order == 0 and clock + gap in updates)
                for gap in range(3)]
        per_clock = "random" if rate is None else "%.3f" % min(rate, args.lanes / 2.0)
        print("gen: LOCK_SPAN %d, LOCK_AVG %d, LOCK_ON %d, LOCK_OFF %d, open loop %d, %s symbols "
              "per clock: %d items, %d decisions, %d with lock, %d swaps, %d/%d/%d of them 0/1/2 "
              "clocks before an update" % (
                  span, avg, lock_on, lock_off, open_loop, per_clock, len(items), len(decisions),
                  sum(d[1] for d in decisions), sum(d[2] for d in decisions), *near), flush=True)

    lines.append("E")
    with open(os.path.join(args.out, "stim.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(args.out, "expected.json"), "w") as handle:
        json.dump(expected, handle)


if __name__ == "__main__":
    main()
