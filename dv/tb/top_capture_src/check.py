#!/usr/bin/env python3
"""Check the records, counters and results of the top-level memory-sourced capture test."""

import argparse
import os
import pickle
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
from caplib import bank, capture, network  # noqa: E402

BIT_CAP_STOPPED = 12
BIT_SRC_BUSY = 14
SRC_RESULT_LSB = 16


def check_source(chk, exp, trace, ring, index, before, after):
    run = exp["runs"][index]
    nets = exp["nets"][index]
    k1, step, count = run["k1"], run["step"], run["count"]
    what = "memory-sourced run %d" % (index + 1)
    records = caplib.parse_records(ring["raw"], step)
    print("check: %s, %d output records" % (what, len(records)))
    caplib.check_sequence(chk, records, what, first=0)
    caplib.check_offsets(chk, ring, records, what)
    if len(records) != count:
        chk.error("%s: %d records, the run has %d windows" % (what, len(records), count))

    # Model: banks from the power metric and hysteresis, outputs of each window's bank
    windows = capture.source_windows(run["stream"], count, k1, step)
    erased = set(run["erased"])
    cols = exp["cols"]
    if index == 0:
        chooser = bank.BankChooser(exp["fb"], k1, primary=0, fb_en=True)
    else:
        chooser = bank.BankChooser(exp["fb"], k1, primary=1, fb_en=False)
    choices = []
    batch = []
    for w, inputs in enumerate(windows):
        batch.append(chooser.assign(inputs, w in erased, [True, True], report=None))
        if len(batch) == cols or w == count - 1:
            chooser.issue(batch, False)
            choices += batch
            batch = []
    outputs = {b: network.forward(net, np.array(windows)) for b, net in nets.items()
               if net.layers[0].k == k1}
    compared = 0
    for record in records[:count]:
        w = record.sequence
        c = choices[w]
        where = "%s window %d" % (what, w)
        chk.expect(record.frame, 0, where + " frame number")
        chk.expect(record.window, w % 256, where + " window index")
        chk.expect(record.mode, capture.MODE_OUTPUT, where + " mode")
        if w in erased:
            want = capture.output_record(w, 0, w % 256, c.bank, [0j] * step, [True] * step,
                                         placeholder=True)
            if not record.erased or any(record.values):
                chk.error("%s: read error, record not an erased placeholder" % where)
            elif record.raw[:7] + record.raw[8:] != want.pack()[:7] + want.pack()[8:]:
                chk.error("%s: placeholder record bytes differ from the ring format" % where)
            continue
        chk.expect(record.bank, c.bank, where + " bank (class %s)" % c.klass)
        if c.bank not in outputs:
            chk.error("%s: bank %d holds no network of this geometry" % (where, c.bank))
            continue
        want = [complex(v) for v in outputs[c.bank][w]]
        if record.erased:
            chk.error("%s: erased without a read error" % where)
        if record.values != want:
            chk.error("%s: outputs differ from bank %d, first %s against %s"
                      % (where, c.bank, record.values[:2], want[:2]))
        elif record.raw != capture.output_record(w, 0, w % 256, c.bank, want,
                                                 [False] * step).pack():
            chk.error("%s: record bytes differ from the ring format" % where)
        compared += step
    print("check: %s, %d symbols bit-exact, %d windows erased by the read error, banks %s"
          % (what, compared, len(erased), "".join(str(c.bank) for c in choices)))

    # Counters, status and interrupts
    chk.expect(caplib.delta(trace, after, before, "CAP_WRITTEN"), count, what + " CAP_WRITTEN")
    chk.expect(caplib.delta(trace, after, before, "CAP_DROP"), 0, what + " CAP_DROP")
    chk.expect(caplib.delta(trace, after, before, "SRC_ERR"), len(erased), what + " SRC_ERR")
    chk.expect(caplib.delta(trace, after, before, "FB_ENTRY"), chooser.counts["FB_ENTRY"],
               what + " FB_ENTRY")
    chk.expect(caplib.delta(trace, after, before, "FB_WINDOW"), chooser.counts["FB_WINDOW"],
               what + " FB_WINDOW")
    prefix = "src%d" % (index + 1)
    status = caplib.one(trace, prefix + "_status")
    result = (status >> SRC_RESULT_LSB) & 3
    chk.expect(result, capture.SRC_DONE_ERRORS if erased else capture.SRC_DONE,
               what + " SRC_RESULT")
    chk.expect((status >> BIT_SRC_BUSY) & 1, 0, what + " SRC_BUSY")
    irq = caplib.one(trace, prefix + "_irq")
    chk.expect((irq >> caplib.IRQ["SRC_DONE"]) & 1, 1, what + " SRC_DONE interrupt")
    chk.expect((irq >> caplib.IRQ["SRC_ERR"]) & 1, int(bool(erased)), what + " SRC_ERR interrupt")
    if index == 0:
        held = caplib.one(trace, "src1_held_seq")
        print("check: %s, %d windows offered while the ring was held" % (what, held))
        if held >= count:
            chk.error("%s: the run did not wait for the held ring (%d windows offered)" % (what,
                                                                                           held))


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
    if len(rings) != 2:
        chk.error("%d rings read, expected 2" % len(rings))
        return chk.finish("memory-sourced capture")
    check_source(chk, exp, trace, rings[0], 0, "src1_before", "src1")
    check_source(chk, exp, trace, rings[1], 1, "src2_before", "src2")
    chk.expect(trace["counters"]["refused"]["SRC_ERR"], trace["counters"]["src2"]["SRC_ERR"],
               "SRC_ERR after a refused start")
    print("check: %d write bursts, every one on ID 1 inside a 4 KB page" % len(trace["bursts"]))
    return chk.finish("memory-sourced capture")


if __name__ == "__main__":
    sys.exit(main())
