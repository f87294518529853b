#!/usr/bin/env python3
"""Check every run of the capture rerun test: run end, counts, bursts, placement and records."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
import live  # noqa: E402
import srclib  # noqa: E402
from caplib import capture, network  # noqa: E402
from plan import READERS, placements, window_of  # noqa: E402

COUNTED = ("CAP_WRITTEN", "CAP_DROP", "CAP_ERR")


def in_error(address, errors):
    return any(lo <= address <= hi for lo, hi, _ in errors)


def started_records(chk, name, seen, want_bursts, pos):
    """Records whose bursts the bus carried, which must be the first records as placed."""
    started = 0
    at = 0
    for bursts in want_bursts:
        if seen[at:at + len(bursts)] != bursts:
            break
        started += 1
        at += len(bursts)
    if at != len(seen):
        flat = [b for bursts in want_bursts for b in bursts]
        chk.error("%s: write bursts %s are not the records placed at %s (%s)"
                  % (name, [(hex(a), n) for a, n in seen[:12]], pos[:8],
                     [(hex(a), n) for a, n in flat[:12]]))
    return started


def outcome(chk, run, stopped, started, want_bursts):
    """Windows published, windows with error responses, error responses and the first failed."""
    if stopped or run.ring[1] < 2 * run.length:
        return 0, 0, 0, None
    if not run.errors:
        chk.expect(started, run.count, run.name + " records written")
        return run.count, 0, 0, None
    bad = None
    errors = windows = 0
    for r in range(started):
        hits = sum(1 for address, _ in want_bursts[r] if in_error(address, run.errors))
        if hits and bad is None:
            bad = r
        if hits and bad is not None:
            errors += hits
            windows += 1
    if bad is None:
        chk.error("%s: no record with an error response was written (%d started)"
                  % (run.name, started))
        return 0, 0, 0, None
    return bad, windows, errors, bad


def check_end_poll(chk, trace, name, end):
    """From the first poll that reads SRC_BUSY low, every window is counted and CAP_BUSY is low."""
    after = trace["counters"][name]
    start = [c for c, _, _, what in trace["reads"] if what == name + "_started"][0]
    for poll in trace["polls"]:
        clock, spad = poll[0], poll[3]
        if clock <= start or clock > end or (spad >> srclib.BIT_SRC_BUSY) & 1:
            continue
        for key, value in zip(COUNTED, poll[4:7]):
            if value != after[key]:
                chk.error("%s: %s reads %d at clock %d with SRC_BUSY low, %d at the end"
                          % (name, key, value, clock, after[key]))
        if (spad >> srclib.BIT_CAP_BUSY) & 1:
            chk.error("%s: CAP_BUSY high at clock %d with SRC_BUSY low" % (name, clock))
        return


def check_held(chk, trace, run, stopped, read, ptr0, pos):
    """While the reader holds CAP_RD the run writes the records that fit and then waits."""
    name = run.name
    size, length = run.ring[1], run.length
    fit = 0
    if not stopped and size >= 2 * length:
        model = capture.Ring(size, length)
        model.position = ptr0
        while fit < run.count and model.offer(read)[1] is not None:
            fit += 1
    held_ptr = srclib.value(trace, name + "_ptr_held")
    held = {key: srclib.counter_delta(trace, name + "_held", name + "_before", key)
            for key in COUNTED}
    print("check: %s: reader held at CAP_RD %d from CAP_PTR %d: CAP_PTR %d, CAP_WRITTEN +%d, "
          "CAP_DROP +%d, %d records fit" % (name, read, ptr0, held_ptr, held["CAP_WRITTEN"],
                                            held["CAP_DROP"], fit), flush=True)
    if stopped or size < 2 * length:
        return
    chk.expect(held["CAP_WRITTEN"], fit, name + " CAP_WRITTEN while the reader is held")
    chk.expect(held["CAP_DROP"], 0, name + " CAP_DROP while the reader is held")
    chk.expect(held_ptr, (pos[fit - 1] + length) % size if fit else ptr0,
               name + " CAP_PTR while the reader is held")


def check_records(chk, exp, run, records, seq0, written, pos):
    """One record read per published window, at its place and equal to the model's."""
    outputs = network.forward(exp["nets"][run.geometry], np.array(run.windows()))
    got = {}
    for record in records:
        w = (record.sequence - seq0) & 0xFFFFFFFF
        if w < run.count:
            got[w] = record
    chk.expect(sorted(got), list(range(written)), run.name + " windows read from the ring")
    for w, record in sorted(got.items()):
        if w >= written:
            continue
        if record.offset != pos[w]:
            chk.error("%s window %d: read at offset %d, placed at %d"
                      % (run.name, w, record.offset, pos[w]))
        want = capture.output_record((seq0 + w) & 0xFFFFFFFF, 0, w % 256, run.bank,
                                     [complex(v) for v in outputs[w]], [False] * run.step)
        if record.raw != want.pack():
            parsed = capture.parse(record.raw, run.step)
            chk.error("%s window %d: record differs from the model (sequence %d, frame %d, "
                      "window %d, bank %d, erased %d, symbols %s against %s)"
                      % (run.name, w, parsed.sequence, parsed.frame, parsed.window, parsed.bank,
                         parsed.erased, parsed.values[:2], want.values[:2]))


