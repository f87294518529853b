#!/usr/bin/env python3
"""Check every pass of the memory-sourced runs at the SEQ geometry corners against the model."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
import srclib  # noqa: E402
from caplib import bank, capture, network  # noqa: E402


def check_pass(chk, trace, run, pass_index, chooser, records, outputs):
    name, _, _ = run["passes"][pass_index]
    count, step, size = run["count"], run["step"], run["size"]
    first = pass_index * count
    status, wait, deltas = srclib.report_run(trace, srclib.Run(name, count, run["k1"], step,
                                                               run["ring"], 0, 0, []))
    if status is None or wait is None:
        chk.error("%s: the script ended before the pass was read (%s)"
                  % (name, srclib.ended_early(trace)))
        return False
    if not wait[0]:
        chk.error("%s: SRC_BUSY still high after %d clocks" % (name, wait[1]))
    started = srclib.value(trace, name + "_started")
    if (started >> srclib.SRC_RESULT_LSB) & 3 == capture.SRC_REFUSED:
        chk.error("%s: SRC_START refused, SPAD_STAT %s" % (name, srclib.status_text(started)))

    # Choose the bank of every window by the power metric and the hysteresis, BATCH at a time
    windows = capture.source_windows(run["samples"], count, run["k1"], step)
    choices = []
    for start in range(0, count, size):
        batch = [chooser.assign(w, False, [True, True], report=None)
                 for w in windows[start:start + size]]
        chooser.issue(batch, False)
        choices += batch
    mine = [r for r in records if first <= r.sequence < first + count]
    chk.expect(len(mine), count, name + " records read")
    exact = 0
    for record in mine:
        w = record.sequence - first
        c = choices[w]
        want = capture.output_record(record.sequence, 0, w % 256, c.bank,
                                     [complex(v) for v in outputs[c.bank][w]], [False] * step)
        if record.raw != want.pack():
            got = capture.parse(record.raw, step)
            chk.error("%s window %d: record differs from the model (frame %d, window %d, bank %d "
                      "against %d, erased %d, first symbols %s against %s)"
                      % (name, w, got.frame, got.window, got.bank, c.bank, got.erased,
                         got.values[:2], want.values[:2]))
        else:
            exact += 1
    banks = "".join(str(c.bank) for c in choices)
    print("check: %s: %d records bit-exact of %d, banks %s" % (name, exact, count, banks),
          flush=True)

    # Compare the status, interrupts and counters
    irq = srclib.value(trace, name + "_irq")
    chk.expect((status >> srclib.BIT_SRC_BUSY) & 1, 0, name + " SRC_BUSY")
    chk.expect((status >> srclib.SRC_RESULT_LSB) & 3, capture.SRC_DONE, name + " SRC_RESULT")
    chk.expect((status >> srclib.BIT_CAP_STOPPED) & 1, 0, name + " CAP_STOPPED")
    chk.expect((irq >> caplib.IRQ["SRC_DONE"]) & 1, 1, name + " SRC_DONE interrupt")
    chk.expect((irq >> caplib.IRQ["SRC_ERR"]) & 1, 0, name + " SRC_ERR interrupt")
    chk.expect(deltas["CAP_WRITTEN"], count, name + " CAP_WRITTEN")
    chk.expect(deltas["CAP_DROP"], 0, name + " CAP_DROP")
    chk.expect(deltas["CAP_ERR"], 0, name + " CAP_ERR")
    chk.expect(deltas["SRC_ERR"], 0, name + " SRC_ERR")
    chk.expect(srclib.value(trace, name + "_seq"), first + count, name + " CAP_SEQ")
    for counter in ("FB_ENTRY", "FB_WINDOW", "NO_BANK", "FB_REDIRECT", "MIXED_FB",
                    "OVERFLOW_SEG"):
        want = chooser.counts.get(counter, 0) - chooser.base.get(counter, 0)
        chk.expect(srclib.counter_delta(trace, name, name + "_before", counter), want,
                   "%s %s" % (name, counter))
    chooser.base = dict(chooser.counts)
    return True


def main():
    args = srclib.arguments(__doc__)
    exp, trace = srclib.load(args.out)
    chk = caplib.Checker()
    if trace["end"] is None:
        chk.error("the trace has no end mark (%s)" % srclib.ended_early(trace))
    srclib.check_reader(chk, trace)
    srclib.check_no_beats(chk, trace, "memory-sourced runs")
    rings = caplib.split_rings(trace)
    passes = 0
    for index, run in enumerate(exp["runs"]):
        name = run["name"]
        cst = srclib.value(trace, name + "_cst")
        frame_cst = srclib.value(trace, name + "_frame_cst")
        if cst is None:
            chk.error("%s: the script ended before the SEQ commit" % name)
            break
        if frame_cst is not None and (frame_cst >> 12) & 0xF:
            chk.error("%s: FRAME commit refused, ERR_FRAME %d" % (name, (frame_cst >> 12) & 0xF))
        if (cst >> 16) & 0xF:
            chk.error("%s: SEQ commit of K1 %d LEAD %d STEP %d BATCH %d refused, ERR_SEQ %d"
                      % (name, run["k1"], run["lead"], run["step"], run["batch"],
                         (cst >> 16) & 0xF))
        if index >= len(rings):
            chk.error("%s: the ring reader never started" % name)
            break
        ring = rings[index]
        records = caplib.parse_records(ring["raw"], run["step"])
        caplib.check_sequence(chk, records, name, first=0 if records else None)
        caplib.check_offsets(chk, ring, records, name)
        outputs = {b: network.forward(net, np.array(capture.source_windows(
            run["samples"], run["count"], run["k1"], run["step"])))
            for b, net in run["nets"].items()}
        _, primary, fb_en = run["passes"][0]
        chooser = bank.BankChooser(run["fb"], run["k1"], primary=primary, fb_en=bool(fb_en))
        chooser.base = dict(chooser.counts)
        for pass_index, (pass_name, pass_primary, pass_fb) in enumerate(run["passes"]):
            if pass_index:
                chooser.write_primary(pass_primary, [True, True])
                chooser.write_fb_en(pass_fb)
            if not check_pass(chk, trace, run, pass_index, chooser, records, outputs):
                break
            passes += 1
    print("check: %d passes of %d runs checked" % (passes, len(exp["runs"])), flush=True)
    return chk.finish("memory-sourced geometry runs")


if __name__ == "__main__":
    sys.exit(main())
