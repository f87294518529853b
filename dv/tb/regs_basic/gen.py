#!/usr/bin/env python3
"""Register block access script with expected values from the register model"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from pkd_model import regs  # noqa: E402

OP_LABEL, OP_WRITE, OP_READ, OP_WRITE_READ, OP_LEVEL, OP_PULSE, OP_IRQ = 0, 1, 2, 3, 4, 5, 6
OP_EVENTS, OP_WAIT, OP_ACTIVE, OP_CTL, OP_IRQ_LEVEL, OP_READY = 7, 8, 9, 10, 11, 12
OP_STAT, OP_PULSES, OP_RESET = 14, 15, 16
OP_PWRITE, OP_PREAD, OP_PIN, OP_PCHECK, OP_PRUN, OP_DEPTH = 20, 21, 22, 23, 24, 25
IN_SRC, IN_LOCK, IN_STAT, IN_SAFE, IN_START, IN_DONE, IN_UNTAKEN = 0, 1, 2, 3, 4, 5, 6
CHK_IRQ, CHK_CMT, CHK_PAGE, CHK_CTL_WR, CHK_FE_CTL, CHK_ACTIVE = 0, 1, 2, 3, 4, 5
ACTIVE_UNITS = {"fe": 0, "dec": 1, "seq": 2, "fsc": 3, "mf": 4, "str": 5, "spad": 6, "dmap_p0": 7,
                "dmap_p1": 8}
SAFE_BITS = {0: regs.SAFE_FRONT, 1: regs.SAFE_FRAME, 2: regs.SAFE_SEQ}
CHECK_CLOCKS = 12
PULSE_FRONT, PULSE_FRAME = 0, 1
LEVEL_SEQ_IDLE, LEVEL_STATUS = 2, 3
LOCK_FALL = len(regs.SOURCES)
TIMING_LOST = 3


def source_limit(name):
    """Most events a unit port reports in a clock, one per unit for the frame drops."""
    width = dict(regs.SOURCES)[name]
    return 1 if width == 1 or name == "fsc_evt_frame_drop" else (1 << width) - 1


def port_of(name):
    """Unit port of a source name of the routing tables."""
    return "fe_input_idle" if name == "input_idle" else name


class Script:
    def __init__(self, lanes, rng):
        self.lines = []
        self.model = regs.Registers(lanes)
        self.rng = rng
        self.steps = 0
        self.pulses = [0, 0, 0]
        self.ctl_pulses = [0] * 7
        self.safe_level = 0
        self.lock = 0

    def router(self):
        """Source routing from the held levels, every port at zero in the clock before."""
        sources = regs.Sources()
        sources.lock = self.lock
        return sources

    def apply(self, counts, mask):
        for index, count in counts.items():
            self.model.count(index, count)
        self.model.irq_event(mask)

    def fire(self, bit):
        """One-clock event of a source of an interrupt bit, then irq two clocks later."""
        router = self.router()
        if bit == TIMING_LOST:
            assert not self.lock, "a fall of str_lock needs the held level low"
            self.apply(*router.step({}, 1))
            self.apply(*router.step({}, 0))
            self.emit(OP_IRQ, LOCK_FALL, 0, self.model.irq_level())
            return
        names = regs.IRQ_SOURCES[bit]
        name = port_of(names[int(self.rng.integers(0, len(names)))])
        value = int(self.rng.integers(1, source_limit(name) + 1))
        self.apply(*router.step({name: value}, self.lock))
        self.emit(OP_IRQ, regs.SOURCE_INDEX[name], value, self.model.irq_level())

    def events(self, index, count, clocks):
        """Events of one counter's source for some clocks, within what the source reports."""
        names = regs.COUNTER_SOURCES[index]
        name = port_of(names[int(self.rng.integers(0, len(names)))])
        value = min(count, source_limit(name))
        router = self.router()
        for _ in range(clocks):
            self.apply(*router.step({name: value}, self.lock))
        self.apply(*router.step({}, self.lock))
        self.emit(OP_EVENTS, regs.SOURCE_INDEX[name], value, clocks)

    def status_level(self, value):
        """Timing and frame lock, bank valid and load busy levels of STATUS."""
        lock = value & 1
        self.apply(*self.router().step({}, lock))
        self.lock = lock
        self.emit(OP_LEVEL, LEVEL_STATUS, value)

    def emit(self, op, *fields):
        fields = list(fields) + [0] * (6 - len(fields))
        self.lines.append("%d %s" % (op, " ".join("%x" % (int(value) & 0xFFFFFFFF)
                                                   for value in fields)))

    def step(self, text):
        self.steps += 1
        print("step %d: %s" % (self.steps, text), flush=True)
        self.emit(OP_LABEL, self.steps)

    def write(self, addr, data, strb=0xF, order=0, gap=0):
        resp = self.model.write(addr, data, strb)
        block, section, word = self.model.decode(addr)
        if block == "fe" and section == 2 and resp == regs.RESP_OKAY and (word & 0x1F) < 7:
            self.ctl_pulses[word & 0x1F] += 1
        self.emit(OP_WRITE, addr, data, strb, resp, order, gap)
        return resp

    def read(self, addr, mask=0xFFFFFFFF):
        data, resp = self.model.read(addr)
        self.emit(OP_READ, addr, data, mask, resp)
        return data

    def active(self, unit):
        if unit == "dmap":
            for page in (0, 1):
                for word, value in enumerate(self.model.pages[page]):
                    self.emit(OP_ACTIVE, ACTIVE_UNITS["dmap_p%d" % page], word, value)
            return
        for word, value in enumerate(self.model.active[unit]):
            self.emit(OP_ACTIVE, ACTIVE_UNITS[unit], word, value)

    def level(self, select, value):
        """Held level of mf_blk, fsc_frame_safe or seq_idle."""
        if value:
            self.safe_level |= SAFE_BITS[select]
        else:
            self.safe_level &= ~SAFE_BITS[select]
        self.emit(OP_LEVEL, select, value)

    def commit(self, groups):
        """COMMIT write, then wait out the rule check."""
        self.write(regs.GLB_COMMIT, groups, 0x1)
        self.emit(OP_WAIT, CHECK_CLOCKS)

    def safe_point(self, group):
        if group == regs.GROUP_FRONT:
            self.emit(OP_PULSE, PULSE_FRONT)
        elif group == regs.GROUP_FRAME:
            self.emit(OP_PULSE, PULSE_FRAME)
        if self.model.safe_point(group):
            self.pulses[group] += 1
        self.emit(OP_WAIT, 4)

    def program(self, text):
        self.step(text)
        return Program(self)


