#!/usr/bin/env python3
"""Script and vectors of the register test taken from the user documentation."""

import json
import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_common"))
sys.path.insert(0, HERE)

import regmap as rm  # noqa: E402
import toplib  # noqa: E402
from toplib import caplib, network, waveform  # noqa: E402

SPS = 4.0
BETA = 0.25
# QPSK frames of 386 data symbols, so the last beat of a frame is half full in the large build
FORMAT = dict(frame_len=512, uw_len=66, hdr_rep=3, pilot_len=16, pilot_spacing=128)
MODE = 4
FRAMES = 36
IMAGE = 0x0001_0000
EMPTY = 0x0040_0000
RING = (0x0008_0000, 64 * 64)
RECORD = 64
HOLD = 480
SEQ_CTL = rm.SEQ + rm.CTL
SEQ_STAT = rm.SEQ + rm.STAT
SPAD_STAT = rm.SPAD + rm.STAT
CST = rm.COMMIT_STATUS
ERR_SHIFT = {rm.FRONT: 8, rm.FRAME: 12, rm.SEQ_GROUP: 16}
ERR_MASK = 0x000FFF00
# Clocks from the release of rst_n by which BUILD_BUSY has fallen
BUILD_CLOCKS = 140


class Script:
    """Lines of the register player's command file."""

    def __init__(self):
        self.lines = []

    def add(self, *words):
        self.lines.append(" ".join(str(word) for word in words))

    def say(self, text):
        self.add("say", text)

    def wr(self, addr, data, what, strb=0xF, resp=rm.OKAY):
        self.add("wr", "%04x" % addr, "%08x" % (data & 0xFFFFFFFF), "%x" % strb, resp, what)

    def rd(self, addr, value, what, mask=0xFFFFFFFF, resp=rm.OKAY):
        self.add("rd", "%04x" % addr, "%08x" % (value & 0xFFFFFFFF), "%08x" % mask, resp, what)

    def write(self, addr, data):
        self.add("write", "%04x" % addr, "%08x" % (data & 0xFFFFFFFF))

    def modify(self, addr, mask, value):
        self.add("modify", "%04x" % addr, "%08x" % mask, "%08x" % (value & mask))

    def field(self, addr, lsb, width, value):
        mask = ((1 << width) - 1) << lsb
        self.modify(addr, mask, int(value) << lsb)

    def set(self, block, name, value):
        addr, mask, lsb = rm.field(block, name)
        self.modify(addr, mask, value << lsb)

    def expect_field(self, block, name, value, what):
        addr, mask, lsb = rm.field(block, name)
        self.rd(addr, value << lsb, what, mask)

    def expect(self, addr, value, mask, what):
        self.add("expect", "%04x" % addr, "%08x" % (value & 0xFFFFFFFF), "%08x" % mask, what)

    def commit(self, groups, budget=20000):
        self.add("commit", "%x" % groups, budget)

    def log(self, addr, name):
        self.add("log", "%04x" % addr, name)

    def counter(self, name, value, what):
        self.rd(rm.counter(name), value, what)

    def irq_bit(self, name, level, what):
        self.rd(rm.IRQ_STATUS, level << rm.IRQ[name], what, 1 << rm.IRQ[name])

    def probe(self, waddr, wdata, raddr, delay, value, mask, what):
        self.add("probe", "%04x" % waddr, "%08x" % wdata, "%04x" % raddr, delay,
                 "%08x" % value, "%08x" % mask, what)
        self.add("wait", 24)

    def save(self, path):
        with open(path, "w") as handle:
            handle.write("\n".join(self.lines + ["done"]) + "\n")


