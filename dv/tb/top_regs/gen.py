#!/usr/bin/env python3
"""Script of the register test, built from the tables of the interface specification."""

import json
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import doctables  # noqa: E402
import toplib  # noqa: E402

A_COMMIT = 0x000C
A_CST = 0x0010
A_IRQ_STATUS = 0x0014
A_IRQ_ENABLE = 0x0018
A_SPAD_LOAD_ADDR = 0x0F00
A_SPAD_LOAD = 0x0F04
A_SPAD_STATUS = 0x0F80
GROUPS = {"FRONT": 0, "FRAME": 1, "SEQ": 2}
ERR_LSB = {"FRONT": 8, "FRAME": 12, "SEQ": 16}
UNMAPPED = (0x1400, 0x8000, 0xFFFC)
COMMIT_WAIT = 64

# Refusal cases: group, fields to set, the code the errors table gives
REFUSALS = [
    ("FRONT", {"DEC_STAGES": 5}, 1),
    ("FRAME", {"UW_LEN": 31}, 1),
    ("FRAME", {"UW_LEN": 129}, 1),
    ("FRAME", {"HDR_REP": 2}, 2),
    ("FRAME", {"HDR_REP": 0}, 2),
    ("FRAME", {"FRAME_LEN": 255}, 3),
    ("FRAME", {"FRAME_LEN": 2049}, 5),
    ("FRAME", {"PILOT_SPACING": 7}, 6),
    ("FRAME", {"CONFIRM_N": 0}, 7),
    ("FRAME", {"MISS_N": 0}, 7),
    ("FRAME", {"UW_LEN": 31, "CONFIRM_N": 0}, 1),
    ("SEQ", {"LEAD": 6}, 1),
    ("SEQ", {"K1": 6}, 2),
    ("SEQ", {"K1": 0}, 2),
    ("SEQ", {"K1": 68}, 2),
    ("SEQ", {"STEP": 3}, 3),
    ("SEQ", {"STEP": 0}, 3),
    ("SEQ", {"STEP": 34}, 3),
    ("SEQ", {"BATCH": "COLS+1"}, 4),
    ("SEQ", {"STEP": 6}, 5),
    ("SEQ", {"CAP_MODE": 1}, 6),
    ("SEQ", {"CAP_MODE": 3, "CAP_SIZE": 0x40}, 6),
    ("SEQ", {"HYST_ENTER": 0}, 7),
    ("SEQ", {"HYST_EXIT": 0}, 7),
    ("SEQ", {"BATCH": 4, "DIST_LAG": 4}, 8),
    ("SEQ", {"LEAD": 6, "STEP": 3}, 1),
]
BLOCK_GROUP = {"fe": "FRONT", "dec": "FRONT", "mf": "FRONT", "str": "FRONT", "fsc": "FRAME",
               "dmap": "FRAME", "seq": "SEQ", "spad": "SEQ"}


class Words:
    """Shadow values the script writes, starting from the reset values of the tables."""

    def __init__(self, fields):
        self.fields = {}
        for field in fields:
            if field.section == "config" and field.block in BLOCK_GROUP:
                self.fields[(BLOCK_GROUP[field.block], field.name)] = field
        self.reset = doctables.words(fields)

    def find(self, name, groups):
        found = [self.fields[(g, name)] for g in groups if (g, name) in self.fields]
        if len(found) != 1:
            raise ValueError("field %s is not one field of groups %s" % (name, groups))
        return found[0]

    def word(self, address, values, groups):
        value = self.reset[address][0]
        for name, setting in values.items():
            field = self.find(name, groups)
            if field.address == address:
                value = (value & ~field.mask) | ((setting << field.lsb) & field.mask)
        return value

    def addresses(self, values, groups):
        return sorted({self.find(name, groups).address for name in values})