class Program:
    """Clock-exact run of transfers and unit inputs, expected values from the timed model."""

    def __init__(self, script):
        self.script = script
        self.writes = {}
        self.splits = {}
        self.reads = {}
        self.inputs = {}

    def write(self, clock, addr, data, strb=0xF, offset=0, data_first=0):
        assert clock not in self.writes
        self.writes[clock] = (addr, int(data) & 0xFFFFFFFF, strb)
        self.splits[clock] = offset << 1 | data_first

    def read(self, clock, addr):
        assert clock not in self.reads
        self.reads[clock] = addr

    def source(self, clock, name, value):
        ports = self.inputs.setdefault(clock, {}).setdefault("src", {})
        ports[name] = min(source_limit(name), ports.get(name, 0) + value)

    def lock(self, clock):
        """str_lock high in one clock, a fall in the next while the held level is low."""
        assert not self.script.lock, "a fall of str_lock needs the held level low"
        self.inputs.setdefault(clock, {})["lock"] = 1

    def fire(self, clock, bit):
        """Event of one source of an interrupt bit in a clock."""
        if bit == TIMING_LOST:
            self.lock(clock - 1)
            return
        names = regs.IRQ_SOURCES[bit]
        name = port_of(names[int(self.script.rng.integers(0, len(names)))])
        self.source(clock, name, int(self.script.rng.integers(1, source_limit(name) + 1)))

    def events(self, clock, index, count):
        """Events of one counter's source in a clock, within what the source reports."""
        names = regs.COUNTER_SOURCES[index]
        self.source(clock, port_of(names[int(self.script.rng.integers(0, len(names)))]), count)

    def stat(self, clock, value):
        self.inputs.setdefault(clock, {})["stat"] = value

    def safe(self, clock, mask):
        slot = self.inputs.setdefault(clock, {})
        slot["safe"] = slot.get("safe", 0) | mask

    def start(self, clock, page):
        self.inputs.setdefault(clock, {})["start"] = page

    def done(self, clock, page):
        self.inputs.setdefault(clock, {})["done"] = page

    def untaken(self, clock, page):
        self.inputs.setdefault(clock, {})["untaken"] = page

    def run(self, extra=2):
        script = self.script
        last = max([clock + 4 for clock in self.writes] + [clock + 5 for clock in self.reads] +
                   [clock + 2 for clock in self.inputs] + [0])
        length = last + extra
        timed = regs.Timed(script.model)
        # A frame that the sequencer does not take is done for its page
        model_inputs = {}
        for clock, slot in self.inputs.items():
            model_inputs[clock] = dict(slot)
            if "untaken" in slot:
                assert "done" not in slot, "a finish and an untaken frame in one clock"
                model_inputs[clock]["done"] = slot["untaken"]

        # Route the unit ports of every clock to counter events and interrupt sources
        router = script.router()
        for clock in range(length):
            slot = self.inputs.get(clock, {})
            counts, mask = router.step(slot.get("src", {}), slot.get("lock", script.lock))
            if counts or mask:
                entry = model_inputs.setdefault(clock, {})
                entry["evt"] = counts
                entry["irq"] = mask
        responses, results, expect = timed.run(length, self.writes, self.reads, model_inputs,
                                               script.safe_level)
        for clock, (addr, data, strb) in sorted(self.writes.items()):
            script.emit(OP_PWRITE, clock, addr, data, strb, responses[clock], self.splits[clock])
        for clock, addr in sorted(self.reads.items()):
            data, mask, resp = results[clock]
            script.emit(OP_PREAD, clock, addr, data, mask, resp)
        for clock, slot in sorted(self.inputs.items()):
            for name, value in slot.get("src", {}).items():
                script.emit(OP_PIN, clock, IN_SRC, regs.SOURCE_INDEX[name], value)
            if "lock" in slot:
                script.emit(OP_PIN, clock, IN_LOCK)
            if "stat" in slot:
                script.emit(OP_PIN, clock, IN_STAT, slot["stat"])
            if "safe" in slot:
                script.emit(OP_PIN, clock, IN_SAFE, slot["safe"])
            if "start" in slot:
                script.emit(OP_PIN, clock, IN_START, slot["start"])
            if "done" in slot:
                script.emit(OP_PIN, clock, IN_DONE, slot["done"])
            if "untaken" in slot:
                script.emit(OP_PIN, clock, IN_UNTAKEN, slot["untaken"])
        for clock in range(length):
            slot = expect[clock]
            script.emit(OP_PCHECK, clock, CHK_IRQ, slot["irq"])
            script.emit(OP_PCHECK, clock, CHK_CMT, slot["cmt"])
            script.emit(OP_PCHECK, clock, CHK_PAGE, slot["page"])
            script.emit(OP_PCHECK, clock, CHK_CTL_WR, slot["ctl_wr"])
            for group in range(3):
                script.pulses[group] += slot["cmt"] >> group & 1
            for word in range(7):
                script.ctl_pulses[word] += slot["ctl_wr"] >> word & 1
            for word, value in enumerate(slot.get("fe_ctl", [])):
                script.emit(OP_PCHECK, clock, CHK_FE_CTL, word, value)
            for unit, words in slot.get("active", {}).items():
                for word, value in enumerate(words):
                    script.emit(OP_PCHECK, clock, CHK_ACTIVE, ACTIVE_UNITS[unit], word, value)
        script.emit(OP_PRUN, length)
        return responses, results

