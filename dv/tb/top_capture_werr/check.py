#!/usr/bin/env python3
"""Check the LLR port, the run end, the counters and the records around a capture write error."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
import srclib  # noqa: E402
from caplib import capture  # noqa: E402


def check_error_run(chk, exp, trace):
    """The record that got the error and those after it are not published, and the run ends."""
    run = exp["runs"][0]
    bad = exp["record"]
    name = run.name
    status, wait, deltas = srclib.report_run(trace, run)
    if status is None or wait is None:
        chk.error("the script ended before the run was read")
        return
    irq = srclib.value(trace, name + "_irq")
    if not wait[0]:
        chk.error("%s: SRC_BUSY still high after %d clocks" % (name, wait[1]))
    chk.expect((status >> srclib.BIT_SRC_BUSY) & 1, 0, name + " SRC_BUSY")
    chk.expect((status >> srclib.SRC_RESULT_LSB) & 3, capture.SRC_DONE, name + " SRC_RESULT")
    chk.expect((status >> srclib.BIT_CAP_STOPPED) & 1, 1, name + " CAP_STOPPED")
    for source, level in (("SRC_DONE", 1), ("CAP_ERR", 1), ("CAP_DROP", 1), ("SRC_ERR", 0)):
        chk.expect((irq >> caplib.IRQ[source]) & 1, level, "%s %s interrupt" % (name, source))

    # Records before the error are published, the rest are counted as dropped
    chk.expect(deltas["CAP_WRITTEN"], bad, name + " CAP_WRITTEN")
    chk.expect(deltas["CAP_ERR"], 1, name + " CAP_ERR")
    chk.expect(deltas["CAP_DROP"], run.count - bad - 1, name + " CAP_DROP")
    chk.expect(deltas["SRC_ERR"], 0, name + " SRC_ERR")
    chk.expect(srclib.value(trace, name + "_ptr"), bad * run.length, name + " CAP_PTR")
    chk.expect(srclib.value(trace, name + "_seq"), run.count, name + " CAP_SEQ")
    ring = srclib.ring_of(trace, 0)
    records = caplib.parse_records(ring["raw"], run.step) if ring else []
    caplib.check_sequence(chk, records, name, first=0)
    caplib.check_offsets(chk, ring, records, name)
    chk.expect([r.sequence for r in records], list(range(bad)), name + " sequence numbers read")
    srclib.check_records(chk, run, exp["nets"], records, 0, name)
    print("check: %s: %d records read before the error on record %d" % (name, len(records), bad),
          flush=True)


def main():
    args = srclib.arguments(__doc__)
    exp, trace = srclib.load(args.out)
    chk = caplib.Checker()
    if trace["end"] is None:
        chk.error("the trace has no end mark")
    srclib.check_reader(chk, trace)
    srclib.check_no_beats(chk, trace, "memory-sourced runs with a write error")
    check_error_run(chk, exp, trace)
    if srclib.ended_early(trace):
        chk.error("the script ended at %s" % srclib.ended_early(trace))
    elif srclib.check_after_commit(chk, trace):
        srclib.check_clean_run(chk, trace, exp["runs"][1], exp["nets"], exp["budget"], 1)
    print("check: %d write bursts, every one on ID 1 inside a 4 KB page" % len(trace["bursts"]))
    return chk.finish("capture write error, %s" % args.case)


if __name__ == "__main__":
    sys.exit(main())