def reset_values(s, lanes):
    """Every word of every block after reset, undefined words and unmapped blocks."""
    s.say("reset values")
    # Read the build flag first, because a build may end soon after reset
    s.rd(rm.DMAP + 0x184, 1 << 2, "dmap_build_busy_at_reset", 1 << 2)
    s.add("fallby", "%04x" % (rm.DMAP + 0x184), 2, BUILD_CLOCKS, "dmap_build_done")
    s.rd(rm.BUILD, rm.build_word(lanes), "global_BUILD")
    for block in rm.FIELDS:
        for offset, (value, _) in sorted(rm.words(block).items()):
            # Expect BUILD_BUSY clear, because the build after reset has ended by now
            if block + offset == rm.DMAP + 0x184:
                value &= ~(1 << 2)
            s.rd(block + offset, value, "reset_%04x" % (block + offset))
    for index, name in enumerate(rm.COUNTERS):
        s.rd(rm.CNT + 4 * index, 0, "reset_%s" % name)

    s.say("undefined words and unmapped blocks")
    for addr in (0x0020, 0x01FC, rm.FE + 0x014, rm.FE + 0x0FC, rm.FE + 0x11C, rm.FE + 0x1A0,
                 rm.DEC + 0x004, rm.SEQ + 0x018, rm.DMAP + 0x03C, rm.CNT + 0x074, rm.CNT + 0x1FC):
        s.wr(addr, 0xFFFFFFFF, "undefined_write_%04x" % addr)
        s.rd(addr, 0, "undefined_read_%04x" % addr)
    for addr in (0x1400, 0x2000, 0xFFFC):
        s.rd(addr, 0, "unmapped_read_%04x" % addr, resp=rm.DECERR)
        s.wr(addr, 0x12345678, "unmapped_write_%04x" % addr, resp=rm.DECERR)

    s.say("read-only words ignore writes")
    s.wr(rm.ID, 0, "write_ID")
    s.rd(rm.ID, 0x504B4430, "ID_kept")
    s.wr(rm.BUILD, 0, "write_BUILD")
    s.rd(rm.BUILD, rm.build_word(lanes), "BUILD_kept")
    s.wr(rm.FE + 0x188, 0, "write_IQ_GAIN")
    s.rd(rm.FE + 0x188, 0x40000000, "IQ_GAIN_kept")

    s.say("undefined bits read zero")
    for block, offset in ((rm.FE, 0x000), (rm.SEQ, 0x004), (rm.DEC, 0x000), (rm.SPAD, 0x000),
                          (rm.FSC, 0x010), (rm.DMAP, 0x038), (rm.GLOBAL, rm.IRQ_ENABLE)):
        value, mask = rm.words(block)[offset]
        s.wr(block + offset, 0xFFFFFFFF, "all_ones_%04x" % (block + offset))
        s.rd(block + offset, mask, "defined_bits_%04x" % (block + offset))
        s.wr(block + offset, value, "restore_%04x" % (block + offset))

    s.say("byte strobes and two writes in consecutive clocks")
    addr = rm.SEQ + 0x014
    s.wr(addr, 0x12345678, "zero_strobes", strb=0)
    s.rd(addr, 0xFFFF0000, "zero_strobes_change_nothing")
    s.add("pair", "%04x" % addr, "aaaaaaaa", "1", "%04x" % addr, "bbbbbbbb", "4", 0, 0,
          "strobes_merge")
    s.rd(addr, 0xFFBB00AA, "strobes_merged")
    s.add("pair", "%04x" % addr, "11111111", "f", "%04x" % addr, "ffff0000", "f", 0, 0,
          "later_value_stays")
    s.rd(addr, 0xFFFF0000, "later_value_kept")


def refuse(s, group, code, changes, restore, what):
    """Break one rule, commit, and check the code, the status bits and the interrupt."""
    s.say("refusal %s" % what)
    for block, name, value in changes:
        s.set(block, name, value)
    s.commit(group)
    s.rd(CST, code << ERR_SHIFT[group], "%s_code" % what, ERR_MASK | 0x7)
    s.rd(rm.COMMIT, 0, "%s_commit_clear" % what)
    s.irq_bit("CMT_ERR", 1, "%s_irq_status" % what)
    for block, name, value in restore:
        s.set(block, name, value)
    s.wr(CST, 0xF << ERR_SHIFT[group], "%s_clear" % what)
    s.wr(rm.IRQ_STATUS, 1, "%s_irq_clear" % what)
    s.rd(CST, 0, "%s_cleared" % what, ERR_MASK)
    s.irq_bit("CMT_ERR", 0, "%s_irq_cleared" % what)