def unit_address(unit, section, word):
    return regs.block_base(unit) | section << 7 | word << 2


def cfg_address(unit, index):
    return regs.block_base(unit) | index << 2


def build_commit(script, reset_values):
    model = script.model
    rng = script.rng
    lanes = model.lanes

    script.step("FRONT commit at the block boundary")
    new_fe = [int(rng.integers(0, 1 << 32)) & mask for mask in model.units["fe"].cfg_mask]
    for index, value in enumerate(new_fe):
        script.write(cfg_address("fe", index), value)
    script.write(cfg_address("dec", 0), 3)
    script.emit(OP_WAIT, 20)
    script.active("fe")
    script.active("dec")
    script.commit(1 << regs.GROUP_FRONT)
    script.read(regs.GLB_COMMIT)
    script.read(regs.GLB_COMMIT_STATUS)
    script.write(cfg_address("fe", 0), 0)
    script.emit(OP_WAIT, 30)
    script.active("fe")
    script.active("dec")
    script.emit(OP_PULSES, *script.pulses)
    script.safe_point(regs.GROUP_FRONT)
    script.active("fe")
    script.active("dec")
    script.read(regs.GLB_COMMIT)
    script.emit(OP_PULSES, *script.pulses)

    script.step("refused FRONT commit")
    script.write(cfg_address("dec", 0), 5)
    script.commit(1 << regs.GROUP_FRONT)
    script.read(regs.GLB_COMMIT_STATUS)
    script.read(regs.GLB_IRQ_STATUS)
    script.safe_point(regs.GROUP_FRONT)
    script.active("dec")
    script.emit(OP_PULSES, *script.pulses)
    script.write(regs.GLB_COMMIT_STATUS, 0xFFFFFFFF, 0x1)
    script.read(regs.GLB_COMMIT_STATUS)
    script.write(regs.GLB_COMMIT_STATUS, 0x100, 0x2)
    script.read(regs.GLB_COMMIT_STATUS)
    script.write(cfg_address("dec", 0), 4)
    script.commit(1 << regs.GROUP_FRONT)
    script.read(regs.GLB_COMMIT_STATUS)
    script.safe_point(regs.GROUP_FRONT)
    script.active("dec")
    script.read(regs.GLB_COMMIT_STATUS)

    script.step("SEQ commit while the sequencer is busy, then idle")
    seq = model.units["seq"]
    words = list(model.shadow["seq"])
    seq.set_field(words, "BATCH", max(1, model.cols // 2))
    for index, value in enumerate(words):
        script.write(cfg_address("seq", index), value)
    script.commit(1 << regs.GROUP_SEQ)
    script.read(regs.GLB_COMMIT)
    script.write(cfg_address("seq", 0), 0)
    script.emit(OP_WAIT, 20)
    script.active("seq")
    script.level(LEVEL_SEQ_IDLE, 1)
    script.emit(OP_WAIT, 4)
    model.safe_point(regs.GROUP_SEQ)
    script.pulses[regs.GROUP_SEQ] += 1
    script.active("seq")
    script.read(regs.GLB_COMMIT)
    script.level(LEVEL_SEQ_IDLE, 0)
    script.emit(OP_PULSES, *script.pulses)

    script.step("refused SEQ commit, odd step")
    words = list(model.shadow["seq"])
    seq.set_field(words, "STEP", 15)
    script.write(cfg_address("seq", 1), words[1])
    script.commit(1 << regs.GROUP_SEQ)
    script.read(regs.GLB_COMMIT_STATUS)
    seq.set_field(words, "STEP", seq.field(model.active["seq"], "STEP"))
    script.write(cfg_address("seq", 1), words[1])
    script.write(regs.GLB_COMMIT_STATUS, 0x70000, 0x4)
    script.read(regs.GLB_COMMIT_STATUS)

    script.step("FRAME commit at a frame start and a refused one")
    fsc = model.units["fsc"]
    words = list(model.shadow["fsc"])
    step = seq.field(model.active["seq"], "STEP")
    fsc.set_field(words, "FRAME_LEN", step * ((2000 + step - 1) // step))
    for index, value in enumerate(words):
        script.write(cfg_address("fsc", index), value)
    script.commit(1 << regs.GROUP_FRAME)
    script.read(regs.GLB_COMMIT)
    script.active("fsc")
    script.safe_point(regs.GROUP_FRAME)
    script.active("fsc")
    script.read(regs.GLB_COMMIT_STATUS, 0xFFFFFFF7)
    fsc.set_field(words, "UW_LEN", 20)
    script.write(cfg_address("fsc", fsc.values["PKD_FSC_UW_LEN_LSB"] // 32),
                 words[fsc.values["PKD_FSC_UW_LEN_LSB"] // 32])
    script.commit(1 << regs.GROUP_FRAME)
    script.read(regs.GLB_COMMIT_STATUS, 0xFFFFFFF7)
    script.emit(OP_PULSES, *script.pulses)

    script.step("interrupts, enables and W1C")
    script.write(regs.GLB_IRQ_STATUS, 0x7FF)
    script.read(regs.GLB_IRQ_STATUS)
    script.emit(OP_IRQ_LEVEL, 0)
    script.write(regs.GLB_IRQ_ENABLE, 0xFFFFFFFF)
    script.read(regs.GLB_IRQ_ENABLE)
    script.write(regs.GLB_IRQ_ENABLE, 0x0)
    for bit in regs.IRQ_SOURCES:
        script.fire(bit)
    script.read(regs.GLB_IRQ_STATUS)
    script.emit(OP_IRQ_LEVEL, 0)
    script.write(regs.GLB_IRQ_ENABLE, 1 << 4)
    script.emit(OP_WAIT, 2)
    script.emit(OP_IRQ_LEVEL, model.irq_level())
    script.write(regs.GLB_IRQ_STATUS, 1 << 4)
    script.emit(OP_WAIT, 2)
    script.emit(OP_IRQ_LEVEL, model.irq_level())
    script.read(regs.GLB_IRQ_STATUS)
    script.write(regs.GLB_IRQ_STATUS, 0x7FF)
    script.write(regs.GLB_IRQ_ENABLE, 1 << 6)
    script.fire(6)
    script.write(regs.GLB_IRQ_ENABLE, 0)
    script.emit(OP_WAIT, 2)
    script.emit(OP_IRQ_LEVEL, 0)
    script.write(regs.GLB_IRQ_ENABLE, 1 << 6)
    script.emit(OP_WAIT, 2)
    script.emit(OP_IRQ_LEVEL, 1)
    script.write(regs.GLB_IRQ_STATUS, 1 << 6)
    script.emit(OP_WAIT, 2)
    script.emit(OP_IRQ_LEVEL, 0)
    script.read(regs.GLB_IRQ_STATUS)

    script.step("statistics counters")
    for index in range(regs.CNT_N):
        events = int(rng.integers(1, 8))
        clocks = int(rng.integers(1, 20))
        script.events(index, events, clocks)
    for index in range(regs.CNT_N):
        script.read(regs.block_base("cnt") + 4 * index)
    for index in (0, 7, 19):
        script.write(regs.block_base("cnt") + 4 * index, 0, 0x8)
        script.read(regs.block_base("cnt") + 4 * index)
    script.write(regs.block_base("cnt") + 4 * 3, 0xFFFFFFFF, 0x0)
    script.read(regs.block_base("cnt") + 4 * 3)

    timed_commits(script)

    script.step("reset in the middle of a write")
    script.emit(OP_RESET, cfg_address("fe", 0), 0x12345678, 1)
    script.model = regs.Registers(lanes)
    script.pulses = [0, 0, 0]
    reset_values()
    script.emit(OP_PULSES, 0, 0, 0)
    return script.lines


def undefined_bits(script):
    """All-ones writes to every defined word read back the defined bits only."""
    model = script.model
    script.step("undefined bits read zero in every block")
    for name, unit in model.units.items():
        for index in range(unit.cfg_words):
            saved = model.shadow[name][index]
            script.write(cfg_address(name, index), 0xFFFFFFFF)
            script.read(cfg_address(name, index))
            script.write(cfg_address(name, index), saved)
        for index in range(unit.ctl_words):
            saved = model.ctl[name][index]
            script.write(unit_address(name, 2, index), 0xFFFFFFFF)
            script.read(unit_address(name, 2, index))
            script.write(unit_address(name, 2, index), saved)
    script.write(regs.GLB_IRQ_ENABLE, 0xFFFFFFFF)
    script.read(regs.GLB_IRQ_ENABLE)
    script.write(regs.GLB_IRQ_ENABLE, 0)
    script.write(regs.GLB_COMMIT_STATUS, 0xFFFFFFFF)
    script.read(regs.GLB_COMMIT_STATUS)
    script.read(regs.GLB_IRQ_STATUS)
    script.read(regs.GLB_STATUS)
    script.active("fe")
    script.active("dec")


def timed_transfers(script):
    """Latency table, one transfer per clock, same-clock and split-half outcomes, buffering."""
    model = script.model
    rng = script.rng

    prog = script.program("latency table and one write and one read per clock")
    for clock in range(12):
        prog.write(clock, unit_address("fe", 2, 1 + clock % 6), rng.integers(0, 1 << 32))
        if clock % 2 == 0:
            prog.read(clock, unit_address("fe", 2, 1 + clock % 6))
        else:
            prog.read(clock, unit_address("fe", 2, 1 + (clock - 1) % 6))
    for clock in range(12, 16):
        prog.read(clock, cfg_address("fe", clock - 12))
    prog.run()
    for word in range(1, 7):
        script.emit(OP_CTL, word, script.ctl_pulses[word], model.ctl["fe"][word])

    prog = script.program("two writes to one control word in consecutive clocks")
    for clock in range(3):
        prog.write(clock, unit_address("fe", 2, 4), rng.integers(0, 1 << 32))
    prog.write(3, unit_address("fe", 2, 0), 0x707)
    prog.write(4, unit_address("fe", 2, 0), 0x000)
    prog.run()

    prog = script.program("consecutive partial writes merge in issue order")
    for clock in range(6):
        prog.write(clock, cfg_address("fe", 1), rng.integers(0, 1 << 32),
                   (0x1, 0x2, 0xC, 0x0, 0x8, 0x3)[clock])
        prog.read(clock + 1, cfg_address("fe", 1))
    prog.run()

    prog = script.program("address and data halves in different clocks")
    prog.write(4, cfg_address("fe", 3), rng.integers(0, 1 << 32), 0xF, 3, 0)
    for clock in range(1, 7):
        prog.read(clock, cfg_address("fe", 3))
    prog.write(12, unit_address("fe", 2, 2), rng.integers(0, 1 << 32), 0xF, 2, 1)
    for clock in range(9, 14):
        prog.read(clock, unit_address("fe", 2, 2))
    prog.run()

    prog = script.program("status words and STATUS sampled two clocks after the read")
    for clock in range(10):
        prog.stat(clock, rng.integers(0, 1 << 32))
    for clock in range(7):
        prog.read(clock, unit_address("fe", 3, 0))
    for clock in (9, 12, 13):
        prog.safe(clock, regs.SAFE_SEQ)
    for clock in range(7, 12):
        prog.read(clock, regs.GLB_STATUS)
    prog.run()

    script.step("four write and five read responses buffered")
    base = int(rng.integers(0, 1 << 28))
    script.emit(OP_DEPTH, unit_address("fe", 2, 5), base, cfg_address("fe", 0), model.shadow["fe"][0])
    model.ctl["fe"][5] = base + 5
    script.ctl_pulses[5] += 6
    script.emit(OP_CTL, 5, script.ctl_pulses[5], model.ctl["fe"][5])


def fitting_pair(model):
    """A frame length and a step that each fit the other group's active value but not each other."""
    fsc = model.units["fsc"]
    seq = model.units["seq"]
    length = fsc.field(model.active["fsc"], "FRAME_LEN")
    step = seq.field(model.active["seq"], "STEP")
    for new_step in range(32, 1, -2):
        if new_step == step or length % new_step:
            continue
        for new_length in range(length + step, length + 64 * step, step):
            if new_length % new_step and new_length < 65536:
                return new_length, new_step
    raise ValueError("no fitting pair for length %d step %d" % (length, step))


def timed_commits(script):
    """Commit, counter and interrupt outcomes at the clocks of the interface tables."""
    model = script.model
    rng = script.rng
    fsc = model.units["fsc"]
    seq = model.units["seq"]
    counter_base = regs.block_base("cnt")

    prog = script.program("counter clear in the clock of an increment")
    for offset, index in enumerate(range(5, 10)):
        prog.write(2 * offset, counter_base + 4 * index, 0, 0x1)
        prog.events(2 * offset + offset, index, 3)
    for clock in range(12):
        prog.events(clock, 10, 1)
        prog.read(clock, counter_base + 4 * 10)
    for clock, index in enumerate(range(5, 10)):
        prog.read(12 + clock, counter_base + 4 * index)
    prog.run()

    prog = script.program("counters under random events, clears and reads")
    for clock in range(24):
        for index in range(regs.CNT_N):
            if rng.random() < 0.4:
                prog.events(clock, index, int(rng.integers(1, 8)))
        prog.read(clock, counter_base + 4 * int(rng.integers(0, regs.CNT_N)))
        if clock % 3 == 1:
            prog.write(clock, counter_base + 4 * int(rng.integers(0, regs.CNT_N)), 0,
                       int(rng.integers(1, 16)))
    for clock, index in enumerate(range(regs.CNT_N)):
        prog.read(24 + clock, counter_base + 4 * index)
    prog.run()

    script.step("interrupt clear in the clock its source fires")
    script.write(regs.GLB_IRQ_STATUS, 0x7FF)
    script.write(regs.GLB_IRQ_ENABLE, 0x3FF)
    prog = script.program("interrupt clear meets its source")
    for offset, bit in enumerate(range(1, 6)):
        start = 8 * offset
        prog.fire(start, bit)
        prog.write(start + 2, regs.GLB_IRQ_STATUS, 1 << bit)
        prog.fire(start + 2 + offset, bit)
    for clock in range(44):
        prog.read(clock, regs.GLB_IRQ_STATUS)
    prog.write(44, regs.GLB_IRQ_STATUS, 0x3FF)
    prog.write(48, regs.GLB_IRQ_ENABLE, 1 << 7)
    prog.fire(50, 6)
    prog.fire(50, 7)
    prog.write(52, regs.GLB_IRQ_ENABLE, 1 << 6)
    prog.fire(54, 8)
    prog.fire(55, 8)
    prog.fire(55, 9)
    for clock in range(44, 60):
        prog.read(clock, regs.GLB_IRQ_STATUS)
    prog.run()
    script.write(regs.GLB_IRQ_STATUS, 0x7FF)
    script.write(regs.GLB_IRQ_ENABLE, 1 << regs.IRQ_CMT_ERR)

    prog = script.program("FRONT commit timing and refused writes while it is held")
    prog.write(0, cfg_address("fe", 0), model.shadow["fe"][0] ^ 0x1)
    prog.write(1, regs.GLB_COMMIT, 1 << regs.GROUP_FRONT, 0x1)
    for clock in range(2, 16):
        prog.write(clock, cfg_address("fe", 1), rng.integers(0, 1 << 32))
    for clock in range(3, 9):
        prog.safe(clock, regs.SAFE_FRONT)
    prog.safe(13, regs.SAFE_FRONT)
    for clock in range(0, 18):
        prog.read(clock, regs.GLB_COMMIT)
    prog.run()
    script.read(cfg_address("fe", 1))
    script.active("fe")

    prog = script.program("SEQ commit applies at once while the sequencer is idle")
    words = list(model.shadow["seq"])
    seq.set_field(words, "BATCH", 1 + int(rng.integers(0, model.cols)))
    prog.write(0, cfg_address("seq", 0), words[0])
    prog.write(1, regs.GLB_COMMIT, 1 << regs.GROUP_SEQ, 0x1)
    seq.set_field(words, "BATCH", 1)
    for clock in range(2, 13):
        prog.write(clock, cfg_address("seq", 0), words[0])
    for clock in range(0, 16):
        prog.safe(clock, regs.SAFE_SEQ)
        prog.read(clock, regs.GLB_COMMIT)
    prog.run()
    script.read(cfg_address("seq", 0))
    script.active("seq")

    script.write(regs.GLB_COMMIT_STATUS, 0xFFF00)
    prog = script.program("refused FRAME commit, writes refused until its bit clears")
    words = list(model.shadow["fsc"])
    index = fsc.values["PKD_FSC_UW_LEN_LSB"] // 32
    fsc.set_field(words, "UW_LEN", 64)
    good = words[index]
    fsc.set_field(words, "UW_LEN", 20)
    prog.write(0, cfg_address("fsc", index), words[index])
    prog.write(1, regs.GLB_COMMIT, 1 << regs.GROUP_FRAME, 0x1)
    for clock in range(2, 13):
        prog.write(clock, cfg_address("fsc", index), good)
    for clock in range(0, 14):
        prog.read(clock, regs.GLB_COMMIT_STATUS)
    prog.run()
    script.read(regs.GLB_IRQ_STATUS)

    prog = script.program("error clear lands in the clock of a refusal")
    words = list(model.shadow["fsc"])
    index = fsc.values["PKD_FSC_HDR_REP_LSB"] // 32
    fsc.set_field(words, "HDR_REP", 3)
    good = words[index]
    fsc.set_field(words, "HDR_REP", 4)
    prog.write(0, cfg_address("fsc", index), words[index])
    prog.write(1, regs.GLB_COMMIT, 1 << regs.GROUP_FRAME, 0x1)
    prog.write(6, regs.GLB_COMMIT_STATUS, 0xF000, 0x2)
    prog.write(12, regs.GLB_COMMIT, 1 << regs.GROUP_FRAME, 0x1)
    prog.write(16, regs.GLB_COMMIT_STATUS, 0xF000, 0x2)
    prog.write(21, cfg_address("fsc", index), good)
    for clock in range(0, 24):
        prog.read(clock, regs.GLB_COMMIT_STATUS)
    prog.run()

    prog = script.program("requests while the bit reads 1 are absorbed")
    prog.write(0, cfg_address("dec", 0), 5)
    prog.write(1, regs.GLB_COMMIT, 1 << regs.GROUP_FRONT, 0x1)
    prog.write(4, regs.GLB_COMMIT, 1 << regs.GROUP_FRONT, 0x1)
    prog.write(9, cfg_address("dec", 0), 2)
    prog.write(10, regs.GLB_COMMIT, 1 << regs.GROUP_FRONT, 0x1)
    prog.write(14, regs.GLB_COMMIT, 1 << regs.GROUP_FRONT, 0x1)
    prog.safe(24, regs.SAFE_FRONT)
    for clock in range(0, 26):
        prog.read(clock, regs.GLB_COMMIT_STATUS if clock % 2 else regs.GLB_COMMIT)
    prog.run()
    script.active("dec")
    script.write(regs.GLB_COMMIT_STATUS, 0xFFF00)

    prog = script.program("FRAME and SEQ requests in one write that fit only the active values")
    new_length, new_step = fitting_pair(model)
    frame_words = list(model.shadow["fsc"])
    fsc.set_field(frame_words, "FRAME_LEN", new_length)
    seq_words = list(model.shadow["seq"])
    seq.set_field(seq_words, "STEP", new_step)
    frame_index = fsc.values["PKD_FSC_FRAME_LEN_LSB"] // 32
    seq_index = seq.values["PKD_SEQ_STEP_LSB"] // 32
    prog.write(0, cfg_address("fsc", frame_index), frame_words[frame_index])
    prog.write(1, cfg_address("seq", seq_index), seq_words[seq_index])
    prog.write(2, regs.GLB_COMMIT, 1 << regs.GROUP_FRAME | 1 << regs.GROUP_SEQ, 0x1)
    for clock in range(0, 14):
        prog.read(clock, regs.GLB_COMMIT_STATUS)
    prog.write(14, regs.GLB_COMMIT_STATUS, 0xFFF00)
    prog.write(15, regs.GLB_COMMIT, 1 << regs.GROUP_FRAME, 0x1)
    prog.write(20, regs.GLB_COMMIT, 1 << regs.GROUP_SEQ, 0x1)
    prog.safe(30, regs.SAFE_FRAME)
    for clock in range(14, 32):
        prog.read(clock, regs.GLB_COMMIT_STATUS)
    prog.run()
    script.active("fsc")
    script.active("seq")
    script.write(regs.GLB_COMMIT_STATUS, 0xFFF00)
    seq_words = list(model.shadow["seq"])
    seq.set_field(seq_words, "STEP", seq.field(model.active["seq"], "STEP"))
    script.write(cfg_address("seq", seq_index), seq_words[seq_index])

    prog = script.program("FRAME and SEQ commits apply in one clock")
    step = seq.field(model.active["seq"], "STEP")
    length = fsc.field(model.active["fsc"], "FRAME_LEN")
    frame_words = list(model.shadow["fsc"])
    fsc.set_field(frame_words, "FRAME_LEN", length + step)
    seq_words = list(model.shadow["seq"])
    seq.set_field(seq_words, "BATCH", 2)
    prog.write(0, cfg_address("fsc", frame_index), frame_words[frame_index])
    prog.write(1, cfg_address("seq", 0), seq_words[0])
    prog.write(2, regs.GLB_COMMIT, 1 << regs.GROUP_FRAME | 1 << regs.GROUP_SEQ, 0x1)
    prog.safe(16, regs.SAFE_FRAME | regs.SAFE_SEQ)
    for clock in range(0, 18):
        prog.read(clock, regs.GLB_COMMIT)
    prog.run()
    script.emit(OP_PULSES, *script.pulses)
    assert model.errors == [0, 0, 0] and not any(model.pending), "FRAME and SEQ commits not applied"

    frame_pages(script)


def frame_pages(script):
    """Frames in flight per page hold a FRAME commit with BUSY set."""
    model = script.model
    dmap = model.units["dmap"]
    scale = dmap.values["PKD_DMAP_LLR_SCALE_LSB"] // 32

    prog = script.program("FRAME commit into the free page while frames use the other")
    page = model.page
    prog.start(0, page)
    prog.start(1, page)
    prog.write(3, cfg_address("dmap", scale), model.shadow["dmap"][scale] ^ 0x11)
    prog.write(4, regs.GLB_COMMIT, 1 << regs.GROUP_FRAME, 0x1)
    prog.safe(14, regs.SAFE_FRAME)
    for clock in range(0, 18):
        prog.read(clock, regs.GLB_COMMIT_STATUS if clock % 2 else regs.GLB_STATUS)
    prog.run()
    assert model.page != page, "first FRAME commit not applied"
    script.active("dmap")

    prog = script.program("FRAME commit held busy until the old page drains")
    page = model.page
    prog.start(0, page)
    prog.done(2, 1 - page)
    prog.write(3, cfg_address("dmap", scale), model.shadow["dmap"][scale] ^ 0x22)
    prog.write(4, regs.GLB_COMMIT, 1 << regs.GROUP_FRAME, 0x1)
    prog.safe(14, regs.SAFE_FRAME)
    prog.start(16, page)
    prog.done(16, page)
    prog.safe(18, regs.SAFE_FRAME)
    prog.done(20, 1 - page)
    prog.safe(24, regs.SAFE_FRAME)
    for clock in range(0, 28):
        prog.read(clock, regs.GLB_COMMIT_STATUS if clock % 2 else regs.GLB_STATUS)
    prog.run()
    assert model.page != page, "busy FRAME commit not applied"
    script.active("dmap")
    script.active("fsc")
    script.read(regs.GLB_IRQ_STATUS)

    prog = script.program("page count unchanged by a start and a finish in one clock")
    page = model.page
    prog.write(0, cfg_address("dmap", scale), model.shadow["dmap"][scale] ^ 0x44)
    prog.write(1, regs.GLB_COMMIT, 1 << regs.GROUP_FRAME, 0x1)
    prog.safe(12, regs.SAFE_FRAME)
    prog.done(14, 1 - page)
    prog.safe(17, regs.SAFE_FRAME)
    for clock in range(0, 20):
        prog.read(clock, regs.GLB_COMMIT_STATUS)
    prog.run()
    assert model.page != page and model.frames == [0, 0], "last FRAME commit not applied"
    script.active("dmap")
    script.read(regs.GLB_IRQ_STATUS)
    script.write(regs.GLB_IRQ_STATUS, 0x7FF)
    script.emit(OP_PULSES, *script.pulses)

    prog = script.program("frames on the new page before a FRAME commit")
    page = model.page
    prog.start(0, page)
    prog.start(1, page)
    prog.write(3, cfg_address("dmap", scale), model.shadow["dmap"][scale] ^ 0x88)
    prog.write(4, regs.GLB_COMMIT, 1 << regs.GROUP_FRAME, 0x1)
    prog.safe(14, regs.SAFE_FRAME)
    for clock in range(0, 18):
        prog.read(clock, regs.GLB_COMMIT_STATUS)
    prog.run()
    assert model.page != page, "FRAME commit before the untaken frames not applied"
    script.active("dmap")

    prog = script.program("frames the sequencer does not take release a busy FRAME commit")
    page = model.page
    prog.write(0, cfg_address("dmap", scale), model.shadow["dmap"][scale] ^ 0x33)
    prog.write(1, regs.GLB_COMMIT, 1 << regs.GROUP_FRAME, 0x1)
    prog.safe(12, regs.SAFE_FRAME)
    prog.untaken(14, 1 - page)
    prog.start(15, page)
    prog.untaken(15, page)
    prog.safe(17, regs.SAFE_FRAME)
    prog.untaken(19, 1 - page)
    prog.safe(22, regs.SAFE_FRAME)
    for clock in range(0, 26):
        prog.read(clock, regs.GLB_COMMIT_STATUS if clock % 2 else regs.GLB_STATUS)
    prog.run()
    assert model.page != page and model.frames == [0, 0], "commit after untaken frames not applied"
    script.active("dmap")
    script.read(regs.GLB_IRQ_STATUS)
    script.write(regs.GLB_IRQ_STATUS, 0x7FF)
    script.emit(OP_PULSES, *script.pulses)


def build(lanes, seed, part="basic"):
    """Script of the map checks (basic) or of the commit, interrupt and counter checks (commit)."""
    rng = np.random.default_rng(seed)
    script = Script(lanes, rng)
    model = script.model

    def reset_values():
        for offset in range(0, 0x20, 4):
            script.read(offset)
        script.read(0x020)
        script.read(0x1FC)
        for name, unit in model.units.items():
            for index in range(unit.cfg_words):
                script.read(cfg_address(name, index))
            script.read(cfg_address(name, min(unit.cfg_words, 63)))
            for index in range(unit.ctl_words):
                script.read(unit_address(name, 2, index))
        for index in range(regs.CNT_N):
            script.read(regs.block_base("cnt") + 4 * index)
        script.active("fe")
        script.active("dec")

    script.step("reset values")
    reset_values()

    if part == "commit":
        return build_commit(script, reset_values)

    script.step("read-back of the front-end and decimation shadows")
    for name in ("fe", "dec", "seq", "spad"):
        unit = model.units[name]
        if unit.cfg_mask is None:
            continue
        saved = list(model.shadow[name])
        for index in range(unit.cfg_words):
            value = int(rng.integers(0, 1 << 32))
            script.write(cfg_address(name, index), value)
            script.read(cfg_address(name, index))
        for index in range(unit.cfg_words):
            script.write(cfg_address(name, index), saved[index])
    script.active("fe")

    script.step("byte strobes")
    address = cfg_address("fe", 1)
    for strb in (0x1, 0x2, 0x4, 0x8, 0x5, 0xA, 0x0, 0xF):
        script.write(address, int(rng.integers(0, 1 << 32)), strb)
        script.read(address)
    address = unit_address("fe", 2, 3)
    for strb in (0x1, 0x6, 0x8, 0xF):
        script.write(address, int(rng.integers(0, 1 << 32)), strb)
        script.read(address)
    script.emit(OP_CTL, 3, script.ctl_pulses[3], model.ctl["fe"][3])

    script.step("address and data in either order, response backpressure")
    for order in (1, 2):
        for gap in (1, 3):
            address = unit_address("fe", 2, 1 + order)
            script.write(address, int(rng.integers(0, 1 << 32)), 0xF, order, gap)
            script.read(address)
    script.emit(OP_READY, 3, 2)
    for index in range(4):
        address = unit_address("fe", 2, 4 + index % 3)
        script.write(address, int(rng.integers(0, 1 << 32)))
        script.read(address)
    script.emit(OP_READY, 0, 0)
    for word in range(1, 7):
        script.emit(OP_CTL, word, script.ctl_pulses[word], model.ctl["fe"][word])

    script.step("unmapped blocks and undefined words")
    for address in (0x1400, 0x1404, 0x8000, 0xFFFC, 0x2000):
        script.write(address, 0xFFFFFFFF)
        script.read(address)
    for address in (0x024, unit_address("fe", 0, 20), unit_address("fe", 2, 20),
                    unit_address("fe", 3, 20), regs.block_base("cnt") + 0x050,
                    unit_address("dec", 2, 0), unit_address("dec", 3, 0)):
        script.write(address, 0xFFFFFFFF)
        script.read(address)

    script.step("status words")
    for word in range(model.units["fe"].stat_words):
        value = int(rng.integers(0, 1 << 32))
        model.stat["fe"][word] = value
        script.emit(OP_STAT, word, value)
    for word in range(model.units["fe"].stat_words):
        script.write(unit_address("fe", 3, word), 0x12345678)
        script.read(unit_address("fe", 3, word))
    model.status = 0x1B
    script.status_level(0x0F | 0x10)
    # STATUS bits: timing lock, frame lock, bank valid 2'b11 at bits 4:3, load busy at bit 5
    model.status = 1 | 2 | 3 << 3 | 1 << 5
    script.read(regs.GLB_STATUS, 0x3B)
    script.status_level(0)
    model.status = 0
    script.read(regs.GLB_STATUS, 0x3B)

    script.step("write and read in the same clock")
    address = cfg_address("fe", 2)
    before = model.read(address)[0]
    value = int(rng.integers(0, 1 << 32))
    model.write(address, value)
    script.emit(OP_WRITE_READ, address, value, address, before, 0xFFFFFFFF)
    script.read(address)

    undefined_bits(script)
    timed_transfers(script)

    script.step("reset in the middle of a write")
    script.emit(OP_RESET, cfg_address("fe", 0), 0x12345678, 1)
    script.model = regs.Registers(lanes)
    script.pulses = [0, 0, 0]
    model = script.model
    reset_values()
    script.emit(OP_PULSES, 0, 0, 0)
    script.write(cfg_address("fe", 3), 0x0A070400)
    script.read(cfg_address("fe", 3))
    return script.lines


def main(part="basic"):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    lines = build(args.lanes, args.seed, part)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "script.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("wrote %d script lines" % len(lines), flush=True)


if __name__ == "__main__":
    main()
