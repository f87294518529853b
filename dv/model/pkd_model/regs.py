"""Register block model

The map, reset values and masks come from the register include files and the interface tables.
Registers is transaction level: a write or read takes effect when it is called, safe points are applied
by the caller, and event counts are added by the caller. Timed runs a short program of transfers and
unit inputs clock by clock with the latencies of the register map section, and gives every response and
the expected port values of each clock. Sources turns the unit event ports of one clock into counter
events and interrupt status bits, after the counter and interrupt tables.
"""

import os
import re

from . import fe

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3

GROUP_FRONT = 0
GROUP_FRAME = 1
GROUP_SEQ = 2

ID_VALUE = 0x504B4430
VERSION_VALUE = 0x00010000

GLB_ID = 0x000
GLB_VERSION = 0x004
GLB_BUILD = 0x008
GLB_COMMIT = 0x00C
GLB_COMMIT_STATUS = 0x010
GLB_IRQ_STATUS = 0x014
GLB_IRQ_ENABLE = 0x018
GLB_STATUS = 0x01C

IRQ_N = 18
IRQ_CMT_ERR = 0
IRQ_BUSY_CLEAR = 10
CNT_N = 29
CNT_MAX = 0xFFFFFFFF

# Unit event ports of the block with their widths, in the order of the testbench source vector
SOURCES = (
    ("fe_evt_clip", 3), ("fe_evt_impulse", 3), ("fe_evt_dropout", 3), ("fe_evt_relearn", 3),
    ("fe_input_idle", 1), ("str_evt_skip", 3), ("str_evt_insert", 3), ("fsc_evt_lock", 3),
    ("fsc_evt_unlock", 3), ("fsc_evt_cycle_slip", 3), ("fsc_evt_unconfirmed", 3),
    ("fsc_evt_frame_drop", 3), ("fsc_evt_seg_erase", 3), ("seq_evt_fb_window", 3),
    ("seq_evt_fb_entry", 1), ("seq_evt_mixed_fb", 1), ("seq_evt_fb_redirect", 1),
    ("seq_evt_no_bank", 1), ("seq_evt_swap_refused", 1), ("seq_evt_overflow", 3),
    ("seq_evt_src_err", 3), ("seq_evt_frame_drop", 1), ("spad_evt_load_done", 3),
    ("spad_evt_load_err", 3), ("spad_evt_load_refused", 3), ("spad_evt_cap_written", 3),
    ("spad_evt_cap_drop", 3), ("spad_evt_cap_err", 3), ("spad_irq_load_done", 1),
    ("spad_irq_load_err", 1), ("spad_irq_load_refused", 1), ("spad_irq_cap_drop", 1),
    ("spad_irq_cap_err", 1), ("spad_irq_src_done", 1), ("spad_irq_src_err", 1),
    ("dmap_evt_erased", 3), ("dmap_evt_frames", 3))
SOURCE_INDEX = {name: index for index, (name, _) in enumerate(SOURCES)}

# Ports added into each counter, by counter index. input_idle is the rise of fe_input_idle.
COUNTER_SOURCES = (
    ("fsc_evt_lock",), ("fsc_evt_unlock",), ("str_evt_skip",), ("str_evt_insert",),
    ("fsc_evt_cycle_slip",), ("dmap_evt_erased",), ("seq_evt_fb_window",), ("seq_evt_fb_entry",),
    ("seq_evt_overflow",), ("spad_evt_cap_drop",), ("fsc_evt_unconfirmed",), ("fe_evt_clip",),
    ("fe_evt_impulse",), ("fe_evt_dropout",), ("dmap_evt_frames",), ("seq_evt_mixed_fb",),
    ("seq_evt_fb_redirect",), ("spad_evt_load_done",), ("spad_evt_load_err",),
    ("spad_evt_load_refused",), ("seq_evt_no_bank",), ("spad_evt_cap_written",),
    ("spad_evt_cap_err",), ("seq_evt_src_err",), ("seq_evt_swap_refused",),
    ("fsc_evt_frame_drop", "seq_evt_frame_drop"), ("fe_evt_relearn",), ("input_idle",),
    ("fsc_evt_seg_erase",))