def commit_rules(s, lanes):
    """Each refusal rule once, accepted commits, the clear rules and the commit pairs."""
    cols = 4 * lanes
    F, Q = rm.FSC, rm.SEQ
    refuse(s, rm.FRONT, 1, [(rm.DEC, "DEC_STAGES", 5)], [(rm.DEC, "DEC_STAGES", 0)], "FRONT_1")
    frame_rules = [
        (1, [(F, "UW_LEN", 31)], [(F, "UW_LEN", 64)]),
        (2, [(F, "HDR_REP", 4)], [(F, "HDR_REP", 3)]),
        (3, [(F, "FRAME_LEN", 240)], [(F, "FRAME_LEN", 2048)]),
        (5, [(F, "FRAME_LEN", 2056)], [(F, "FRAME_LEN", 2048)]),
        (6, [(F, "PILOT_SPACING", 4)], [(F, "PILOT_SPACING", 512)]),
        (7, [(F, "MISS_N", 0)], [(F, "MISS_N", 3)]),
    ]
    for code, bad, good in frame_rules:
        refuse(s, rm.FRAME, code, bad, good, "FRAME_%d" % code)
    seq_rules = [
        (1, [(Q, "LEAD", 6)], [(Q, "LEAD", 8)]),
        (2, [(Q, "K1", 50)], [(Q, "K1", 48)]),
        (3, [(Q, "STEP", 17)], [(Q, "STEP", 16)]),
        (4, [(Q, "BATCH", cols + 1)], [(Q, "BATCH", 0)]),
        (5, [(Q, "STEP", 6)], [(Q, "STEP", 16)]),
        (6, [(rm.SPAD, "CAP_MODE", 3)], [(rm.SPAD, "CAP_MODE", 0)]),
        (7, [(Q, "HYST_ENTER", 0)], [(Q, "HYST_ENTER", 4)]),
        (8, [(Q, "DIST_LAG", cols)], [(Q, "DIST_LAG", 48)]),
    ]
    for code, bad, good in seq_rules:
        refuse(s, rm.SEQ_GROUP, code, bad, good, "SEQ_%d" % code)

    s.say("good commits are accepted and leave the error fields alone")
    s.commit(rm.FRONT | rm.FRAME | rm.SEQ_GROUP)
    s.rd(CST, 0, "good_commit_no_code", ERR_MASK | 0x7)
    s.irq_bit("CMT_ERR", 0, "good_commit_no_irq")

    s.say("one request of both groups checks the frame length against both step values")
    s.set(F, "FRAME_LEN", 2064)
    s.set(Q, "STEP", 24)
    s.commit(rm.FRAME | rm.SEQ_GROUP)
    s.rd(CST, 5 << ERR_SHIFT[rm.SEQ_GROUP], "cross_group_seq_refused", ERR_MASK)
    s.set(F, "FRAME_LEN", 2048)
    s.set(Q, "STEP", 16)
    s.commit(rm.FRAME | rm.SEQ_GROUP)
    s.rd(CST, 5 << ERR_SHIFT[rm.SEQ_GROUP], "cross_group_restored", ERR_MASK)
    s.wr(CST, 0xFFFFFFFF, "clear_all_codes")
    s.rd(CST, 0, "all_codes_cleared", ERR_MASK)
    s.wr(rm.IRQ_STATUS, 0xFFFFFFFF, "clear_all_irq")

    s.say("an error field clears only under a strobe that covers it")
    s.set(rm.DEC, "DEC_STAGES", 6)
    s.commit(rm.FRONT)
    s.set(rm.DEC, "DEC_STAGES", 0)
    s.wr(CST, 0x00000F00, "clear_wrong_byte", strb=0x1)
    s.rd(CST, 1 << 8, "code_kept_under_other_strobe", ERR_MASK)
    s.wr(CST, 0x00000100, "clear_right_byte", strb=0x2)
    s.rd(CST, 0, "code_cleared_by_one_bit", ERR_MASK)

    s.say("interrupt line, enable and clear timing")
    s.irq_bit("CMT_ERR", 1, "irq_status_before_enable")
    s.add("irq", 0, "irq_low_while_disabled")
    s.add("timed", "%04x" % rm.IRQ_ENABLE, "00000001", 1, 4, "irq_follows_enable")
    s.add("timed", "%04x" % rm.IRQ_ENABLE, "00000000", 0, 4, "irq_follows_disable")
    s.add("timed", "%04x" % rm.IRQ_ENABLE, "00000001", 1, 4, "irq_enabled_again")
    s.wr(rm.IRQ_STATUS, 0x00000002, "irq_other_bit_clear")
    s.add("irq", 1, "irq_kept_by_other_clear")
    s.add("timed", "%04x" % rm.IRQ_STATUS, "00000001", 0, 4, "irq_follows_clear")
    s.irq_bit("CMT_ERR", 0, "irq_status_cleared")
    s.set(rm.DEC, "DEC_STAGES", 7)
    s.add("timed", "%04x" % rm.COMMIT, "00000001", 1, 9, "irq_after_refusal")
    s.rd(CST, 1 << 8, "refusal_code", ERR_MASK)
    s.set(rm.DEC, "DEC_STAGES", 0)
    s.wr(CST, 0xFFFFFFFF, "clear_codes")
    s.wr(rm.IRQ_STATUS, 0xFFFFFFFF, "clear_irq")
    s.wr(rm.IRQ_ENABLE, 0, "disable_irq")
    s.add("irq", 0, "irq_low_after_clear")

    s.say("commit timing from the COMMIT write")
    for delay, value in ((0, 0), (1, 1), (6, 1), (7, 0)):
        s.probe(rm.COMMIT, rm.FRONT, rm.COMMIT, delay, value, rm.FRONT, "commit_bit_at_%d" % delay)
    s.set(rm.DEC, "DEC_STAGES", 5)
    for delay, code, pending, status in ((5, 0, 1, 0), (6, 1, 0, 1)):
        s.probe(rm.COMMIT, rm.FRONT, CST, delay, code << 8, ERR_MASK, "refusal_code_at_%d" % delay)
        s.wr(CST, 0xFFFFFFFF, "clear_code")
        s.wr(rm.IRQ_STATUS, 0xFFFFFFFF, "clear_irq")
        s.probe(rm.COMMIT, rm.FRONT, rm.COMMIT, delay, pending, rm.FRONT,
                "refused_bit_at_%d" % delay)
        s.wr(CST, 0xFFFFFFFF, "clear_code")
        s.wr(rm.IRQ_STATUS, 0xFFFFFFFF, "clear_irq")
        s.probe(rm.COMMIT, rm.FRONT, rm.IRQ_STATUS, delay, status, 1, "refusal_irq_at_%d" % delay)
        s.wr(CST, 0xFFFFFFFF, "clear_code")
        s.wr(rm.IRQ_STATUS, 0xFFFFFFFF, "clear_irq")
    s.set(rm.DEC, "DEC_STAGES", 0)

    s.say("read and write of one word in the same clock and in consecutive clocks")
    word = rm.SEQ + 0x010
    s.probe(word, 0x12345678, word, 0, 0xFFFF0000, 0xFFFFFFFF, "read_same_clock_old_value")
    s.probe(word, 0x0000AAAA, word, 1, 0x0000AAAA, 0xFFFFFFFF, "read_next_clock_new_value")
    s.wr(word, 0xFFFF0000, "restore_distance_range")

    s.say("shadow write and its commit in consecutive clocks")
    dec = rm.DEC + 0x000
    s.add("pair", "%04x" % dec, "00000005", "f", "%04x" % rm.COMMIT, "00000001", "f", 0, 0,
          "shadow_then_commit")
    s.add("wait", 40)
    s.rd(CST, 1 << 8, "commit_checked_the_new_shadow", ERR_MASK)
    s.rd(rm.COMMIT, 0, "commit_done_after_refusal")
    s.wr(dec, 0, "restore_stages")
    s.wr(CST, 0xFFFFFFFF, "clear_code_after_pair")
    s.wr(rm.IRQ_STATUS, 0xFFFFFFFF, "clear_irq_after_pair")
    s.add("pair", "%04x" % rm.COMMIT, "00000001", "f", "%04x" % dec, "00000005", "f", 0,
          rm.SLVERR, "commit_then_shadow")
    s.add("wait", 40)
    s.rd(dec, 0, "shadow_kept_after_refused_write")
    s.rd(CST, 0, "commit_then_shadow_accepted", ERR_MASK)
    s.rd(rm.COMMIT, 0, "commit_done_after_pair")


