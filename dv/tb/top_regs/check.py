#!/usr/bin/env python3
"""Check the register test's responses against the tables and rules of the interface specification."""

import json
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402

OKAY, SLVERR, DECERR = 0, 2, 3
A_DMAP_STATUS1 = 0x1184
# Bits whose reset value is not the value a later read gives: the sequencer IDLE reads 1 while the
# sequencer is idle, which it is after reset, and BUILD_BUSY reads 1 after reset and falls within
# 140 clocks of the release, so only the first read after reset sees it
SETTLED = {0x0D80: (0x1, 0x1), 0x1184: (0x4, 0x0)}
IRQ_CMT_ERR = 0
IRQ_LOAD_ERR = 7
IRQ_LOAD_REFUSED = 8


def main():
    args = toplib.parse_args(__doc__)
    with open(os.path.join(args.out, "setup.json")) as handle:
        setup = json.load(handle)
    trace = toplib.read_trace(os.path.join(args.out, "trace.txt"))
    accesses = trace["accesses"]
    words = {int(a, 16): tuple(v) for a, v in setup["words"].items()}
    failures = []

    def named(name, kind="r"):
        return [x for x in accesses if x["name"] == name and x["kind"] == kind]

    def one(name, kind="r"):
        found = named(name, kind)
        if len(found) != 1:
            failures.append("%d accesses named %s" % (len(found), name))
            return dict(data=0, resp=-1, irq=-1, addr=0)
        return found[0]

    # Check the reset value of every word the tables define
    print("reset values", flush=True)
    resets = named("reset")
    if len(resets) != len(words):
        failures.append("%d reset reads for %d words" % (len(resets), len(words)))
    busy = one("build_busy")["data"]
    if busy != words[A_DMAP_STATUS1][0]:
        failures.append("BUILD_BUSY word reads 0x%08x first after reset, the table gives 0x%08x" %
                        (busy, words[A_DMAP_STATUS1][0]))
    wrong = 0
    for access in resets:
        value, mask, names = words[access["addr"]]
        value = (value & ~SETTLED.get(access["addr"], (0, 0))[0]) | \
            SETTLED.get(access["addr"], (0, 0))[1]
        if access["resp"] != OKAY or access["data"] != value:
            wrong += 1
            failures.append("reset of 0x%04x (%s) reads 0x%08x response %d, the tables give "
                            "0x%08x (differs in 0x%08x)" % (
                                access["addr"], " ".join(names), access["data"], access["resp"],
                                value, access["data"] ^ value))
    print("  %d words read, %d differ from the tables" % (len(resets), wrong), flush=True)

    # Undefined words read 0 and ignore writes, unmapped blocks answer DECERR
    print("undefined words and unmapped blocks", flush=True)
    for name, kind in (("undefined", "r"), ("undefined", "w"), ("undefined_after", "r")):
        for access in named(name, kind):
            unmapped = access["addr"] in setup["unmapped"]
            want = DECERR if unmapped else OKAY
            if access["resp"] != want or (kind == "r" and access["data"] != 0):
                failures.append("%s %s of 0x%04x: data 0x%08x response %d, expected 0 and %d" % (
                    name, kind, access["addr"], access["data"], access["resp"], want))

    # Byte strobes, read-only words and control read-back
    print("byte strobes, read-only words, control words", flush=True)
    reset_1004 = words[0x1004][0]
    strobe = one("strobe")
    if strobe["data"] != (reset_1004 & ~0xFF00) | 0x3300:
        failures.append("write of 0x11223344 with strobes 0010 to 0x1004 reads 0x%08x" %
                        strobe["data"])
    if one("strobe_none")["data"] != strobe["data"]:
        failures.append("a write with no strobe changed 0x1004")
    for access in named("read_only"):
        if access["data"] != words[access["addr"]][0]:
            failures.append("read-only 0x%04x reads 0x%08x after a write" % (access["addr"],
                                                                             access["data"]))
    for access in named("read_only", "w"):
        if access["resp"] != OKAY:
            failures.append("write to read-only 0x%04x answered %d" % (access["addr"],
                                                                       access["resp"]))
    if one("control")["data"] != 0x12345678:
        failures.append("control word 0x0304 reads 0x%08x after a write of 0x12345678" %
                        one("control")["data"])

    # Refused commits
    print("refused commits", flush=True)
    for case in setup["refusals"]:
        name = case["name"]
        lsb = setup["err_lsb"][case["group"]]
        bit = {"FRONT": 0, "FRAME": 1, "SEQ": 2}[case["group"]]
        status = one(name + "_status")["data"]
        code = (status >> lsb) & 0xF
        irq = one(name + "_irq")["data"]
        cleared = (one(name + "_cleared")["data"] >> lsb) & 0xF
        pending = (one(name + "_bit")["data"] >> bit) & 1
        shadow = [x for x in named(name + "_shadow", "w") if x["resp"] != OKAY]
        print("  %s %s: code %d (expected %d), CMT_ERR %d, COMMIT bit %d, cleared to %d" % (
            case["group"], case["values"], code, case["code"], (irq >> IRQ_CMT_ERR) & 1,
            pending, cleared), flush=True)
        if code != case["code"]:
            failures.append("%s commit with %s: ERR_%s %d, expected %d" % (
                case["group"], case["values"], case["group"], code, case["code"]))
        if not (irq >> IRQ_CMT_ERR) & 1:
            failures.append("%s commit with %s: no CMT_ERR interrupt" % (case["group"],
                                                                         case["values"]))
        if pending or cleared or shadow:
            failures.append("%s commit with %s: COMMIT bit %d, error after clear %d, %d shadow "
                            "writes refused" % (case["group"], case["values"], pending, cleared,
                                                len(shadow)))

    # A configuration write while the commit is checked is refused and changes nothing
    busy = one("busy_write", "w")
    after = one("busy_write")
    print("write after COMMIT: response %d, word reads 0x%08x" % (busy["resp"], after["data"]),
          flush=True)
    if busy["resp"] != SLVERR or after["data"] != words[0x0204][0]:
        failures.append("configuration write after a FRONT COMMIT write: response %d, word 0x%08x"
                        % (busy["resp"], after["data"]))

    # Frame length and step in one request
    for label, want in (("pair_bad", 0x00005000), ("pair_good", 0)):
        status = one(label + "_status")["data"]
        back = one(label + "_back_status")["data"]
        print("%s: COMMIT_STATUS 0x%08x (expected 0x%08x), after the restore 0x%08x" % (
            label, status, want, back), flush=True)
        if status & 0x000FFF0F != want or back & 0x000FFF0F or one(label + "_bit")["data"] & 6:
            failures.append("%s: COMMIT_STATUS 0x%08x then 0x%08x, expected 0x%08x then 0" % (
                label, status, back, want))

    # Loads, counters and interrupts
    print("loads, counters and interrupts", flush=True)
    status = one("load_again")["data"]
    irq = one("load_again_irq")
    print("  request while a load runs: LOAD_RESULT %d, LOAD_REFUSED %d, IRQ_STATUS 0x%08x, "
          "irq %d" % ((status >> 8) & 0xF, one("load_again_count")["data"], irq["data"],
                      irq["irq"]), flush=True)
    if (status >> 8) & 0xF != 6 or one("load_again_count")["data"] != 1:
        failures.append("request while a load runs: LOAD_RESULT %d, LOAD_REFUSED %d" % (
            (status >> 8) & 0xF, one("load_again_count")["data"]))
    if not (irq["data"] >> IRQ_LOAD_REFUSED) & 1 or irq["irq"] != 1:
        failures.append("request while a load runs: IRQ_STATUS 0x%08x, irq %d" % (irq["data"],
                                                                                  irq["irq"]))
    status = one("load_empty")["data"]
    print("  empty image: spad status 0x%08x, LOAD_ERR %d" % (
        status, one("load_empty_count")["data"]), flush=True)
    if status & 0x3 or status & 0x10 or one("load_empty_count")["data"] != 1:
        failures.append("load of an empty image: spad status 0x%08x, LOAD_ERR %d" % (
            status, one("load_empty_count")["data"]))
    if not (one("load_empty_irq")["data"] >> IRQ_LOAD_ERR) & 1:
        failures.append("load of an empty image: no LOAD_ERR interrupt")
    # Check the load of the invalid primary bank, accepted and then ended on the bad magic number
    status = one("load_primary")["data"]
    done = one("load_primary_done")["data"]
    print("  load of the primary bank 0 while invalid: LOAD_RESULT %d then %d, LOAD_REFUSED %d "
          "then %d, LOAD_ERR %d" % ((status >> 8) & 0xF, (done >> 8) & 0xF,
                                    one("load_primary_count")["data"],
                                    one("load_primary_done_count")["data"],
                                    one("load_primary_err")["data"]), flush=True)
    if (status >> 8) & 0xF != 0 or one("load_primary_count")["data"] != 1:
        failures.append("load of the invalid primary bank: LOAD_RESULT %d, LOAD_REFUSED %d, "
                        "expected 0 and 1" % ((status >> 8) & 0xF,
                                              one("load_primary_count")["data"]))
    if (done >> 8) & 0xF != 3 or done & 0x13 or one("load_primary_err")["data"] != 2 or \
            one("load_primary_done_count")["data"] != 1:
        failures.append("load of the invalid primary bank after its end: spad status 0x%08x, "
                        "LOAD_ERR %d, LOAD_REFUSED %d, expected LOAD_RESULT 3, 2 and 1" % (
                            done, one("load_primary_err")["data"],
                            one("load_primary_done_count")["data"]))
    if one("count_no_strobe")["data"] == 0 or one("count_clear")["data"] != 0:
        failures.append("LOAD_REFUSED reads %d after a write without strobes and %d after a clear"
                        % (one("count_no_strobe")["data"], one("count_clear")["data"]))
    cleared = one("irq_cleared")
    if (cleared["data"] >> IRQ_LOAD_REFUSED) & 1 or cleared["irq"] != 0:
        failures.append("after the clear IRQ_STATUS 0x%08x, irq %d" % (cleared["data"],
                                                                      cleared["irq"]))

    for failure in failures:
        print("  %s" % failure)
    if failures:
        return toplib.fail("%d checks failed" % len(failures))
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