def check_run(chk, exp, trace, run, records, stopped, read):
    """Check one run, and return whether it ended and how many records it published."""
    name = run.name
    status, wait, deltas = srclib.report_run(trace, run)
    begin, end = window_of(trace, name)
    if status is None or wait is None or end is None:
        chk.error("%s: the script ended before the run was read (%s)"
                  % (name, srclib.ended_early(trace)))
        return False, 0
    size, length = run.ring[1], run.length
    ptr0 = srclib.value(trace, name + "_ptr0")
    seq0 = srclib.value(trace, name + "_seq0")
    irq = srclib.value(trace, name + "_irq")
    if run.commit:
        chk.expect(ptr0, 0, name + " CAP_PTR after the commit")
        chk.expect(seq0, 0, name + " CAP_SEQ after the commit")

    # Check that the run ended and left the sequencer idle
    if not wait[0]:
        chk.error("%s: SRC_BUSY still high after %d clocks, SPAD_STAT %s, CAP_WRITTEN +%d, "
                  "CAP_DROP +%d" % (name, wait[1], srclib.status_text(status),
                                    deltas["CAP_WRITTEN"], deltas["CAP_DROP"]))
        return False, 0
    chk.expect((status >> srclib.BIT_SRC_BUSY) & 1, 0, name + " SRC_BUSY")
    chk.expect((status >> srclib.BIT_CAP_BUSY) & 1, 0, name + " CAP_BUSY")
    chk.expect((status >> srclib.SRC_RESULT_LSB) & 3, capture.SRC_DONE, name + " SRC_RESULT")
    chk.expect(srclib.value(trace, name + "_seq_status") & 1, 1, name + " sequencer IDLE")
    chk.expect((irq >> caplib.IRQ["SRC_DONE"]) & 1, 1, name + " SRC_DONE interrupt")
    chk.expect((irq >> caplib.IRQ["SRC_ERR"]) & 1, 0, name + " SRC_ERR interrupt")
    chk.expect(deltas["SRC_ERR"], 0, name + " SRC_ERR")
    chk.expect(srclib.value(trace, name + "_seq"), (seq0 + run.count) & 0xFFFFFFFF,
               name + " CAP_SEQ")

    # Compare the bursts with the records placed from the pointer at the start
    pos = placements(size, length, run.count, ptr0)
    want_bursts = [capture.record_bursts(run.ring[0] + p, length) for p in pos]
    seen = [(address, beats + 1) for clock, _, address, beats in trace["bursts"]
            if begin <= clock <= end]
    started = started_records(chk, name, seen, want_bursts, pos)
    if stopped or size < 2 * length:
        chk.expect(len(seen), 0, name + " write bursts of a run that keeps no record")

    # Count every window as published, failed or dropped
    written, failed, errors, bad = outcome(chk, run, stopped, started, want_bursts)
    dropped = run.count - written - failed
    chk.expect(deltas["CAP_WRITTEN"], written, name + " CAP_WRITTEN")
    chk.expect(deltas["CAP_DROP"], dropped, name + " CAP_DROP")
    chk.expect(deltas["CAP_ERR"], errors, name + " CAP_ERR")
    chk.expect((irq >> caplib.IRQ["CAP_DROP"]) & 1, int(dropped > 0), name + " CAP_DROP interrupt")
    chk.expect((irq >> caplib.IRQ["CAP_ERR"]) & 1, int(errors > 0), name + " CAP_ERR interrupt")
    chk.expect((status >> srclib.BIT_CAP_STOPPED) & 1, int(stopped or errors > 0),
               name + " CAP_STOPPED")
    want_ptr = ptr0 if written == 0 else (pos[written - 1] + length) % size
    chk.expect(srclib.value(trace, name + "_ptr"), want_ptr, name + " CAP_PTR")

    check_end_poll(chk, trace, name, end)
    if READERS[run.reader][1]:
        check_held(chk, trace, run, stopped, read, ptr0, pos)
    check_records(chk, exp, run, records, seq0, written, pos)
    print("check: %s: %d written, %d dropped, %d error responses, %d bursts%s"
          % (name, written, dropped, errors, len(seen),
             "" if bad is None else ", first error on record %d" % bad), flush=True)
    return True, written


def main():
    args = srclib.arguments(__doc__)
    if args.case in live.PLAYS:
        return live.check(args)
    exp, trace = srclib.load(args.out)
    chk = caplib.Checker()
    if trace["end"] is None:
        chk.error("the trace has no end mark")
    srclib.check_reader(chk, trace)
    srclib.check_no_beats(chk, trace, "memory-sourced runs")
    rings = caplib.split_rings(trace)
    ring_index = -1
    stopped = False
    checked = 0
    published = {}
    read = 0
    for run in exp["runs"]:
        # Start a new ring at every commit, which also clears the stop
        if run.commit:
            ring_index += 1
            stopped = False
            published[ring_index] = 0
            read = 0
        if ring_index >= len(rings):
            chk.error("%s: the ring reader never started" % run.name)
            break
        records = caplib.parse_records(rings[ring_index]["raw"], run.step)
        for record in records:
            if not record.clean:
                chk.error("%s: record %d has nonzero reserved or padding bytes"
                          % (run.name, record.sequence))
        ended, written = check_run(chk, exp, trace, run, records, stopped, read)
        if not ended:
            break

        # Follow CAP_RD, which a reader that was not held has moved to CAP_PTR
        if not READERS[run.reader][2]:
            read = srclib.value(trace, run.name + "_ptr")
        published[ring_index] += written
        checked += 1
        stopped = stopped or bool(run.errors)

    # Check that every record read belongs to a run
    for index, count in published.items():
        chk.expect(len(rings[index]["raw"]), count, "records read from ring %d" % index)
    chk.expect(checked, len(exp["runs"]), "runs checked")
    if srclib.ended_early(trace):
        chk.error("the script ended at %s" % srclib.ended_early(trace))
    return chk.finish("capture rerun %s" % args.case)


if __name__ == "__main__":
    sys.exit(main())