def loads_and_counters(s):
    """Swap and load refusals, load results, counters and their clear rules."""
    s.say("swap to an invalid bank is refused")
    s.wr(SEQ_CTL, 0x3, "swap_to_invalid_bank")
    s.rd(SEQ_CTL, 0x3, "control_reads_last_write")
    s.rd(SEQ_STAT, 0, "primary_now_kept", 1 << 4)
    s.counter("SWAP_REFUSED", 1, "swap_refused_counted")
    s.irq_bit("SWAP_REFUSED", 1, "swap_refused_irq")
    s.add("irq", 0, "irq_low_while_disabled")
    s.wr(SEQ_CTL, 0x2, "write_of_primary_now_is_no_swap")
    s.counter("SWAP_REFUSED", 1, "no_swap_not_counted")

    s.say("counter clear rules")
    s.wr(rm.counter("SWAP_REFUSED"), 0xFFFFFFFF, "counter_zero_strobes", strb=0)
    s.counter("SWAP_REFUSED", 1, "counter_kept_without_strobes")
    s.wr(rm.counter("SWAP_REFUSED"), 0x12345678, "counter_clear", strb=0x8)
    s.counter("SWAP_REFUSED", 0, "counter_cleared")

    s.say("bank loads and refusals")
    s.add("memory", "mem.hex")
    s.add("load", "%x" % EMPTY, 0, 3)
    s.counter("LOAD_ERR", 1, "bad_magic_counted")
    s.irq_bit("LOAD_ERR", 1, "bad_magic_irq")
    s.rd(rm.STATUS, 0, "bank_0_invalid_after_bad_magic", 0x18)
    s.add("load", "%x" % IMAGE, 0, 1)
    s.counter("LOAD_DONE", 1, "load_done_counted")
    s.irq_bit("LOAD_DONE", 1, "load_done_irq")
    s.rd(rm.STATUS, 0x08, "bank_0_valid", 0x18)
    s.rd(SPAD_STAT, 0x1, "spad_bank_valid", 0x3)
    s.add("loadreq", "%x" % IMAGE, 0)
    s.add("wait", 16)
    s.rd(SPAD_STAT, 5 << 8, "load_of_primary_refused", 0xF10)
    s.counter("LOAD_REFUSED", 1, "primary_load_counted")
    s.irq_bit("LOAD_REFUSED", 1, "primary_load_irq")
    s.rd(rm.STATUS, 0x08, "bank_0_still_valid", 0x18)
    s.add("loadreq", "%x" % IMAGE, 1)
    s.add("loadreq", "%x" % IMAGE, 1)
    s.add("wait", 8)
    s.rd(SPAD_STAT, (6 << 8) | (1 << 4), "load_while_running_refused", 0xF10)
    s.counter("LOAD_REFUSED", 2, "running_load_counted")
    s.add("waitbit", "%04x" % SPAD_STAT, 4, 0, 60000, "bank_1_load_end")
    s.rd(SPAD_STAT, (1 << 8) | 0x3 | (1 << 5), "bank_1_loaded", 0xF33)
    s.counter("LOAD_DONE", 2, "second_load_counted")
    s.rd(rm.STATUS, 0x18, "both_banks_valid", 0x38)

    s.say("memory-sourced start refused without output capture")
    s.wr(rm.SPAD + 0x10C, 1, "src_start_refused")
    s.add("wait", 8)
    s.rd(SPAD_STAT, 3 << 16, "src_result_refused", 0x3 << 16)
    s.irq_bit("SRC_ERR", 1, "src_refused_irq")
    s.counter("SRC_ERR", 0, "src_refusal_not_counted")
    s.wr(rm.IRQ_STATUS, 0xFFFFFFFF, "clear_irq")
    s.rd(rm.IRQ_STATUS, 0, "irq_status_clear")