def main():
    args = toplib.parse_args(__doc__)
    cols = 4 * args.lanes
    fields = doctables.all_fields(args.lanes)
    words = Words(fields)
    table = doctables.words(fields)
    print("%d fields in %d words from the interface tables" % (len(fields), len(table)),
          flush=True)
    script = toplib.Script()

    # Read the constellation build flag first, then every word
    script.say("reset values of %d words" % len(table))
    script.add("access_read", "1184", "build_busy")
    for address in sorted(table):
        script.add("access_read", "%04x" % address, "reset")

    # Read and write words that no table defines, and unmapped blocks
    undefined = [0x0020, 0x01FC]
    for block, base in doctables.BLOCK_BASES.items():
        if block in ("global", "cnt"):
            continue
        for section, start in doctables.SECTIONS.items():
            size = 0x100 if section == "config" else 0x80
            defined = [a for a in table if base + start <= a < base + start + size]
            if defined:
                undefined.append(max(defined) + 4)
            undefined.append(base + start + size - 4)
    undefined.append(doctables.BLOCK_BASES["cnt"] + 0x1FC)
    script.say("%d undefined words and %d unmapped addresses" % (len(undefined), len(UNMAPPED)))
    for address in undefined + list(UNMAPPED):
        script.add("access_read", "%04x" % address, "undefined")
        script.add("access_write", "%04x" % address, "ffffffff", "f", "undefined")
        script.add("access_read", "%04x" % address, "undefined_after")

    # Byte strobes on a configuration word, read-only words and a control word
    script.say("byte strobes, read-only words, control read-back")
    script.add("access_write", "1004", "11223344", "2", "strobe")
    script.add("access_read", "1004", "strobe")
    script.add("access_write", "1004", "00000000", "0", "strobe_none")
    script.add("access_read", "1004", "strobe_none")
    script.add("access_write", "1004", "%08x" % table[0x1004][0], "f", "restore")
    for address in (0x0000, 0x0B80, 0x0D84):
        script.add("access_write", "%04x" % address, "ffffffff", "f", "read_only")
        script.add("access_read", "%04x" % address, "read_only")
    script.add("access_write", "0304", "12345678", "f", "control")
    script.add("access_read", "0304", "control")
    script.add("access_write", "0304", "00000000", "f", "restore")

    # Refused commits, each with its code, the interrupt and the clear of the error field
    cases = []
    for group, values, code in REFUSALS:
        values = {name: (cols + 1 if setting == "COLS+1" else setting)
                  for name, setting in values.items()}
        name = "refuse_%d" % len(cases)
        cases.append(dict(group=group, values=values, code=code, name=name))
        script.say("%s commit with %s, code %d expected" % (group, values, code))
        for address in words.addresses(values, [group]):
            script.add("access_write", "%04x" % address,
                       "%08x" % words.word(address, values, [group]), "f", name + "_shadow")
        script.add("access_write", "%04x" % A_COMMIT, "%08x" % (1 << GROUPS[group]), "f",
                   name + "_commit")
        script.add("wait", COMMIT_WAIT)
        script.add("access_read", "%04x" % A_COMMIT, name + "_bit")
        script.add("access_read", "%04x" % A_CST, name + "_status")
        script.add("access_read", "%04x" % A_IRQ_STATUS, name + "_irq")
        script.add("access_write", "%04x" % A_CST, "%08x" % (0xF << ERR_LSB[group]), "f",
                   name + "_clear")
        script.add("access_write", "%04x" % A_IRQ_STATUS, "00000001", "f", name + "_irq_clear")
        script.add("access_read", "%04x" % A_CST, name + "_cleared")
        for address in words.addresses(values, [group]):
            script.add("access_write", "%04x" % address, "%08x" % table[address][0], "f",
                       name + "_restore")

    # A configuration write while the group's commit is checked is refused
    script.say("FRONT configuration write right after a COMMIT write")
    script.add("access_write", "%04x" % A_COMMIT, "00000001", "f", "busy_commit")
    script.add("access_write", "0204", "00000123", "f", "busy_write")
    script.add("wait", COMMIT_WAIT)
    script.add("access_read", "0204", "busy_write")
    script.add("access_read", "%04x" % A_COMMIT, "busy_done")

    # Frame length and step in one request of both groups: each is checked against the other's
    # active and shadow values, so 2056 with step 8 is refused for FRAME while 2064 is accepted
    pair = ["FRAME", "SEQ"]
    for label, both in (("pair_bad", {"FRAME_LEN": 2056, "STEP": 8}),
                        ("pair_good", {"FRAME_LEN": 2064, "STEP": 8})):
        script.say("FRAME and SEQ in one request, %s" % both)
        for address in words.addresses(both, pair):
            script.add("access_write", "%04x" % address,
                       "%08x" % words.word(address, both, pair), "f", label + "_shadow")
        script.add("access_write", "%04x" % A_COMMIT, "00000006", "f", label + "_commit")
        script.add("wait", COMMIT_WAIT)
        script.add("access_read", "%04x" % A_COMMIT, label + "_bit")
        script.add("access_read", "%04x" % A_CST, label + "_status")
        script.add("access_write", "%04x" % A_CST, "000fff00", "f", label + "_clear")
        for address in words.addresses(both, pair):
            script.add("access_write", "%04x" % address, "%08x" % table[address][0], "f",
                       label + "_restore")
        script.add("access_write", "%04x" % A_COMMIT, "00000006", "f", label + "_back")
        script.add("wait", COMMIT_WAIT)
        script.add("access_read", "%04x" % A_CST, label + "_back_status")

    # A load of an empty image, a request while it runs, and a load of the invalid primary bank
    script.say("load of an empty image, a second request while it runs, the primary bank")
    script.add("access_write", "%04x" % A_IRQ_ENABLE, "%08x" % (1 << 8), "f", "enable")
    script.add("access_write", "%04x" % A_SPAD_LOAD_ADDR, "00100000", "f", "load_addr")
    script.add("access_write", "%04x" % A_SPAD_LOAD, "00000101", "f", "load_empty")
    script.add("access_write", "%04x" % A_SPAD_LOAD, "00000101", "f", "load_again")
    script.add("wait", 8)
    script.add("access_read", "%04x" % A_SPAD_STATUS, "load_again")
    script.add("access_read", "%04x" % A_IRQ_STATUS, "load_again_irq")
    script.add("access_read", "124c", "load_again_count")
    script.add("wait", 4000)
    script.add("access_read", "%04x" % A_SPAD_STATUS, "load_empty")
    script.add("access_read", "%04x" % A_IRQ_STATUS, "load_empty_irq")
    script.add("access_read", "1248", "load_empty_count")
    script.add("access_write", "%04x" % A_SPAD_LOAD, "00000100", "f", "load_primary")
    script.add("wait", 16)
    script.add("access_read", "%04x" % A_SPAD_STATUS, "load_primary")
    script.add("access_read", "124c", "load_primary_count")
    script.add("wait", 4000)
    script.add("access_read", "%04x" % A_SPAD_STATUS, "load_primary_done")
    script.add("access_read", "1248", "load_primary_err")
    script.add("access_read", "124c", "load_primary_done_count")

    # Counters clear on a write with strobes, interrupts on a write of 1
    script.add("access_write", "124c", "00000000", "0", "count_no_strobe")
    script.add("access_read", "124c", "count_no_strobe")
    script.add("access_write", "124c", "00000000", "1", "count_clear")
    script.add("access_read", "124c", "count_clear")
    script.add("access_write", "%04x" % A_IRQ_STATUS, "%08x" % (1 << 8), "f", "irq_clear")
    script.add("wait", 4)
    script.add("access_read", "%04x" % A_IRQ_STATUS, "irq_cleared")
    script.save(os.path.join(args.out, "script.txt"))

    with open(os.path.join(args.out, "setup.json"), "w") as handle:
        json.dump(dict(lanes=args.lanes, words={"%04x" % a: [v, m, n] for a, (v, m, n) in
                                                 table.items()},
                       undefined=undefined, unmapped=list(UNMAPPED), refusals=cases,
                       err_lsb=ERR_LSB), handle)
    print("script of %d lines" % len(script.lines), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
