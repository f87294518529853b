#!/usr/bin/env python3
"""Check the bursts, record bytes, placement and counts of the split-record test against the model."""

import argparse
import json
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from pkd_model import capture  # noqa: E402


def beat_bytes(text):
    return int(text, 16).to_bytes(capture.BEAT_BYTES, "little")


def read_trace(path):
    """Phases of the trace, each with its bursts, beats, reads and end counts."""
    phases = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            kind = fields[0]
            if kind == "p":
                phases.append(dict(index=int(fields[1]), bursts=[], beats=[], reads=[], end=None))
            elif not phases:
                raise SystemExit("TEST FAILED: trace line %d before the first phase" % number)
            elif kind == "a" and len(fields) == 4:
                phases[-1]["bursts"].append(tuple(int(f) for f in fields[1:]))
            elif kind == "w" and len(fields) == 2:
                phases[-1]["beats"].append(beat_bytes(fields[1]))
            elif kind == "r" and len(fields) == 3:
                data = bytes.fromhex(fields[2])
                # Each beat is printed high byte first
                data = b"".join(data[i:i + 16][::-1] for i in range(0, len(data), 16))
                phases[-1]["reads"].append((int(fields[1]), data))
            elif kind == "e" and len(fields) == 7:
                phases[-1]["end"] = [int(f) for f in fields[1:]]
            else:
                raise SystemExit("TEST FAILED: trace line %d unreadable: %s" % (number, line.strip()))
    return phases


class Checker:
    def __init__(self):
        self.errors = 0

    def error(self, text):
        self.errors += 1
        if self.errors <= 20:
            print("check: %s" % text)


def check_phase(chk, exp, got):
    name = "phase %d (K1 %d, %s)" % (got["index"], exp["k1"], exp["name"])
    lines = exp["lines"]
    length = lines * capture.LINE
    base = exp["base"] * capture.LINE
    if length != capture.record_length(exp["k1"]):
        chk.error("%s: record length differs from the model" % name)
    ring = capture.Ring(exp["size"], lines)
    bursts = list(got["bursts"])
    beats = list(got["beats"])
    written = []
    splits = set()
    wraps = 0
    last_seq = -1

    # Walk the bursts record by record, as the model places and splits them
    while bursts:
        address, count, read = bursts[0]
        offset = address // capture.LINE - exp["base"]
        want = ring.fits(read)
        if want is None or offset != want:
            chk.error("%s: record at line %d, the ring rule places it at %s (CAP_RD %d)"
                      % (name, offset, want, read))
            return written
        plan = capture.record_bursts(address, length)
        taken = [(a, c) for a, c, _ in bursts[:len(plan)]]
        if taken != plan:
            chk.error("%s: bursts %s for the record at 0x%x, the model gives %s"
                      % (name, taken, address, plan))
            return written
        if len(plan) == 2:
            splits.add(plan[0][1] // 4)
        del bursts[:len(plan)]
        total = sum(c for _, c in plan)
        if total > len(beats):
            chk.error("%s: record at line %d lacks data beats" % (name, offset))
            return written
        data = b"".join(beats[:total])
        del beats[:total]
        if offset == 0 and written:
            wraps += 1
        ring.position = (offset + lines) % exp["size"]

        # Compare every byte with the model record
        seq = int.from_bytes(data[0:4], "little")
        if seq <= last_seq:
            chk.error("%s: record %d written after record %d" % (name, seq, last_seq))
        last_seq = seq
        if seq in exp["voids"]:
            chk.error("%s: void window %d was written" % (name, seq))
        elif str(seq) not in exp["records"]:
            chk.error("%s: record %d of no window" % (name, seq))
        elif data.hex() != exp["records"][str(seq)]:
            chk.error("%s: record %d bytes differ from the model" % (name, seq))
        written.append((offset, data))
    if beats:
        chk.error("%s: %d data beats beyond the last record" % (name, len(beats)))

    # The reader gets the written records in order
    if got["reads"] != written:
        chk.error("%s: %d records read, %d written, or their order or bytes differ"
                  % (name, len(got["reads"]), len(written)))

    # Check the counts
    if got["end"] is None:
        chk.error("%s: no end counts in the trace" % name)
        return written
    offered, written_events, drops, errors, cap_seq, cap_ptr = got["end"]
    if offered != exp["count"] or cap_seq != offered:
        chk.error("%s: %d windows offered and CAP_SEQ %d, %d expected" % (name, offered, cap_seq,
                                                                          exp["count"]))
    if written_events != len(written) or drops != offered - len(written) or errors:
        chk.error("%s: %d written, %d dropped, %d failed counted for %d records written"
                  % (name, written_events, drops, errors, len(written)))
    if exp["clean"] and drops != len(exp["voids"]):
        chk.error("%s: %d dropped with paced input, %d windows void" % (name, drops,
                                                                      len(exp["voids"])))
    want_ptr = (written[-1][0] + lines) % exp["size"] if written else 0
    if cap_ptr != want_ptr:
        chk.error("%s: CAP_PTR at line %d, %d expected" % (name, cap_ptr, want_ptr))

    # Every split of the record length must appear in the paced pass
    want_splits = set(range(1, lines))
    if exp["clean"] and splits != want_splits:
        chk.error("%s: split after lines %s, %s needed" % (name, sorted(splits),
                                                            sorted(want_splits)))
    if exp["clean"] and wraps < 2:
        chk.error("%s: the ring wrapped %d times, twice needed" % (name, wraps))
    print("check: %s, %d records, %d dropped, %d wraps, splits after lines %s"
          % (name, len(written), drops, wraps, sorted(splits)))
    return written


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    with open(os.path.join(args.out, "expect.json")) as handle:
        expect = json.load(handle)
    got = read_trace(os.path.join(args.out, "trace.txt"))
    chk = Checker()
    if len(got) != len(expect):
        chk.error("%d phases in the trace, %d expected" % (len(got), len(expect)))
    for exp, phase in zip(expect, got):
        check_phase(chk, exp, phase)
    if chk.errors:
        print("TEST FAILED: %d errors" % chk.errors)
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