def configure_run(s, setup, lanes):
    """Commit the chain settings with output capture, then an empty memory-sourced run."""
    caplib.commit_front(s, setup)
    s.rd(rm.MF + 0x180, 0x1, "filter_page_swapped", 0xFF0F)
    s.rd(rm.MF + 0x100, 0, "coef_addr_reads_last_write", 0xFF)
    caplib.write_frame_layout(s, setup)
    s.set(rm.DMAP, "MODE_MOD", toplib.mode_word(setup.fmt))
    s.log(rm.STATUS, "status_before_setup_page")
    s.commit(rm.FRAME)
    s.log(rm.STATUS, "status_after_setup_page")
    s.say("SEQ group: quantization, capture of output symbols")
    s.set(rm.SEQ, "QSHIFT", setup.qshift)
    s.wr(rm.SPAD + 0x000, RING[0], "cap_base")
    s.wr(rm.SPAD + 0x004, RING[1], "cap_size")
    s.wr(rm.SPAD + 0x008, 2, "cap_mode")
    s.wr(rm.SPAD + 0x010, 0, "src_count")
    s.commit(rm.SEQ_GROUP)
    s.rd(CST, 0, "run_configured", ERR_MASK)
    s.wr(rm.SPAD + 0x10C, 1, "src_start_empty")
    s.add("wait", 8)
    s.rd(SPAD_STAT, 1 << 16, "src_empty_done", (0x3 << 16) | (1 << 14))
    s.irq_bit("SRC_DONE", 1, "src_done_irq")
    s.wr(SEQ_CTL, 0x0, "primary_0_fallback_off")
    s.wr(rm.IRQ_STATUS, 0xFFFFFFFF, "clear_irq")
    s.wr(rm.IRQ_ENABLE, 1 << rm.IRQ["FRAME_LOCK"], "enable_frame_lock_irq")


