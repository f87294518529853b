#!/usr/bin/env python3
"""Checks of the carrier frequency step test."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import CHECK_FROM  # noqa: E402

DATA = 3


def main():
    args = fsclib.parse_args()
    first, second = np.loadtxt(os.path.join(args.out, "offsets.txt"))
    res = fsclib.load_out(args.out)
    truth = fsclib.load_truth(args.out)
    count = len(res["cycle"])
    change = int(truth["segment_start"][1])
    if count <= change:
        fsclib.fail("%d items out, the step is at item %d" % (count, change))
    failures = []
    print("offset %+.5f then %+.5f turn per symbol, %d items out" % (first, second, count),
          flush=True)

    # Check the frames before the step for lock and for data left unerased
    index = np.arange(count)
    data = ((truth["kind"][:count] == DATA) & (truth["mid"][:count] == 0)
            & (truth["tag"][:count] == 0) & (res["lock"] == 1))
    before = data & (index < change) & (truth["frame"][:count] >= CHECK_FROM)
    tagged = int(np.count_nonzero(res["tag"][before]))
    print("before the step: %d locked data symbols from frame %d, %d of them erased"
          % (np.count_nonzero(before), CHECK_FROM, tagged), flush=True)
    if not np.any(before):
        failures.append("no locked data before the step")
    if tagged:
        failures.append("%d locked data symbols erased before the step" % tagged)

    # Check every locked data symbol from the step on, which must be erased or right
    after = data & (index >= change)
    y = res["i"][after] + 1j * res["q"][after]
    sent = truth["sym"][:count][after]
    wrong = np.real(y * np.conj(sent)) <= np.abs(np.imag(y * np.conj(sent)))
    kept = res["tag"][after] == 0
    bad = int(np.count_nonzero(wrong & kept))
    print("after the step: %d locked data symbols, %d erased, %d unerased and wrong"
          % (np.count_nonzero(after), np.count_nonzero(~kept), bad), flush=True)
    if bad:
        failures.append("%d unerased wrong data symbols after the step" % bad)
    for failure in failures:
        print("  %s" % failure)
    if failures:
        fsclib.fail("%d checks failed" % len(failures))
    print("TEST PASSED")


if __name__ == "__main__":
    main()
