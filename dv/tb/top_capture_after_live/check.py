#!/usr/bin/env python3
"""Check the live frames and the records of a memory-sourced run started right after them."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
import srclib  # noqa: E402
from caplib import capture  # noqa: E402


def check_port(chk, exp, trace):
    """Every beat on the LLR port belongs to a whole live frame of the data symbols of its layout."""
    lanes = exp["lanes"]
    frames, faults = caplib.llr_frames(trace, lanes)
    for fault in faults[:10]:
        chk.error("LLR stream: " + fault)
    if len(faults) > 10:
        chk.error("LLR stream: %d more faults" % (len(faults) - 10))
    closed = sum(frame["beats"] for frame in frames)
    if closed != len(trace["beats"]):
        chk.error("LLR stream: %d of %d beats in no closed frame, the last at clock %d"
                  % (len(trace["beats"]) - closed, len(trace["beats"]), trace["beats"][-1][0]))
    data = exp["sent"].shape[1]
    for frame in frames:
        if len(frame["words"]) != data:
            chk.error("LLR frame at clock %d: %d data symbols, the layout has %d"
                      % (frame["clock"], len(frame["words"]), data))
    errors, bits = caplib.hard_decisions(frames, exp["sent"])
    erased = sum(sum(frame["erased"]) for frame in frames)
    print("check: %d live frames on the LLR port, %d symbols erased, %d of %d label bits wrong"
          % (len(frames), erased, errors, bits), flush=True)
    if len(frames) < 4:
        chk.error("%d frames on the LLR port of %d sent" % (len(frames), exp["frames"]))
    if bits == 0 or errors > 1e-3 * bits:
        chk.error("%d of %d hard-decision bits wrong" % (errors, bits))


def check_run(chk, exp, trace):
    """The run is accepted, ends and captures its own windows, every one exact."""
    run = exp["runs"][0]
    status, wait, deltas = srclib.report_run(trace, run)
    started = srclib.value(trace, "run_started")
    first = srclib.value(trace, "run_first_seq")
    if status is None or wait is None or started is None or first is None:
        chk.error("the script ended before the run was read (%s)" % srclib.ended_early(trace))
        return
    chk.expect((started >> srclib.SRC_RESULT_LSB) & 3, capture.SRC_NONE,
               "SRC_RESULT after the start at an idle sequencer")
    if not wait[0]:
        chk.error("SRC_BUSY still high after %d clocks" % wait[1])
    chk.expect((status >> srclib.SRC_RESULT_LSB) & 3, capture.SRC_DONE, "SRC_RESULT of the run")
    chk.expect(srclib.value(trace, "run_seq") - first, run.count, "CAP_SEQ over the run")
    ring = srclib.ring_of(trace, 0)
    records = caplib.parse_records(ring["raw"], run.step) if ring else []
    ours = [record for record in records if record.sequence >= first]
    print("check: %d records read, %d of them from sequence number %d on"
          % (len(records), len(ours), first), flush=True)
    chk.expect(len(ours), run.count, "records of the run read")
    srclib.check_records(chk, run, exp["nets"], ours, first, "run")
    if ours:
        print("check: run records %d to %d compared with the model"
              % (ours[0].sequence, ours[-1].sequence), flush=True)


def main():
    args = srclib.arguments(__doc__)
    exp, trace = srclib.load(args.out)
    chk = caplib.Checker()
    if trace["end"] is None:
        chk.error("the trace has no end mark")
    srclib.check_reader(chk, trace)
    check_port(chk, exp, trace)
    check_run(chk, exp, trace)
    return chk.finish("memory-sourced run after a live episode")


if __name__ == "__main__":
    sys.exit(main())