def live_run(s, frame_clocks):
    s.say("locked run")
    s.add("capture", "%x" % RING[0], "%x" % RING[1], "%x" % RECORD)
    s.add("play", "adc.hex")
    s.log(rm.counter("INPUT_IDLE"), "input_idle_at_play")
    s.add("waitbit", "%04x" % rm.STATUS, 1, 1, int(20 * frame_clocks), "frame_lock")
    s.rd(rm.STATUS, 0x3, "timing_and_frame_lock", 0x3)
    s.counter("FRAME_LOCK", 1, "frame_lock_counted")
    s.irq_bit("FRAME_LOCK", 1, "frame_lock_irq_status")
    s.add("irq", 1, "irq_high_on_frame_lock")
    s.wr(rm.IRQ_ENABLE, 0, "disable_irq")
    s.wr(rm.IRQ_STATUS, 0xFFFFFFFF, "clear_irq")
    s.add("wait", int(2 * frame_clocks))
    s.rd(rm.STATUS, 0, "sequencer_busy_in_lock", 1 << 2)

    s.say("bank load during capture, and a swap to the bank under load")
    s.log(rm.counter("CAP_WRITTEN"), "cap_written_before_load")
    s.say("load_start")
    s.add("loadreq", "%x" % IMAGE, 1)
    s.add("waitbit", "%04x" % rm.STATUS, 5, 1, 64, "load_busy")
    s.rd(SEQ_STAT, 0x2 << 2, "load_hold_bank_1", 0x3 << 2)
    s.wr(SEQ_CTL, 0x1, "swap_during_load")
    s.rd(SEQ_STAT, 0, "swap_during_load_refused", 1 << 4)
    s.counter("SWAP_REFUSED", 1, "swap_during_load_counted")
    s.irq_bit("SWAP_REFUSED", 1, "swap_during_load_irq")
    s.add("waitbit", "%04x" % rm.STATUS, 5, 0, int(12 * frame_clocks), "load_end")
    s.rd(SPAD_STAT, (1 << 8) | 0x3 | (1 << 5), "load_during_run_done", 0xF33)
    s.counter("LOAD_DONE", 3, "load_during_run_counted")
    s.rd(SEQ_STAT, 0, "load_hold_cleared", 0x3 << 2)
    s.log(rm.counter("CAP_WRITTEN"), "cap_written_after_load")
    s.rd(rm.counter("CAP_DROP"), 0, "no_capture_dropped")
    s.wr(SEQ_CTL, 0x1, "swap_after_load")
    s.rd(SEQ_STAT, 1 << 4, "swap_after_load_accepted", 1 << 4)
    s.counter("SWAP_REFUSED", 1, "accepted_swap_not_counted")

    s.say("FRONT commit in lock")
    s.set(rm.FE, "GUARD_POST", 9)
    s.commit(rm.FRONT, 600)
    s.rd(CST, 0, "front_commit_in_lock", ERR_MASK)

    s.say("FRAME commit during a frame")
    s.log(rm.STATUS, "status_before_page")
    s.set(rm.DMAP, "LLR_SCALE", 0)
    s.add("midframe", 24)
    # Hold the port so that the frame in flight still holds the old page at the second commit
    s.add("hold", HOLD)
    s.say("page_commit")
    s.wr(rm.COMMIT, rm.FRAME, "page_commit")
    s.rd(rm.COMMIT, rm.FRAME, "page_commit_pending", rm.FRAME)
    s.wr(rm.FSC + 0x024, 0x08162000, "frame_write_while_pending", resp=rm.SLVERR)
    s.wr(rm.DMAP + 0x014, 0x0000B420, "page_write_while_pending", resp=rm.SLVERR)
    s.rd(rm.DMAP + 0x014, 0x0000B400, "page_shadow_kept")
    s.add("waitbit", "%04x" % rm.COMMIT, 1, 0, int(6 * frame_clocks), "page_applied")
    s.log(rm.STATUS, "status_after_page")

    s.say("FRAME commit while frames of the old page are in flight")
    s.set(rm.DMAP, "LLR_SCALE", 32)
    s.wr(rm.COMMIT, rm.FRAME, "second_page_commit")
    s.add("wait", 16)
    s.rd(CST, (1 << 3) | rm.FRAME, "busy_while_old_page_in_flight", 0xF)
    s.add("waitbit", "%04x" % rm.COMMIT, 1, 0, int(6 * frame_clocks), "scale_restored")
    s.rd(CST, 0, "busy_cleared", 0xF)
    s.irq_bit("BUSY_CLEAR", 1, "busy_clear_irq")
    s.log(rm.STATUS, "status_after_restore")
    s.add("wait", int(3 * frame_clocks))

    s.say("SEQ commit in lock waits for the sequencer")
    s.set(rm.SEQ, "SLIP_ERASE", 3)
    s.wr(rm.COMMIT, rm.SEQ_GROUP, "seq_commit_in_lock")
    s.add("wait", int(frame_clocks))
    s.rd(rm.COMMIT, rm.SEQ_GROUP, "seq_commit_pending", rm.SEQ_GROUP)
    s.rd(CST, rm.SEQ_GROUP, "seq_pend_bit", 0x7)
    s.rd(rm.STATUS, 0, "sequencer_not_idle", 1 << 2)
    s.wr(rm.SEQ + 0x000, 0x30FF0048, "seq_write_while_pending", resp=rm.SLVERR)
    s.rd(rm.SEQ + 0x000, 3 << 4, "seq_shadow_kept", 0xF0)
    s.log(rm.SPAD + rm.STAT + 0x8, "cap_seq_before_commit")
    s.add("capture", 0, 0, 0)
    s.log(rm.counter("CAP_DROP"), "cap_drop_before_commit")
    s.wr(rm.SPAD + 0x108, 0, "cap_rd_zero")
    s.log(rm.STATUS, "status_before_relock")
    s.wr(rm.FSC + 0x100, 1, "relock")
    s.add("waitbit", "%04x" % rm.COMMIT, 2, 0, int(8 * frame_clocks), "seq_applied")
    s.rd(CST, 0, "seq_commit_no_code", ERR_MASK | 0x4)
    s.rd(rm.SPAD + rm.STAT + 0x4, 0, "cap_ptr_zero_after_commit")
    s.rd(rm.SPAD + rm.STAT + 0x8, 0, "cap_seq_zero_after_commit")
    s.irq_bit("FRAME_LOST", 1, "relock_frame_lost_irq")
    s.log(rm.counter("FRAME_LOST"), "frame_lost_after_relock")

    s.add("drain", 6000)
    s.irq_bit("INPUT_IDLE", 1, "input_idle_irq_after_stop")
    for name in rm.COUNTERS:
        s.log(rm.counter(name), "final_" + name)


