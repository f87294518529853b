#!/usr/bin/env python3
"""Decimation bit-exact vectors for every stage count, gaps, tags, resets and stage changes"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from pkd_model import common, dec  # noqa: E402

RESET_CLOCKS = 5
IDLE_CLOCKS = 3
DRAIN_CLOCKS = 40
SWITCH_BLIND = 3


def samples(rng, count):
    """Noise and tones near full scale, with stretches that drive the output into saturation."""
    data_i = rng.normal(0, 6000, count)
    data_q = rng.normal(0, 6000, count)
    for _ in range(max(1, count // 500)):
        start = int(rng.integers(0, count - 64))
        length = int(rng.integers(16, 64))
        level = rng.choice([32767, -32768])
        pattern = np.full(length, level)
        if rng.random() < 0.5:
            # overshoot pattern: full scale with a gap that the side taps amplify
            pattern[length // 2:length // 2 + 3] = -level - 1 if level > 0 else 32767
        data_i[start:start + length] = pattern
        data_q[start:start + length] = -pattern if rng.random() < 0.5 else pattern
    data_i = np.clip(np.round(data_i), -32768, 32767).astype(np.int64)
    data_q = np.clip(np.round(data_q), -32768, 32767).astype(np.int64)
    tags = np.zeros(count, bool)
    for _ in range(max(1, count // 900)):
        start = int(rng.integers(0, count - 40))
        tags[start:start + int(rng.integers(1, 40))] = True
    return data_i, data_q, tags


def schedule(input_clocks, stages):
    """Output clock of every item of the chain after the given stage count."""
    clocks = list(input_clocks)
    for _ in range(dec.effective_stages(stages)):
        clocks = [clocks[2 * m + 1] + dec.STAGE_LATENCY for m in range(len(clocks) // 2)]
    return [clock + dec.OUTPUT_LATENCY for clock in clocks]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    lanes = args.lanes
    rng = np.random.default_rng(args.seed)
    groups = 2400 // lanes + 300

    # Phases: stage count, a reset cut, or a list of (group, stages) switches
    plan = [(0, None), (1, None), (2, None), (3, "cut"), (3, None), (4, None), (7, None),
            ([(0, 1), (groups // 5, 3), (2 * groups // 5, 0), (3 * groups // 5, 4),
              (4 * groups // 5, 2)], None)]

    stimulus = []
    expected = []
    for number, (stages, interrupt) in enumerate(plan):
        switches = stages if isinstance(stages, list) else [(0, stages)]
        data_i, data_q, tags = samples(rng, groups * lanes)

        # Lay out the clocks, traffic running through the reset
        base = len(stimulus)
        rows = []
        for index in range(RESET_CLOCKS):
            rows.append({"rst_n": 0, "valid": index >= 2, "stages": switches[0][1]})
        rows += [{"rst_n": 1, "valid": False, "stages": switches[0][1]}] * IDLE_CLOCKS
        group_clock = []
        switch_clock = {}
        current = switches[0][1]
        pending = list(switches[1:])
        while len(group_clock) < groups:
            if pending and len(group_clock) == pending[0][0]:
                current = pending.pop(0)[1]
                switch_clock[base + len(rows)] = current
            if rng.random() < 0.2:
                rows.append({"rst_n": 1, "valid": False, "stages": current})
            else:
                group_clock.append(base + len(rows))
                rows.append({"rst_n": 1, "valid": True, "stages": current})
        cut = None
        if interrupt == "cut":
            cut = group_clock[groups // 2] + 2
            rows = rows[:cut - base]
            group_clock = [clock for clock in group_clock if clock < cut]
        else:
            rows += [{"rst_n": 1, "valid": False, "stages": current}] * DRAIN_CLOCKS
        kept = len(group_clock) * lanes
        data_i, data_q, tags = data_i[:kept], data_q[:kept], tags[:kept]
        item_clock = [clock for clock in group_clock for _ in range(lanes)]

        # Model every stage count that this phase selects
        streams = {}
        for _, count in switches:
            out_i, out_q, out_tag = dec.chain(data_i, data_q, tags, count)
            streams[count] = (out_i, out_q, out_tag, schedule(item_clock, count))
        print("phase %d: stages %s, %d inputs, outputs %s" % (
            number, [count for _, count in switches], kept,
            {count: len(stream[0]) for count, stream in streams.items()}), flush=True)

        # Stimulus lines
        item = 0
        for offset, row in enumerate(rows):
            clock = base + offset
            if row["valid"] and row["rst_n"] and clock in group_clock:
                values = (data_i[item:item + lanes], data_q[item:item + lanes],
                          tags[item:item + lanes])
                item += lanes
                cnt = lanes
            else:
                values = (rng.integers(-32768, 32768, lanes), rng.integers(-32768, 32768, lanes),
                          rng.integers(0, 2, lanes))
                cnt = lanes if row["valid"] else 0
                if row["rst_n"]:
                    cnt = 0
            stimulus.append((row["rst_n"], cnt, row["stages"], common.pack_lanes(values[2], 1),
                             common.pack_lanes(values[0], 16), common.pack_lanes(values[1], 16)))

        # Expected lines from the stated latency of the selected stream
        by_clock = {}
        for count, (out_i, out_q, out_tag, clocks) in streams.items():
            for index, clock in enumerate(clocks):
                by_clock.setdefault((count, clock), []).append(index)
        blind = set()
        for clock in switch_clock:
            blind.update(range(clock, clock + SWITCH_BLIND))
        for offset, row in enumerate(rows):
            clock = base + offset
            check = 0 if (clock in blind or (cut is not None and clock >= cut - 1)) else 1
            # the output register shows the selection of the previous clock
            key = row["stages"] if offset == 0 else rows[offset - 1]["stages"]
            indices = by_clock.get((key, clock), [])
            out_i, out_q, out_tag, _ = streams[key]
            expected.append((check, len(indices),
                             common.pack_lanes([out_tag[index] for index in indices], 1),
                             common.pack_lanes([out_i[index] for index in indices], 16),
                             common.pack_lanes([out_q[index] for index in indices], 16)))

    for _ in range(4):
        stimulus.append((1, 0, 0, 0, 0, 0))
        expected.append((0, 0, 0, 0, 0))

    os.makedirs(args.out, exist_ok=True)
    digits = common.hex_digits(16 * lanes)
    with open(os.path.join(args.out, "stimulus.txt"), "w") as handle:
        for rst_n, cnt, stages, tag, data_i, data_q in stimulus:
            handle.write("%x %x %x %x %0*x %0*x\n" % (rst_n, cnt, stages, tag, digits, data_i,
                                                     digits, data_q))
    with open(os.path.join(args.out, "expected.txt"), "w") as handle:
        for check, cnt, tag, data_i, data_q in expected:
            handle.write("%x %x %x %0*x %0*x\n" % (check, cnt, tag, digits, data_i, digits,
                                                  data_q))
    print("wrote %d clocks" % len(stimulus), flush=True)


if __name__ == "__main__":
    main()
