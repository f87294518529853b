#!/usr/bin/env python3
"""Check the records, counters and status of the memory-sourced run at K1 4."""

import argparse
import os
import pickle
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
from caplib import bank, capture, network  # noqa: E402
from gen import COUNT, K1, STEP, BATCH  # noqa: E402

BIT_SRC_BUSY = 14
SRC_RESULT_LSB = 16


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    with open(os.path.join(args.out, "expected.pkl"), "rb") as handle:
        exp = pickle.load(handle)
    trace = caplib.read_trace(os.path.join(args.out, "trace.txt"))
    chk = caplib.Checker()
    if trace["end"] is None:
        chk.error("the trace has no end mark")
    rings = caplib.split_rings(trace)
    if len(rings) != 1:
        chk.error("%d rings read, expected 1" % len(rings))
        return chk.finish("memory-sourced run at K1 4")
    ring = rings[0]
    what = "memory-sourced run"
    records = caplib.parse_records(ring["raw"], STEP)
    print("check: %s, %d output records" % (what, len(records)))
    caplib.check_sequence(chk, records, what, first=0)
    caplib.check_offsets(chk, ring, records, what)
    if len(records) != COUNT:
        chk.error("%s: %d records, the run has %d windows" % (what, len(records), COUNT))

    # Model: banks from the power metric, one window a batch, outputs of each window's bank
    windows = capture.source_windows(exp["stream"], COUNT, K1, STEP)
    chooser = bank.BankChooser(exp["fb"], K1, primary=0, fb_en=True)
    choices = []
    for start in range(0, COUNT, BATCH):
        batch = [chooser.assign(inputs, False, [True, True], report=None)
                 for inputs in windows[start:start + BATCH]]
        chooser.issue(batch, False)
        choices += batch
    outputs = {b: network.forward(net, np.array(windows)) for b, net in exp["nets"].items()}
    compared = 0
    for record in records[:COUNT]:
        w = record.sequence
        where = "%s window %d" % (what, w)
        chk.expect(record.frame, 0, where + " frame number")
        chk.expect(record.window, w % 256, where + " window index")
        chk.expect(record.mode, capture.MODE_OUTPUT, where + " mode")
        chk.expect(record.bank, choices[w].bank, where + " bank (class %s)" % choices[w].klass)
        want = [complex(v) for v in outputs[choices[w].bank][w]]
        if record.erased:
            chk.error("%s: erased" % where)
        if record.values != want:
            chk.error("%s: outputs differ from bank %d, %s against %s"
                      % (where, choices[w].bank, record.values, want))
        elif record.raw != capture.output_record(w, 0, w % 256, choices[w].bank, want,
                                                 [False] * STEP).pack():
            chk.error("%s: record bytes differ from the ring format" % where)
        compared += STEP
    banks = "".join(str(c.bank) for c in choices)
    print("check: %s, %d symbols bit-exact, banks %s" % (what, compared, banks))
    if len(set(banks)) != 2:
        chk.error("%s: every window took bank %s, so one bank is untested" % (what, banks[0]))

    # Counters, status and interrupts
    for name, want in (("CAP_WRITTEN", COUNT), ("CAP_DROP", 0), ("SRC_ERR", 0),
                       ("FB_ENTRY", chooser.counts["FB_ENTRY"]),
                       ("FB_WINDOW", chooser.counts["FB_WINDOW"])):
        chk.expect(caplib.delta(trace, "src", "src_before", name), want, "%s %s" % (what, name))
    status = caplib.one(trace, "src_status")
    chk.expect((status >> SRC_RESULT_LSB) & 3, capture.SRC_DONE, what + " SRC_RESULT")
    chk.expect((status >> BIT_SRC_BUSY) & 1, 0, what + " SRC_BUSY")
    irq = caplib.one(trace, "src_irq")
    chk.expect((irq >> caplib.IRQ["SRC_DONE"]) & 1, 1, what + " SRC_DONE interrupt")
    chk.expect((irq >> caplib.IRQ["SRC_ERR"]) & 1, 0, what + " SRC_ERR interrupt")
    return chk.finish("memory-sourced run at K1 4")


if __name__ == "__main__":
    sys.exit(main())