def main():
    args = toplib.parse_args(__doc__)
    started = time.time()
    lanes = args.lanes
    fmt = waveform.FrameFormat(**FORMAT)
    setup = toplib.Setup(lanes=lanes, sps=SPS, beta=BETA, fmt=fmt)
    frame_clocks = fmt.frame_len * SPS / lanes
    print("gen: %d QPSK frames of %d symbols (%d data), %.0f Mbaud" % (
        FRAMES, fmt.frame_len, fmt.data_count(), toplib.symbol_rate(SPS, lanes)), flush=True)

    # Scale the pass-through network on a clean probe
    probe = waveform.generate(fmt, [MODE] * 6, SPS, BETA, args.seed + 50,
                              channel=waveform.Channel(esn0_db=30.0), symbol_ppm=40.0,
                              timing_offset=0.3)
    probe["period"] = SPS / (1.0 + 40e-6)
    probe["timing_offset"] = 0.3
    amplitude = toplib.on_time_pilot_amplitude(probe, setup)
    toplib.write_image(args.out, network.reference_network(amplitude))
    print("gen: pilot amplitude %.1f INT8 steps" % amplitude, flush=True)

    # Locked QPSK run
    channel = waveform.Channel(esn0_db=25.0, freq=1.0e-4, phase=0.4)
    wave = waveform.generate(fmt, [MODE] * FRAMES, SPS, BETA, args.seed, channel=channel,
                             symbol_ppm=40.0, timing_offset=0.3)
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), wave["adc_i"], wave["adc_q"],
                                lanes)
    np.save(os.path.join(args.out, "sent.npy"), caplib.sent_labels(fmt, wave))

    s = Script()
    reset_values(s, lanes)
    commit_rules(s, lanes)
    loads_and_counters(s)
    configure_run(s, setup, lanes)
    live_run(s, frame_clocks)
    s.save(os.path.join(args.out, "script.txt"))
    with open(os.path.join(args.out, "setup.json"), "w") as handle:
        json.dump(dict(lanes=lanes, data=fmt.data_count(), mode=MODE, bits=2, frames=FRAMES,
                       clocks=clocks, record=RECORD), handle)
    print("gen: %d ADC clocks, script of %d lines, %.1f s" % (clocks, len(s.lines),
                                                             time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