# Ports that set each interrupt status bit when not zero. timing_lost is the fall of str_lock.
IRQ_SOURCES = {
    1: ("fsc_evt_lock",), 2: ("fsc_evt_unlock",), 3: ("timing_lost",), 4: ("fsc_evt_cycle_slip",),
    5: ("seq_evt_overflow", "fsc_evt_frame_drop", "seq_evt_frame_drop"), 6: ("spad_irq_load_done",),
    7: ("spad_irq_load_err",), 8: ("spad_irq_load_refused",), 9: ("spad_irq_cap_drop",),
    11: ("seq_evt_fb_entry",), 12: ("spad_irq_cap_err",), 13: ("spad_irq_src_done",),
    14: ("spad_irq_src_err", "seq_evt_src_err"), 15: ("seq_evt_swap_refused",),
    16: ("fe_evt_relearn",), 17: ("input_idle",)}

BLOCKS = ("global", "fe", "dec", "mf", "str", "fsc", "seq", "spad", "dmap", "cnt")
UNIT_GROUP = {"fe": GROUP_FRONT, "dec": GROUP_FRONT, "mf": GROUP_FRONT, "str": GROUP_FRONT,
              "fsc": GROUP_FRAME, "dmap": GROUP_FRAME, "seq": GROUP_SEQ, "spad": GROUP_SEQ}

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
INCLUDE = os.path.join(ROOT, "rtl", "include")


def block_base(name):
    return BLOCKS.index(name) << 9


def parse_include(unit):
    """Integer localparams and the word lists of the reset and mask constants of one unit."""
    path = os.path.join(INCLUDE, "pkd_%s_regs.vh" % unit)
    with open(path) as handle:
        text = handle.read()
    text = re.sub(r"//.*", "", text)
    values = {}
    for name, expr in re.findall(r"localparam\s+integer\s+(\w+)\s*=\s*([^;]+);", text):
        try:
            values[name] = int(eval(expr.replace("_", ""), {}, dict(values)))
        except (NameError, SyntaxError):
            pass
    prefix = "PKD_%s_" % unit.upper()
    words = {}
    for kind in ("CFG_RESET", "CFG_MASK", "CTL_RESET", "CTL_MASK"):
        match = re.search(r"localparam\s+\[[^\]]*\]\s*%s%s\s*=\s*([^;]+);" % (prefix, kind), text)
        if not match:
            continue
        body = match.group(1)
        parts = re.findall(r"32'h([0-9A-Fa-f_]+)", body)
        words[kind] = [int(part.replace("_", ""), 16) for part in reversed(parts)]
    return values, words


