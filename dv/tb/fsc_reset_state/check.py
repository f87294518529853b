#!/usr/bin/env python3
"""Status before the first lock from random initial state, on the run's seed and two more."""

import os
import shlex
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from gen import MODE  # noqa: E402

# STATE, FINE and MODE, without FRAME_NUM, which the flywheel advances in search as well
LOW_MASK = 0xFFFF
MODE_LSB = 4
MODE_MASK = 0xF
STATE_MASK = 0x3
EXTRA_SEEDS = (2, 3)


def check_run(folder, label):
    """STATE, FINE, MODE and FREQ must read their reset values until acquisition, and MODE 0 or the
    sent mode until lock."""
    events = fsclib.load_events(folder)
    locks = [c for c, name, _ in events if name == "lock"]
    if not locks:
        fsclib.fail("%s: never locked" % label)
    acquired = [c for c, name, v in events if name == "state" and v[0] != 0]
    stats = [(c, v[0], v[1]) for c, name, v in events if name == "stat"]
    modes = set()
    for cycle, word0, freq in stats:
        if cycle >= locks[0]:
            break
        mode = (word0 >> MODE_LSB) & MODE_MASK
        modes.add(mode)
        if cycle < acquired[0] and ((word0 & LOW_MASK) != 0 or freq != 0):
            fsclib.fail("%s: status %08x %08x at clock %d before acquisition" % (
                label, word0, freq, cycle))
        if mode not in (0, MODE):
            fsclib.fail("%s: MODE %d at clock %d before the first lock" % (label, mode, cycle))
    print("%s: status at reset values until acquisition at clock %d, MODE in %s until lock at "
          "clock %d" % (label, acquired[0], sorted(modes) or [0], locks[0]), flush=True)


def main():
    args = fsclib.parse_args()
    check_run(args.out, "seed %d" % args.seed)

    # Run the same model again from other random initial states
    command = shlex.split(os.environ.get("PKD_SIM_COMMAND", ""))
    if not command:
        fsclib.fail("no simulation command to run again")
    for seed in EXTRA_SEEDS:
        folder = os.path.join(args.out, "seed%d" % seed)
        os.makedirs(folder, exist_ok=True)
        for name in ("cfg.txt", "stim.txt"):
            shutil.copy(os.path.join(args.out, name), folder)
        again = [part if not part.startswith("+verilator+seed+") else "+verilator+seed+%d" % seed
                 for part in command]
        print("running the model again with %s" % again[2], flush=True)
        result = subprocess.run(again, cwd=folder, capture_output=True, text=True, timeout=300)
        if result.returncode or "TEST PASSED" not in result.stdout:
            fsclib.fail("seed %d: simulation failed" % seed)
        check_run(folder, "seed %d" % seed)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
