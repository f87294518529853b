#!/usr/bin/env python3
"""Check the records, the load and the counters of the run with a bank load in flight."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
import srclib  # noqa: E402
from caplib import capture, network  # noqa: E402
from gen import COUNT, K1, STEP  # noqa: E402

BIT_LOAD_BUSY = 4
LOAD_RESULT_LSB = 8


def main():
    args = srclib.arguments(__doc__)
    exp, trace = srclib.load(args.out)
    chk = caplib.Checker()
    if trace["end"] is None:
        chk.error("the trace has no end mark")
    srclib.check_no_beats(chk, trace, "memory-sourced run")
    srclib.check_reader(chk, trace)
    chk.expect((srclib.value(trace, "cst") >> srclib.ERR_SEQ_LSB) & 0xF, 0, "ERR_SEQ")
    rings = caplib.split_rings(trace)
    if len(rings) != 1:
        chk.error("%d rings read, expected 1" % len(rings))
        return chk.finish("bank load during a run")

    # Compare every record with the network of the bank it names, because the windows that desire
    # the bank under load take the other one at a time that the load decides
    records = caplib.parse_records(rings[0]["raw"], STEP)
    caplib.check_sequence(chk, records, "run", first=0)
    caplib.check_offsets(chk, rings[0], records, "run")
    chk.expect(len(records), COUNT, "records read")
    windows = np.array(capture.source_windows(exp["samples"], COUNT, K1, STEP))
    outputs = {b: network.forward(net, windows) for b, net in exp["nets"].items()}
    exact = 0
    for record in records:
        w = record.sequence
        want = capture.output_record(w, 0, w % 256, record.bank,
                                     [complex(v) for v in outputs[record.bank][w]],
                                     [False] * STEP)
        if record.raw != want.pack():
            chk.error("window %d: record differs from the network of bank %d" % (w, record.bank))
        else:
            exact += 1
    banks = "".join(str(r.bank) for r in records)
    print("check: %d of %d records bit-exact, banks %s" % (exact, len(records), banks), flush=True)
    if len(set(banks)) != 2:
        chk.error("every window took bank %s, so the load met no window of its bank" % banks[:1])

    # Check the run end, the load result and the counters
    status = srclib.value(trace, "run_status")
    print("check: SPAD_STAT %s" % srclib.status_text(status), flush=True)
    chk.expect((status >> srclib.BIT_SRC_BUSY) & 1, 0, "SRC_BUSY")
    chk.expect((status >> srclib.SRC_RESULT_LSB) & 3, capture.SRC_DONE, "SRC_RESULT")
    chk.expect((status >> BIT_LOAD_BUSY) & 1, 0, "LOAD_BUSY")
    chk.expect((status >> LOAD_RESULT_LSB) & 0xF, caplib.LOAD_OK, "LOAD_RESULT")
    chk.expect(srclib.value(trace, "run_seq"), COUNT, "CAP_SEQ")
    after, before = trace["counters"]["after"], trace["counters"]["before"]
    for name, want in (("LOAD_DONE", 1), ("LOAD_ERR", 0), ("LOAD_REFUSED", 0),
                       ("CAP_WRITTEN", COUNT), ("CAP_DROP", 0), ("NO_BANK", 0)):
        chk.expect(after[name] - before[name], want, name)
    return chk.finish("bank load during a run")


if __name__ == "__main__":
    sys.exit(main())