class Unit:
    """Word counts, reset values and defined-bit masks of one unit block."""

    def __init__(self, name):
        self.name = name
        values, words = parse_include(name)
        prefix = "PKD_%s_" % name.upper()
        self.cfg_words = values.get(prefix + "CFG_WORDS", 0)
        self.ctl_words = values.get(prefix + "CTL_WORDS", 0)
        self.stat_words = values.get(prefix + "STAT_WORDS", 0)
        self.values = values
        reset = words.get("CFG_RESET", [0] * self.cfg_words)
        self.cfg_reset = (reset + [0] * self.cfg_words)[:self.cfg_words]
        ctl_reset = words.get("CTL_RESET", [0] * self.ctl_words)
        self.ctl_reset = (ctl_reset + [0] * self.ctl_words)[:self.ctl_words]
        self.cfg_mask = words.get("CFG_MASK", [0xFFFFFFFF] * self.cfg_words)
        self.ctl_mask = words.get("CTL_MASK", [0xFFFFFFFF] * self.ctl_words)
        if name == "fe":
            self.cfg_mask = [0] * fe.CFG_WORDS
            for word, lsb, width in fe.CFG_FIELDS.values():
                self.cfg_mask[word] |= ((1 << width) - 1) << lsb
            self.ctl_mask = [0x707] + [0xFFFFFFFF] * 6
        elif name == "dec":
            self.cfg_mask = [0x7]
            self.ctl_mask = []
        self.group = UNIT_GROUP[name]

    def field(self, words, field):
        prefix = "PKD_%s_%s" % (self.name.upper(), field)
        lsb = self.values[prefix + "_LSB"]
        width = self.values.get(prefix + "_W", 1)
        return (words[lsb // 32] >> (lsb % 32)) & ((1 << width) - 1)

    def set_field(self, words, field, value):
        prefix = "PKD_%s_%s" % (self.name.upper(), field)
        lsb = self.values[prefix + "_LSB"]
        width = self.values.get(prefix + "_W", 1)
        mask = ((1 << width) - 1) << (lsb % 32)
        words[lsb // 32] = (words[lsb // 32] & ~mask) | ((value << (lsb % 32)) & mask)


def merge(old, data, strb, mask=0xFFFFFFFF):
    byte_mask = 0
    for lane in range(4):
        if strb >> lane & 1:
            byte_mask |= 0xFF << (8 * lane)
    return ((old & ~byte_mask) | (data & byte_mask)) & mask


class Registers:
    """Software-visible state of pkd_regs."""

    def __init__(self, lanes, rows=32, cols=None):
        self.lanes = lanes
        self.rows = rows
        self.cols = 4 * lanes if cols is None else cols
        self.units = {name: Unit(name) for name in UNIT_GROUP}
        self.shadow = {name: list(unit.cfg_reset) for name, unit in self.units.items()}
        self.active = {name: list(unit.cfg_reset) for name, unit in self.units.items()}
        self.ctl = {name: list(unit.ctl_reset) for name, unit in self.units.items()}
        self.stat = {name: [0] * unit.stat_words for name, unit in self.units.items()}
        self.pending = [False] * 3
        self.errors = [0] * 3
        self.irq_status = 0
        self.irq_enable = 0
        self.status = 0
        self.counters = [0] * CNT_N
        self.page = 0
        self.pages = [list(self.units["dmap"].cfg_reset), list(self.units["dmap"].cfg_reset)]
        self.frames = [0, 0]

    # Decode
    def decode(self, addr):
        block = (addr >> 9) & 0x7F
        section = (addr >> 7) & 0x3
        word = (addr >> 2) & 0x7F
        if block >= len(BLOCKS):
            return None, section, word
        return BLOCKS[block], section, word

    def build_word(self):
        return self.lanes | self.rows << 8 | self.cols << 16

    def commit_status(self):
        value = sum(1 << group for group in range(3) if self.pending[group])
        value |= int(self.busy()) << 3
        value |= self.errors[0] << 8 | self.errors[1] << 12 | self.errors[2] << 16
        return value

    # Commit rules
    def front_error(self):
        if self.units["dec"].field(self.shadow["dec"], "STAGES") > 4:
            return 1
        return 0

    def seq_error(self, frame_len):
        seq = self.units["seq"]
        words = self.shadow["seq"]
        lead = seq.field(words, "LEAD")
        k1 = seq.field(words, "K1")
        step = seq.field(words, "STEP")
        batch = seq.field(words, "BATCH")
        if lead % 4:
            return 1
        if k1 % 4 or k1 == 0 or k1 > 64:
            return 2
        if step % 2 or step < 2 or step > 32:
            return 3
        if batch > self.cols:
            return 4
        if any(length % step for length in frame_len):
            return 5
        spad = self.units["spad"]
        mode = spad.field(self.shadow["spad"], "CAP_MODE")
        size = spad.field(self.shadow["spad"], "CAP_SIZE")
        if (mode != 0 and size == 0) or mode == 3:
            return 6
        if seq.field(words, "HYST_ENTER") == 0 or seq.field(words, "HYST_EXIT") == 0:
            return 7
        return 0

    def frame_error(self, steps):
        fsc = self.units["fsc"]
        words = self.shadow["fsc"]
        uw_len = fsc.field(words, "UW_LEN")
        hdr_rep = fsc.field(words, "HDR_REP")
        frame_len = fsc.field(words, "FRAME_LEN")
        if uw_len < 32 or uw_len > 128:
            return 1
        if hdr_rep % 2 == 0:
            return 2
        if frame_len < 256:
            return 3
        if frame_len <= uw_len + 4 * hdr_rep:
            return 4
        if any(step == 0 or frame_len % step for step in steps):
            return 5
        if fsc.field(words, "PILOT_LEN") != 0 and fsc.field(words, "PILOT_SPACING") < 8:
            return 6
        if fsc.field(words, "CONFIRM_N") == 0 or fsc.field(words, "MISS_N") == 0:
            return 7
        return 0

    def request(self, groups):
        """COMMIT write with the given group bits; returns the groups refused."""
        refused = 0
        fsc = self.units["fsc"]
        seq = self.units["seq"]
        for group in range(3):
            if not groups >> group & 1 or self.pending[group]:
                continue
            if group == GROUP_FRONT:
                code = self.front_error()
            elif group == GROUP_FRAME:
                steps = [seq.field(self.active["seq"], "STEP")]
                if groups >> GROUP_SEQ & 1 or self.pending[GROUP_SEQ]:
                    steps.append(seq.field(self.shadow["seq"], "STEP"))
                code = self.frame_error(steps)
            else:
                lengths = [fsc.field(self.active["fsc"], "FRAME_LEN")]
                if groups >> GROUP_FRAME & 1 or self.pending[GROUP_FRAME]:
                    lengths.append(fsc.field(self.shadow["fsc"], "FRAME_LEN"))
                code = self.seq_error(lengths)
            if code:
                self.errors[group] = code
                self.irq_status |= 1 << IRQ_CMT_ERR
                refused |= 1 << group
            else:
                self.pending[group] = True
        return refused

    def safe_point(self, group):
        """Apply a pending commit of the group at its safe point."""
        if not self.pending[group]:
            return False
        if group == GROUP_FRAME and self.frames[1 - self.page]:
            return False
        for name, unit in self.units.items():
            if unit.group == group:
                self.active[name] = list(self.shadow[name])
        if group == GROUP_FRAME:
            self.pages[1 - self.page] = list(self.shadow["dmap"])
            self.page ^= 1
        self.pending[group] = False
        return True

    def busy(self):
        return self.pending[GROUP_FRAME] and self.frames[1 - self.page] != 0

    # Bus access
    def write(self, addr, data, strb=0xF):
        block, section, word = self.decode(addr)
        if block is None:
            return RESP_DECERR
        if block == "global":
            offset = addr & 0x1FC
            if offset == GLB_COMMIT and strb & 1:
                self.request(data & 0x7)
                return RESP_OKAY
            elif offset == GLB_COMMIT_STATUS:
                clear = merge(0, data, strb)
                for group, lsb in enumerate((8, 12, 16)):
                    if clear >> lsb & 0xF:
                        self.errors[group] = 0
            elif offset == GLB_IRQ_STATUS:
                self.irq_status &= ~merge(0, data, strb)
            elif offset == GLB_IRQ_ENABLE:
                self.irq_enable = merge(self.irq_enable, data, strb, (1 << IRQ_N) - 1)
            return RESP_OKAY
        if block == "cnt":
            if strb and word < CNT_N and section == 0:
                self.counters[word] = 0
            return RESP_OKAY
        unit = self.units[block]
        if section in (0, 1):
            index = (section << 5) | (word & 0x1F)
            if self.pending[unit.group]:
                return RESP_SLVERR
            if index < unit.cfg_words:
                self.shadow[block][index] = merge(self.shadow[block][index], data, strb,
                                                  unit.cfg_mask[index])
            return RESP_OKAY
        if section == 2:
            index = word & 0x1F
            if index < unit.ctl_words:
                mask = unit.ctl_mask[index] if unit.ctl_mask else 0xFFFFFFFF
                self.ctl[block][index] = merge(self.ctl[block][index], data, strb, mask)
            return RESP_OKAY
        return RESP_OKAY

    def read(self, addr):
        block, section, word = self.decode(addr)
        if block is None:
            return 0, RESP_DECERR
        if block == "global":
            offset = addr & 0x1FC
            table = {GLB_ID: ID_VALUE, GLB_VERSION: VERSION_VALUE, GLB_BUILD: self.build_word(),
                     GLB_COMMIT: self.commit_status() & 0x7,
                     GLB_COMMIT_STATUS: self.commit_status(), GLB_IRQ_STATUS: self.irq_status,
                     GLB_IRQ_ENABLE: self.irq_enable,
                     GLB_STATUS: self.status | self.page << 6}
            return table.get(offset, 0), RESP_OKAY
        if block == "cnt":
            if section == 0 and word < CNT_N:
                return self.counters[word], RESP_OKAY
            return 0, RESP_OKAY
        unit = self.units[block]
        if section in (0, 1):
            index = (section << 5) | (word & 0x1F)
            return (self.shadow[block][index] if index < unit.cfg_words else 0), RESP_OKAY
        if section == 2:
            index = word & 0x1F
            return (self.ctl[block][index] if index < unit.ctl_words else 0), RESP_OKAY
        index = word & 0x1F
        return (self.stat[block][index] if index < unit.stat_words else 0), RESP_OKAY

    # Events
    def count(self, index, events):
        self.counters[index] = min(self.counters[index] + events, CNT_MAX)

    def irq_event(self, mask):
        self.irq_status |= mask & ((1 << IRQ_N) - 1)

    def irq_level(self):
        return int(bool(self.irq_status & self.irq_enable))


class Sources:
    """Counter events and interrupt bits of the unit event ports, clock by clock.

    The input-idle and timing-lock levels of the clock before are kept, as after reset (both low).
    """

    def __init__(self):
        self.idle = 0
        self.lock = 0

    def step(self, values, lock):
        """values {port: value} of one clock, lock the str_lock level. Returns counts and a mask."""
        ports = {name: values.get(name, 0) for name, _ in SOURCES}
        ports["input_idle"] = int(bool(ports["fe_input_idle"]) and not self.idle)
        ports["timing_lost"] = int(bool(self.lock) and not lock)
        self.idle = ports["fe_input_idle"]
        self.lock = lock
        counts = {index: sum(ports[name] for name in names)
                  for index, names in enumerate(COUNTER_SOURCES)}
        mask = 0
        for bit, names in IRQ_SOURCES.items():
            if any(ports[name] for name in names):
                mask |= 1 << bit
        return {index: count for index, count in counts.items() if count}, mask


# Program inputs and checks shared with the testbench program runner
SAFE_FRONT = 1
SAFE_FRAME = 2
SAFE_SEQ = 4
WRITE_LAT = 3
READ_SAMPLE = 2
READ_LAT = 4
REQUEST_LAT = 2
CHECK_LAT = 5


class Timed:
    """Clock-level wrapper of Registers for one program of transfers and unit inputs.

    State is the value seen in the current clock. A write issued in clock t is tested for refusal in
    t + 1 and lands in t + 3, a read issued in t samples clock t + 2, a COMMIT write issued in t is a
    request in t + 2 whose decision is seen from t + 8. Between programs no check may be in flight.
    """

    def __init__(self, regs):
        self.regs = regs

    def run(self, length, writes, reads, inputs, safe_level=0, stat=None):
        """writes {clock: (addr, data, strb)}, reads {clock: addr}, inputs {clock: dict}.

        Input keys: irq (source mask), evt {counter: count}, stat (fe status word 0), safe (mask of
        SAFE_*), start (page) and done (page). Returns write responses {clock: resp}, read results
        {clock: (data, mask, resp)} and per-clock expectations {clock: dict}.
        """
        model = self.regs
        stat_level = model.stat["fe"][0] if stat is None else stat
        checks = {}
        allowed = {group: 0 for group in range(3) if model.pending[group]}
        irq = int(bool(model.irq_status & model.irq_enable))
        ctl_wr = 0
        cmt = 0
        busy_changes = []
        busy_last = model.busy()
        responses = {}
        results = {}
        expect = {}
        for clock in range(length):
            now = inputs.get(clock, {})
            safe = safe_level | now.get("safe", 0)
            stat_now = now.get("stat", stat_level)
            busy_now = model.busy()
            if busy_now != busy_last:
                busy_changes.append(clock)
            busy_last = busy_now
            expect.setdefault(clock, {}).update(irq=irq, cmt=cmt, page=model.page, ctl_wr=ctl_wr)

            # Requests in this clock
            requested = 0
            if clock - REQUEST_LAT in writes and responses.get(clock - REQUEST_LAT) == RESP_OKAY:
                addr, data, strb = writes[clock - REQUEST_LAT]
                if addr == GLB_COMMIT and strb & 1:
                    requested = data & 0x7

            # Refusal test of the write issued in the clock before
            if clock - 1 in writes:
                addr, data, strb = writes[clock - 1]
                block, section, word = model.decode(addr)
                if block is None:
                    resp = RESP_DECERR
                elif block in model.units and section in (0, 1):
                    group = model.units[block].group
                    held = model.pending[group] or requested >> group & 1
                    resp = RESP_SLVERR if held else RESP_OKAY
                else:
                    resp = RESP_OKAY
                responses[clock - 1] = resp

            # Reads sample this clock
            if clock - READ_SAMPLE in reads:
                addr = reads[clock - READ_SAMPLE]
                model.stat["fe"][0] = stat_now
                level = model.status
                model.status = (level & ~(1 << 2)) | (int(bool(safe & SAFE_SEQ)) << 2)
                data, resp = model.read(addr)
                model.status = level
                mask = 0xFFFFFFFF
                if addr == GLB_COMMIT_STATUS and GROUP_FRAME in checks:
                    mask &= ~(1 << 3)
                if addr == GLB_IRQ_STATUS:
                    mask &= ~(1 << IRQ_BUSY_CLEAR)
                results[clock - READ_SAMPLE] = (data, mask, resp)

            # Next state, from the values of this clock
            irq_next = int(bool(model.irq_status & model.irq_enable))
            irq_set = now.get("irq", 0)
            irq_clear = 0
            error_clear = 0
            counter_clear = set()
            ctl_next = 0
            shadow_writes = []
            if clock - (WRITE_LAT - 1) in writes:
                issue = clock - (WRITE_LAT - 1)
                addr, data, strb = writes[issue]
                block, section, word = model.decode(addr)
                if responses.get(issue) == RESP_OKAY:
                    offset = addr & 0x1FC
                    if block == "global" and offset == GLB_IRQ_STATUS:
                        irq_clear = merge(0, data, strb)
                    elif block == "global" and offset == GLB_COMMIT_STATUS:
                        error_clear = merge(0, data, strb)
                    elif block == "global" and offset == GLB_COMMIT:
                        pass
                    elif block == "cnt":
                        if strb and word < CNT_N and section == 0:
                            counter_clear.add(word)
                    else:
                        shadow_writes.append((addr, data, strb))
                        if block == "fe" and section == 2 and (word & 0x1F) < 7:
                            ctl_next |= 1 << (word & 0x1F)

            # Commit requests, checked against the shadows of this clock
            fresh = []
            for group in range(3):
                if not requested >> group & 1 or model.pending[group]:
                    continue
                checks[group] = (clock + CHECK_LAT, self.rule(group, requested))
                fresh.append(group)
            decided = {group: code for group, (when, code) in checks.items() if when == clock}
            for group in decided:
                del checks[group]

            # Safe points of accepted commits
            applied = []
            safe_bits = (SAFE_FRONT, SAFE_FRAME, SAFE_SEQ)
            for group in range(3):
                if group in allowed and allowed[group] <= clock and safe & safe_bits[group]:
                    if group == GROUP_FRAME and model.frames[1 - model.page]:
                        continue
                    applied.append(group)

            # Land the transfers of this clock
            for addr, data, strb in shadow_writes:
                model.write(addr, data, strb)
            for index in counter_clear:
                model.counters[index] = 0
            for group, lsb in enumerate((8, 12, 16)):
                if error_clear >> lsb & 0xF:
                    model.errors[group] = 0

            # Decisions and applies
            for group, code in decided.items():
                if code:
                    model.errors[group] = code
                    irq_set |= 1 << IRQ_CMT_ERR
                    model.pending[group] = False
                else:
                    allowed[group] = clock + 1
            before = self.actives()
            for group in applied:
                model.safe_point(group)
                del allowed[group]
            for group in fresh:
                model.pending[group] = True
            cmt = sum(1 << group for group in applied)
            if applied:
                expect[clock]["active"] = before
                expect.setdefault(clock + 1, {})["active"] = self.actives()

            # Interrupts, counters and frame counts
            model.irq_status = (model.irq_status & ~irq_clear) | (irq_set & ((1 << IRQ_N) - 1))
            for index, count in now.get("evt", {}).items():
                model.counters[index] = min(model.counters[index] + count, CNT_MAX)
            if "start" in now:
                model.frames[now["start"]] += 1
            if "done" in now:
                model.frames[now["done"]] -= 1
            if not model.busy() and busy_now:
                model.irq_status |= 1 << IRQ_BUSY_CLEAR
            irq = irq_next
            ctl_wr = ctl_next
            if ctl_next:
                expect.setdefault(clock + 1, {})["fe_ctl"] = list(model.ctl["fe"])
        model.stat["fe"][0] = stat_level

        # BUSY may follow the frame counts one clock either way
        for issue, (data, mask, resp) in results.items():
            if reads[issue] == GLB_COMMIT_STATUS and any(
                    abs(issue + READ_SAMPLE - when) <= 1 for when in busy_changes):
                results[issue] = (data, mask & ~(1 << 3), resp)
        if checks:
            raise ValueError("program ends with a commit check in flight")
        return responses, results, expect

    def actives(self):
        model = self.regs
        words = {name: list(model.active[name]) for name in model.units if name != "dmap"}
        words["dmap_p0"] = list(model.pages[0])
        words["dmap_p1"] = list(model.pages[1])
        return words

    def rule(self, group, requested):
        model = self.regs
        fsc = model.units["fsc"]
        seq = model.units["seq"]
        if group == GROUP_FRONT:
            return model.front_error()
        if group == GROUP_FRAME:
            steps = [seq.field(model.active["seq"], "STEP")]
            if requested >> GROUP_SEQ & 1 or model.pending[GROUP_SEQ]:
                steps.append(seq.field(model.shadow["seq"], "STEP"))
            return model.frame_error(steps)
        lengths = [fsc.field(model.active["fsc"], "FRAME_LEN")]
        if requested >> GROUP_FRAME & 1 or model.pending[GROUP_FRAME]:
            lengths.append(fsc.field(model.shadow["fsc"], "FRAME_LEN"))
        return model.seq_error(lengths)
