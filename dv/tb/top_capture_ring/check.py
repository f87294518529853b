#!/usr/bin/env python3
"""Check runs, counters and the commit after them on capture rings too small for two records."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
import srclib  # noqa: E402
from caplib import capture  # noqa: E402

def refused_commit(trace):
    cst = srclib.value(trace, "ring_commit_cst")
    return cst is not None and (cst >> srclib.ERR_SEQ_LSB) & 0xF


def check_small_source(chk, exp, trace):
    """The run on the small ring is taken and ends with every record dropped and counted."""
    run = exp["runs"][0]
    size, length = run.ring[1], run.length
    status, wait, deltas = srclib.report_run(trace, run)
    if status is None or wait is None:
        chk.error("the script ended before the run on the small ring was read")
        return
    started = srclib.value(trace, "small_started")
    irq = srclib.value(trace, "small_irq")

    # The commit and the start take the ring, which holds no record
    code = refused_commit(trace)
    if code:
        chk.error("ring of %d bytes refused at the SEQ commit (ERR_SEQ %d)" % (size, code))
    if (started >> srclib.SRC_RESULT_LSB) & 3 == capture.SRC_REFUSED:
        chk.error("run on a ring of %d bytes refused at SRC_START" % size)

    # The run ends and accounts for every window
    if not wait[0]:
        chk.error("run on a ring of %d bytes (records of %d): SRC_BUSY still high after %d clocks, "
                  "CAP_WRITTEN +%d, CAP_DROP +%d, SPAD_STAT 0x%08x"
                  % (size, length, wait[1], deltas["CAP_WRITTEN"], deltas["CAP_DROP"], status))
    chk.expect((status >> srclib.BIT_SRC_BUSY) & 1, 0, "SRC_BUSY after the run")
    chk.expect((status >> srclib.SRC_RESULT_LSB) & 3, capture.SRC_DONE, "SRC_RESULT of the run")
    chk.expect((irq >> caplib.IRQ["SRC_DONE"]) & 1, 1, "SRC_DONE interrupt of the run")
    written, dropped = deltas["CAP_WRITTEN"], deltas["CAP_DROP"]
    if written + dropped != run.count:
        chk.error("CAP_WRITTEN +%d and CAP_DROP +%d account for %d of %d windows"
                  % (written, dropped, written + dropped, run.count))
    chk.expect(deltas["CAP_ERR"], 0, "CAP_ERR of the run")
    chk.expect(srclib.value(trace, "small_seq"), run.count, "CAP_SEQ after the run")
    if size < 2 * length:
        chk.expect(written, 0, "records written to a ring of %d bytes for records of %d"
                   % (size, length))
        chk.expect(dropped, run.count, "records dropped on a ring of %d bytes" % size)
    chk.expect((irq >> caplib.IRQ["CAP_DROP"]) & 1, int(dropped > 0), "CAP_DROP interrupt")

    # Every record read is one of the run's, bit-exact and in order
    ring = srclib.ring_of(trace, 0)
    records = caplib.parse_records(ring["raw"], run.step) if ring else []
    chk.expect(len(records), written, "records read against CAP_WRITTEN")
    srclib.check_records(chk, run, exp["nets"], records, 0, "small ring")
    ptr = srclib.value(trace, "small_ptr")
    want = (records[-1].offset + length) % size if records else 0
    chk.expect(ptr, want, "CAP_PTR after the run")
    print("check: ring of %d bytes, records of %d: %d written, %d dropped, sequence numbers %s"
          % (size, length, written, dropped, [r.sequence for r in records]), flush=True)


def check_source_case(chk, exp, trace):
    srclib.check_no_beats(chk, trace, "memory-sourced runs")
    check_small_source(chk, exp, trace)
    if srclib.ended_early(trace):
        chk.error("the script ended at %s" % srclib.ended_early(trace))
        return
    if srclib.check_after_commit(chk, trace):
        srclib.check_clean_run(chk, trace, exp["runs"][1], exp["nets"], exp["budget"], 1)


def check_live_case(chk, exp, trace):
    lanes = exp["lanes"]
    size, length = exp["ring"][1], exp["length"]
    per_frame = exp["fmt"]["frame_len"] // exp["step"]
    before, after = trace["counters"]["live_before"], trace["counters"]["live"]
    deltas = {name: after[name] - before[name] for name in ("CAP_WRITTEN", "CAP_DROP", "CAP_ERR",
                                                             "OVERFLOW_SEG", "FRAME_DROP")}
    offered = srclib.value(trace, "live_seq")
    status = srclib.value(trace, "live_status")

    # The LLR stream is untouched by the ring
    frames, faults = caplib.llr_frames(trace, lanes)
    for fault in faults[:10]:
        chk.error("LLR stream: " + fault)
    tails = 1 if trace["tails"] else 0
    errors, bits = caplib.hard_decisions(frames, exp["sent"])
    print("check: live run, %d frames on the LLR port and %d completed by the idle flush, %d of %d "
          "label bits wrong" % (len(frames), tails, errors, bits), flush=True)
    if len(frames) < 4:
        chk.error("live run: %d frames on the LLR port" % len(frames))
    if bits == 0 or errors > 1e-3 * bits:
        chk.error("live run: %d of %d hard-decision bits wrong" % (errors, bits))
    chk.expect(deltas["OVERFLOW_SEG"], 0, "OVERFLOW_SEG of the live run")
    chk.expect(deltas["FRAME_DROP"], 0, "FRAME_DROP of the live run")

    # Capture: every window offered is written or dropped and counted
    ring = srclib.ring_of(trace, 0)
    records = caplib.parse_records(ring["raw"], exp["step"]) if ring else []
    print("check: live run, ring of %d bytes, records of %d: CAP_SEQ %s, CAP_WRITTEN +%d, "
          "CAP_DROP +%d, CAP_ERR +%d, %d records read, SPAD_STAT %s"
          % (size, length, offered, deltas["CAP_WRITTEN"], deltas["CAP_DROP"], deltas["CAP_ERR"],
             len(records), srclib.status_text(status)), flush=True)
    code = refused_commit(trace)
    if code:
        chk.error("ring of %d bytes refused at the SEQ commit (ERR_SEQ %d)" % (size, code))
    chk.expect(offered, per_frame * (len(frames) + tails), "CAP_SEQ against the frames")
    chk.expect(deltas["CAP_WRITTEN"] + deltas["CAP_DROP"], offered,
               "CAP_WRITTEN + CAP_DROP against CAP_SEQ")
    chk.expect(deltas["CAP_ERR"], 0, "CAP_ERR of the live run")
    chk.expect(len(records), deltas["CAP_WRITTEN"], "records read against CAP_WRITTEN")
    if size < 2 * length:
        chk.expect(deltas["CAP_WRITTEN"], 0, "records written to a ring of %d bytes" % size)
        chk.expect(deltas["CAP_DROP"], offered, "records dropped on a ring of %d bytes" % size)
    caplib.check_sequence(chk, records, "live ring")
    for record in records:
        if record.mode != capture.MODE_OUTPUT or record.bank != 0:
            chk.error("live ring: record %d of mode %d and bank %d"
                      % (record.sequence, record.mode, record.bank))
        if record.offset + length > size:
            chk.error("live ring: record %d at offset %d passes the end of the ring"
                      % (record.sequence, record.offset))
    for a, b in zip(records, records[1:]):
        windows = (b.frame * per_frame + b.window) - (a.frame * per_frame + a.window)
        if windows != b.sequence - a.sequence:
            chk.error("live ring: records %d and %d are %d windows apart by frame and index"
                      % (a.sequence, b.sequence, windows))
    print("check: live run, sequence numbers of the records read %s"
          % [r.sequence for r in records], flush=True)
    srclib.check_after_commit(chk, trace)


def main():
    args = srclib.arguments(__doc__)
    exp, trace = srclib.load(args.out)
    chk = caplib.Checker()
    if trace["end"] is None:
        chk.error("the trace has no end mark")
    srclib.check_reader(chk, trace)
    if exp["live"]:
        check_live_case(chk, exp, trace)
    else:
        check_source_case(chk, exp, trace)
    return chk.finish("capture ring of %s" % args.case)


if __name__ == "__main__":
    sys.exit(main())
