#!/usr/bin/env python3
"""Input-idle timeout stimulus: gaps around each timeout, timeout changes and reset in a gap."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from pkd_model import fe  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", default=None)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    rows = []

    # Add a run of clocks with one valid, timeout and reset value
    def add(count, valid, timeout, reset=0):
        rows.extend([(valid, timeout, reset)] * count)

    # A gap from reset before the first sample declares nothing
    add(1500, 0, 16)

    # Gaps one short of, exactly at and past the timeout for several values
    for timeout in (16, 1, 3, 255):
        limit = timeout * fe.IDLE_UNIT
        for gap in (limit - 1, limit, limit + 1, limit + 200):
            add(50, 1, timeout)
            add(gap, 0, timeout)
        add(50, 1, timeout)

    # A disabled timeout over a long gap, and enabling it while the gap lasts
    add(3000, 0, 0)
    add(40, 0, 16)
    add(10, 1, 16)

    # Lower the timeout during a gap, then raise it while idle and turn it off
    add(700, 0, 16)
    add(1, 0, 8)
    add(200, 0, 8)
    add(30, 0, 20)
    add(30, 0, 0)
    add(20, 1, 16)

    # Reset in the middle of a gap disarms the timeout until the next sample
    add(800, 0, 16)
    add(3, 0, 16, 1)
    add(1100, 0, 16)
    add(20, 1, 16)
    add(1100, 0, 16)
    add(20, 1, 16)

    # Sparse valid traffic never reaches the timeout
    pattern = rng.random(20000) < 0.02
    for bit in pattern:
        rows.append((int(bit), 16, 0))
    add(20, 1, 16)

    with open(os.path.join(args.out, "stim.txt"), "w") as handle:
        for valid, timeout, reset in rows:
            handle.write("%d %d %d\n" % (valid, timeout, reset))
    valid = [r[0] for r in rows]
    timeout = [r[1] for r in rows]
    reset = [r[2] for r in rows]
    expected = fe.input_idle(valid, timeout, reset)
    np.save(os.path.join(args.out, "expected.npy"), np.array(expected, dtype=np.int8))
    print("wrote %d clocks, %d of them idle in the model" % (len(rows), int(sum(expected))),
          flush=True)


if __name__ == "__main__":
    main()
