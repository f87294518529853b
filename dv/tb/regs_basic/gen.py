#!/usr/bin/env python3
"""Register block access script with expected values from the register model"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from pkd_model import regs  # noqa: E402

OP_LABEL, OP_WRITE, OP_READ, OP_WRITE_READ, OP_LEVEL, OP_PULSE, OP_IRQ = 0, 1, 2, 3, 4, 5, 6
OP_EVENTS, OP_WAIT, OP_ACTIVE, OP_CTL, OP_IRQ_LEVEL, OP_READY, OP_BURST = 7, 8, 9, 10, 11, 12, 13
OP_STAT, OP_PULSES, OP_RESET = 14, 15, 16
ACTIVE_UNITS = {"fe": 0, "dec": 1, "seq": 2, "fsc": 3}
CHECK_CLOCKS = 12
PULSE_FRONT, PULSE_FRAME = 0, 1
LEVEL_SEQ_IDLE, LEVEL_STATUS = 2, 3


class Script:
    def __init__(self, lanes, rng):
        self.lines = []
        self.model = regs.Registers(lanes)
        self.rng = rng
        self.steps = 0
        self.pulses = [0, 0, 0]
        self.ctl_pulses = [0] * 7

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
        for word, value in enumerate(self.model.active[unit]):
            self.emit(OP_ACTIVE, ACTIVE_UNITS[unit], word, value)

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
    script.emit(OP_LEVEL, LEVEL_SEQ_IDLE, 1)
    script.emit(OP_WAIT, 4)
    model.safe_point(regs.GROUP_SEQ)
    script.pulses[regs.GROUP_SEQ] += 1
    script.active("seq")
    script.read(regs.GLB_COMMIT)
    script.emit(OP_LEVEL, LEVEL_SEQ_IDLE, 0)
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
    for bit in range(regs.IRQ_N):
        model.irq_event(1 << bit)
        script.emit(OP_IRQ, 1 << bit, model.irq_level())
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
    model.irq_event(1 << 6)
    script.emit(OP_IRQ, 1 << 6, 1)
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
        model.count(index, events * clocks)
        script.emit(OP_EVENTS, index, events, clocks)
    for index in range(regs.CNT_N):
        script.read(regs.block_base("cnt") + 4 * index)
    for index in (0, 7, 19):
        script.write(regs.block_base("cnt") + 4 * index, 0, 0x8)
        script.read(regs.block_base("cnt") + 4 * index)
    script.write(regs.block_base("cnt") + 4 * 3, 0xFFFFFFFF, 0x0)
    script.read(regs.block_base("cnt") + 4 * 3)

    script.step("reset in the middle of a write")
    script.emit(OP_RESET, cfg_address("fe", 0), 0x12345678, 1)
    script.model = regs.Registers(lanes)
    reset_values()
    script.emit(OP_PULSES, 0, 0, 0)
    return script.lines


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
    script.emit(OP_LEVEL, LEVEL_STATUS, 0x0F | 0x10)
    # STATUS bits: timing lock, frame lock, bank valid 2'b11 at bits 4:3, load busy at bit 5
    model.status = 1 | 2 | 3 << 3 | 1 << 5
    script.read(regs.GLB_STATUS, 0x3B)
    script.emit(OP_LEVEL, LEVEL_STATUS, 0)
    model.status = 0
    script.read(regs.GLB_STATUS, 0x3B)

    script.step("write and read in the same clock")
    address = cfg_address("fe", 2)
    before = model.read(address)[0]
    value = int(rng.integers(0, 1 << 32))
    model.write(address, value)
    script.emit(OP_WRITE_READ, address, value, address, before, 0xFFFFFFFF)
    script.read(address)

    script.step("back-to-back transfers")
    script.emit(OP_BURST, 8, unit_address("fe", 2, 6))
    script.ctl_pulses[6] += 8
    model.write(unit_address("fe", 2, 6), 7)
    script.emit(OP_CTL, 6, script.ctl_pulses[6], 7)

    script.step("reset in the middle of a write")
    script.emit(OP_RESET, cfg_address("fe", 0), 0x12345678, 1)
    script.model = regs.Registers(lanes)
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
