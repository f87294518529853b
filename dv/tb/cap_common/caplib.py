"""Scripts, networks, trace parsing and capture-based checks of the top-level capture tests"""

import argparse
import copy
import os
import pickle
import sys
import time

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from pkd_model import bank, capture, chain, dmap, fe, network, waveform  # noqa: E402
from pkd_model import fsc as frame_model  # noqa: E402
from pkd_model import str as timing_model  # noqa: E402

# Block bases, sections and global words
BASE_FE = 0x0200
BASE_MF = 0x0600
BASE_STR = 0x0800
BASE_FSC = 0x0A00
BASE_SEQ = 0x0C00
BASE_SPAD = 0x0E00
BASE_DMAP = 0x1000
BASE_CNT = 0x1200
SEC_CTL = 0x100
SEC_STAT = 0x180
A_COMMIT = 0x000C
A_CST = 0x0010
A_IRQ_STATUS = 0x0014
A_STATUS = 0x001C
A_SEQ_CTL = BASE_SEQ + SEC_CTL
A_SEQ_STATUS = BASE_SEQ + SEC_STAT
A_SPAD_STATUS = BASE_SPAD + SEC_STAT
A_CAP_PTR = BASE_SPAD + SEC_STAT + 0x4
A_CAP_SEQ = BASE_SPAD + SEC_STAT + 0x8
A_CAP_RD = BASE_SPAD + SEC_CTL + 0x8
A_SRC_START = BASE_SPAD + SEC_CTL + 0xC
A_FE_CTL = BASE_FE + SEC_CTL
FRONT = 1
FRAME = 2
SEQ = 4

COUNTERS = ("FRAME_LOCK", "FRAME_LOST", "TIMING_SKIP", "TIMING_INSERT", "CYCLE_SLIP",
            "ERASED_SYM", "FB_WINDOW", "FB_ENTRY", "OVERFLOW_SEG", "CAP_DROP", "UW_UNCONFIRMED",
            "CLIP", "IMPULSE", "DROPOUT", "FRAME_OUT", "MIXED_FB", "FB_REDIRECT", "LOAD_DONE",
            "LOAD_ERR", "LOAD_REFUSED", "NO_BANK", "CAP_WRITTEN", "CAP_ERR", "SRC_ERR",
            "SWAP_REFUSED", "FRAME_DROP", "AGC_RELEARN", "INPUT_IDLE", "SEG_ERASE")
IRQ = dict(CMT_ERR=0, FALLBACK=11, CAP_DROP=9, CAP_ERR=12, SRC_DONE=13, SRC_ERR=14,
           SWAP_REFUSED=15)

LOAD_OK = 1
LOAD_REFUSED_PRIMARY = 5
SLOT_W = 36
BEAT_BYTES = 16
EQ_AMP = 64

# SEQ and spad configuration fields: (word offset, lsb, width)
SEQ_FIELDS = {
    "QSHIFT": (0x000, 0, 4), "SLIP_ERASE": (0x000, 4, 4), "BATCH": (0x000, 8, 5),
    "ERASE_REACH": (0x000, 16, 8), "DIST_LAG": (0x000, 24, 8),
    "K1": (0x004, 0, 7), "LEAD": (0x004, 8, 6), "STEP": (0x004, 16, 6),
    "PWR_LO": (0x008, 0, 16), "PWR_HI": (0x008, 16, 16),
    "HYST_ENTER": (0x00C, 0, 8), "HYST_EXIT": (0x00C, 8, 8), "FILL_MARK": (0x00C, 16, 16),
    "DIST_LO0": (0x010, 0, 16), "DIST_HI0": (0x010, 16, 16),
    "DIST_LO1": (0x014, 0, 16), "DIST_HI1": (0x014, 16, 16),
}
SPAD_FIELDS = {
    "CAP_BASE": (0x000, 0, 32), "CAP_SIZE": (0x004, 0, 32), "CAP_MODE": (0x008, 0, 2),
    "SRC_BASE": (0x00C, 0, 32), "SRC_COUNT": (0x010, 0, 16),
}


class Script:
    """Lines of the capture player's command file."""

    def __init__(self):
        self.lines = []

    def add(self, *words):
        self.lines.append(" ".join(str(word) for word in words))

    def write(self, addr, data):
        self.add("write", "%04x" % addr, "%08x" % (data & 0xFFFFFFFF))

    def modify(self, addr, mask, value):
        self.add("modify", "%04x" % addr, "%08x" % mask, "%08x" % (value & mask))

    def field(self, addr, lsb, width, value):
        mask = ((1 << width) - 1) << lsb
        self.modify(addr, mask, int(value) << lsb)

    def seq(self, name, value):
        offset, lsb, width = SEQ_FIELDS[name]
        self.field(BASE_SEQ + offset, lsb, width, value)

    def spad(self, name, value):
        offset, lsb, width = SPAD_FIELDS[name]
        self.field(BASE_SPAD + offset, lsb, width, value)

    def expect(self, addr, value, mask, what):
        self.add("expect", "%04x" % addr, "%08x" % (value & 0xFFFFFFFF), "%08x" % mask, what)

    def read(self, addr, name=None):
        if name is None:
            self.add("read", "%04x" % addr)
        else:
            self.add("read", "%04x" % addr, name)

    def commit(self, groups):
        self.add("commit", "%x" % groups)

    def say(self, text):
        self.add("say", text)

    def at(self, clock, name):
        self.add("at", int(clock), name)

    def counters(self, name):
        self.add("counters", name)

    def save(self, path):
        with open(path, "w") as handle:
            handle.write("\n".join(self.lines + ["done"]) + "\n")


class Setup:
    """Chain settings of one top-level run."""

    def __init__(self, lanes, sps, fmt, beta=0.25, qshift=7, ki_shift=21, lock_on=None,
                 lock_off=None, fe_fields=None):
        self.lanes = lanes
        self.sps = sps
        self.fmt = fmt
        self.beta = beta
        self.qshift = qshift
        self.ki_shift = ki_shift
        self.lock_on = lock_on
        self.lock_off = lock_off
        self.fe_fields = dict(fe_fields or {})
        page = dmap.page_from_words(dmap.CFG_RESET)
        word = 0
        for mode, modulation in enumerate(fmt.mode_table):
            word |= int(modulation) << (2 * mode)
        self.page = dmap.set_field(page, "MODE_MOD", word)

    def chain_config(self):
        return chain.ChainConfig(lanes=self.lanes, sps=self.sps, beta=self.beta, fmt=self.fmt,
                                 qshift=self.qshift)


def configure_chain(script, setup):
    """Commit the FRONT and FRAME groups for a run."""
    commit_front(script, setup)
    write_frame_layout(script, setup)
    for index in range(dmap.CFG_WORDS):
        script.write(BASE_DMAP + 4 * index, (setup.page >> (32 * index)) & 0xFFFFFFFF)
    script.commit(FRAME)


def commit_front(script, setup):
    """Commit the FRONT group: timing step, front end and filter coefficients."""
    script.say("FRONT group: timing step, front end, filter coefficients")
    script.write(BASE_STR + 0x000, timing_model.step_for(setup.sps))
    script.field(BASE_STR + 0x004, 0, 16, timing_model.recip_for(setup.sps))
    script.field(BASE_STR + 0x004, 21, 5, setup.ki_shift)
    if setup.lock_on is not None:
        script.field(BASE_STR + 0x00C, 0, 8, setup.lock_on)
    if setup.lock_off is not None:
        script.field(BASE_STR + 0x00C, 8, 8, setup.lock_off)
    for name, value in setup.fe_fields.items():
        word, lsb, width = fe.CFG_FIELDS[name]
        script.field(BASE_FE + 4 * word, lsb, width, value)
    script.write(BASE_MF + SEC_CTL + 0x000, 0)
    for ci, cq in chain.rrc_coefficients(setup.beta, setup.sps)[1]:
        script.write(BASE_MF + SEC_CTL + 0x004, ((cq & 0xFFFF) << 16) | (ci & 0xFFFF))
    script.commit(FRONT)


def write_frame_layout(script, setup, extra_fields=None):
    """Write the frame unit's layout fields of the FRAME group, and any extra frame-unit fields."""
    fmt = setup.fmt
    script.say("FRAME group: frame layout, demapper page")
    fields = dict(UW_PAT0=fmt.uw_pattern & 0xFFFFFFFF, UW_PAT1=(fmt.uw_pattern >> 32) & 0xFFFFFFFF,
                  UW_LEN=fmt.uw_len, HDR_REP=fmt.hdr_rep, FRAME_LEN=fmt.frame_len,
                  PILOT_LEN=fmt.pilot_len, PILOT_SPACING=fmt.pilot_spacing,
                  NVAR_SHIFT=setup.qshift)
    fields.update(extra_fields or {})
    for name, value in fields.items():
        lsb, width = frame_model.FIELDS[name]
        script.field(BASE_FSC + 4 * (lsb // 32), lsb % 32, width, value)


# Networks

def fit_linear(setup, seed, frames=6):
    """One-layer network fitted by least squares on a training waveform of its own seed."""
    fmt = setup.fmt
    cfg = setup.chain_config()
    channel = waveform.Channel(esn0_db=22.0, freq=1.0e-4, phase=0.4)
    wave = waveform.generate(fmt, [n % 4 for n in range(frames)], setup.sps, setup.beta, seed,
                             channel=channel, symbol_ppm=40.0, timing_offset=0.2)
    wave["period"] = setup.sps / (1.0 + 40e-6)
    wave["timing_offset"] = 0.2
    model = chain.run(wave, cfg)

    # Fit on complete windows after the first frame, because the waveform ends with its last frame
    keep = model["complete"].copy()
    keep[:fmt.frame_len // cfg.step] = False
    inputs = model["windows"][keep]
    targets = chain.training_targets(wave, cfg)[keep]
    return network.linear_network(inputs, targets, ridge=1e-2), model


def identity_layer(k, n, first):
    weights = np.zeros((n, k), dtype=complex)
    for r in range(min(k, n)):
        weights[r, r] = 64
    return network.Layer(weights=weights, bias_i=np.zeros(n, np.int64),
                         bias_q=np.zeros(n, np.int64), scale=np.ones(n, np.int64), shift=6,
                         first=first)


def composite(linear, hidden=32):
    """Three-layer network (K1, 32, 32, STEP) whose first rows are the linear equalizer."""
    layer = linear.layers[0]
    k, n = layer.k, layer.n
    weights = np.zeros((hidden, k), dtype=complex)
    weights[:n] = layer.weights
    first = network.Layer(weights=weights, bias_i=np.zeros(hidden, np.int64),
                          bias_q=np.zeros(hidden, np.int64),
                          scale=np.full(hidden, int(layer.scale[0]), np.int64), shift=layer.shift)
    return network.Network(layers=[first, identity_layer(hidden, hidden, 0),
                                   identity_layer(hidden, n, 0)])


def random_network(rng, sizes, acts, input_std=30.0):
    """Network of random INT8 weights whose outputs spread over the INT8 range."""
    layers = []
    std = input_std
    for index in range(len(sizes) - 1):
        k, n = sizes[index], sizes[index + 1]
        weights = (rng.integers(-127, 128, (n, k)) + 1j * rng.integers(-127, 128, (n, k)))
        acc = 127 / np.sqrt(3) * std * np.sqrt(2 * k)
        scale = int(rng.integers(20000, 60000))
        shift = int(np.clip(np.round(np.log2(acc * scale / 45.0)), 0, 31))
        layers.append(network.Layer(weights=weights,
                                    bias_i=rng.integers(-int(acc), int(acc), n),
                                    bias_q=rng.integers(-int(acc), int(acc), n),
                                    scale=rng.integers(scale // 2, scale, n), shift=shift,
                                    act=acts[index]))
        std = 40.0
    table = []
    for entry in range(64):
        x = 4 * entry - 128
        base = int(np.clip(np.round(90 * np.tanh(x / 60.0)), -128, 127))
        slope = int(np.clip(np.round(90 * np.tanh((x + 4) / 60.0)) - base, -128, 127))
        table.append((base & 0xFF) | ((slope & 0xFF) << 8))
    return network.Network(layers=layers, table=np.array(table, np.int64))


def write_memory(out, images, streams=()):
    """Memory file with bank images and sample streams at their byte addresses."""
    path = os.path.join(out, "mem.hex")
    if os.path.exists(path):
        os.remove(path)
    for base, net in images:
        network.write_memfile(path, network.image(net), base)
    with open(path, "a") as handle:
        for base, beats in streams:
            handle.write("@%x\n" % (base // BEAT_BYTES))
            for word in beats:
                handle.write("%032x\n" % word)
    return path


def window_power(setup, model, skip_frames=2):
    """Mean power per INT8 input sample of the chain model's windows after the loops settle."""
    per_frame = setup.fmt.frame_len // 16
    windows = model["windows"][skip_frames * per_frame:-per_frame]
    return float(np.mean(np.abs(windows) ** 2))


# Trace

def read_trace(path, stop_faults=None):
    """Trace of the player bench with the frames completed by input stops set apart.

    A fault of the input stop checks ends the run, unless stop_faults is a list that takes them.
    """
    trace = {"beats": [], "records": [], "reads": [], "read_adc": {}, "counters": {}, "bursts": [],
             "accesses": [],
             "marks": [], "holds": [], "rings": [], "status": [], "polls": [], "play": None,
             "end": None, "stops": [], "tails": [], "memstats": {}}
    stops_before = {}
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if not parts:
                continue
            kind = parts[0]
            if kind == "B":
                trace["beats"].append((int(parts[1]), int(parts[2]), int(parts[3], 16),
                                       int(parts[4], 16), int(parts[5])))
            elif kind == "C":
                trace["records"].append((int(parts[1]), int(parts[2]), bytes_of(parts[3])))
            elif kind == "R":
                trace["reads"].append((int(parts[1]), int(parts[3], 16), int(parts[4], 16),
                                       parts[5] if len(parts) > 5 else ""))
                trace["read_adc"][parts[5] if len(parts) > 5 else ""] = int(parts[2])
            elif kind == "K":
                name = parts[3] if len(parts) > 3 else ""
                trace["counters"].setdefault(name, {})[COUNTERS[int(parts[1])]] = int(parts[2])
                stops_before[name] = len(trace["stops"])
            elif kind == "A":
                trace["bursts"].append((int(parts[1]), int(parts[2]), int(parts[3], 16),
                                        int(parts[4])))
            elif kind == "M":
                trace["marks"].append((int(parts[1]), " ".join(parts[2:])))
            elif kind == "H":
                trace["holds"].append((int(parts[1]), int(parts[2]), int(parts[3])))
            elif kind == "P":
                trace["rings"].append((int(parts[1]), int(parts[2]), int(parts[3]), int(parts[4])))
            elif kind == "S":
                trace["status"].append((int(parts[1]), int(parts[3], 16)))
                trace["polls"].append((int(parts[1]), int(parts[2]))
                                      + tuple(int(v, 16) for v in parts[3:]))
            elif kind == "X":
                trace["accesses"].append(dict(
                    clock=int(parts[1]), kind=parts[2], addr=int(parts[3], 16),
                    data=int(parts[4], 16), strb=int(parts[5], 16), resp=int(parts[6]),
                    irq=int(parts[7]), name=parts[8] if len(parts) > 8 else ""))
            elif kind == "W":
                trace["memstats"][parts[6]] = dict(zip(("clock", "bursts", "ahead", "first",
                                                        "peak"), (int(p) for p in parts[1:6])))
            elif kind == "V":
                trace["play"] = int(parts[1])
            elif kind == "E":
                trace["end"] = [int(p) for p in parts[1:]]
            elif kind == "I":
                trace["stops"].append(dict(zip(("clock", "adc", "lanes", "lost", "idle", "checked"),
                                               (int(p) for p in parts[1:7]))))
            else:
                raise ValueError("unparsed trace line: %s" % line.strip())
    faults = split_stop_tails(trace, stops_before)
    if faults and stop_faults is not None:
        stop_faults.extend(faults)
    elif faults:
        for fault in faults:
            print("check: ERROR " + fault, flush=True)
        print("TEST FAILED: %d input stop checks failed" % len(faults), flush=True)
        raise SystemExit(1)
    return trace


def split_stop_tails(trace, stops_before):
    """Take the frame that the idle flush completed after each input stop out of the trace.

    The bench checked that FRAME_LOST and INPUT_IDLE rose by exactly one at the stop. The last frame
    that ends between the stop and that check, when its last slot is erased, is the frame that was
    open at the stop. Its beats leave the trace, and the counter snapshots taken after the check
    lose the stop's FRAME_LOST and INPUT_IDLE rises and the frame's FRAME_OUT and ERASED_SYM, so
    every check of a test applies to the frames before the stop as it did before.
    """
    faults = []
    if not trace["stops"]:
        return faults
    lanes = trace["stops"][0]["lanes"]
    frames, _ = llr_frames(trace, lanes)
    removed = set()
    frame_out = [0]
    erased_out = [0]
    for stop in trace["stops"]:
        after = [f for f in frames if stop["clock"] < f["end"] <= stop["checked"]]
        tail = after[-1] if after and after[-1]["erased"] and after[-1]["erased"][-1] else None
        if tail is not None:
            position = frames.index(tail)
            erased = tail["erased"]
            final = len(erased)
            while final > 0 and erased[final - 1]:
                final -= 1
            print("check: frame at clock %d completed after the input stop at clock %d: %d "
                  "symbols, the last %d erased" % (tail["clock"], stop["clock"], len(erased),
                                                   len(erased) - final), flush=True)
            if any(erased[:final]):
                faults.append("frame completed after the input stop has %d erased symbols before "
                              "its erased end" % sum(erased[:final]))
            if position > 0 and len(frames[position - 1]["words"]) != len(erased):
                faults.append("frame completed after the input stop carries %d symbols, the frame "
                              "before it %d" % (len(erased), len(frames[position - 1]["words"])))
            if position == 0:
                print("check: no frame before it, so its symbol count is not compared", flush=True)
            removed.update(range(tail["first_beat"], tail["last_beat"] + 1))
            frame_out.append(frame_out[-1] + 1)
            erased_out.append(erased_out[-1] + sum(erased))
        else:
            frame_out.append(frame_out[-1])
            erased_out.append(erased_out[-1])
    trace["tails"] = [trace["beats"][index] for index in sorted(removed)]
    trace["beats"] = [beat for index, beat in enumerate(trace["beats"]) if index not in removed]
    for name, counts in trace["counters"].items():
        seen = stops_before.get(name, 0)
        if seen == 0:
            continue
        stop = trace["stops"][seen - 1]
        counts["FRAME_LOST"] -= stop["lost"]
        counts["INPUT_IDLE"] -= stop["idle"]
        counts["FRAME_OUT"] -= frame_out[seen]
        counts["ERASED_SYM"] -= erased_out[seen]
    return faults


def bytes_of(text):
    """Record bytes from the reader's beats, each beat printed high byte first."""
    out = bytearray()
    for start in range(0, len(text), 32):
        out += bytes.fromhex(text[start:start + 32])[::-1]
    return bytes(out)


def reads_named(trace, name):
    return [value for _, _, value, what in trace["reads"] if what == name]


def llr_frames(trace, lanes, first_clock=0, last_clock=None):
    """Frames of the LLR stream: mode, slot words and erasure flags of every data symbol."""
    start_bit = 1 << (2 * lanes)
    frames = []
    faults = []
    current = None
    for index, (clock, adc_clock, user, data, last) in enumerate(trace["beats"]):
        if clock < first_clock or (last_clock is not None and clock > last_clock):
            continue
        if user & start_bit:
            if current is not None:
                faults.append("frame start at clock %d inside a frame" % clock)
            current = dict(clock=clock, adc=adc_clock, mode=(user >> (2 * lanes + 1)) & 0xF,
                           words=[], erased=[], beats=0, first_beat=index)
        if current is None:
            faults.append("beat at clock %d outside a frame" % clock)
            continue
        current["beats"] += 1
        for slot in range(lanes):
            word = (data >> (SLOT_W * slot)) & ((1 << SLOT_W) - 1)
            if not (user >> slot) & 1:
                if word or (user >> (lanes + slot)) & 1:
                    faults.append("empty slot %d at clock %d carries LLRs or a flag"
                                  % (slot, clock))
                continue
            erased = bool((user >> (lanes + slot)) & 1)
            if erased and word:
                faults.append("erased slot %d at clock %d has nonzero LLRs" % (slot, clock))
            current["words"].append(word)
            current["erased"].append(erased)
        if last:
            current["end"] = clock
            current["end_adc"] = adc_clock
            current["last_beat"] = index
            frames.append(current)
            current = None
    return frames, faults


class Checker:
    def __init__(self):
        self.errors = 0

    def error(self, text):
        self.errors += 1
        if self.errors <= 40:
            print("check: ERROR " + text, flush=True)

    def expect(self, got, want, what):
        if got != want:
            self.error("%s: %s, expected %s" % (what, got, want))

    def finish(self, what):
        if self.errors:
            print("TEST FAILED: %d mismatches (%s)" % (self.errors, what))
            return 1
        print("TEST PASSED")
        return 0


# Records of a ring

def parse_records(raw, count):
    """Record fields from the trace's raw records, with the clock and ring offset."""
    out = []
    for clock, offset, data in raw:
        record = capture.parse(data, count)
        record.clock = clock
        record.offset = offset
        record.clean = capture.padding_clean(data, count)
        record.raw = data
        out.append(record)
    return out


def check_sequence(chk, records, what, first=None):
    """Sequence numbers rise, with gaps only where records were dropped."""
    previous = None
    gaps = 0
    for record in records:
        if previous is not None and record.sequence <= previous:
            chk.error("%s: record %d after record %d" % (what, record.sequence, previous))
        if previous is not None and record.sequence != previous + 1:
            gaps += record.sequence - previous - 1
        previous = record.sequence
        if not record.clean:
            chk.error("%s: record %d has nonzero reserved or padding bytes"
                      % (what, record.sequence))
    if first is not None and records and records[0].sequence != first:
        chk.error("%s: first record %d, expected %d" % (what, records[0].sequence, first))
    return gaps


# Rings, reads and counters of a trace

def split_rings(trace):
    """Records of each ring in the order the reader started them."""
    rings = []
    starts = [clock for clock, _, _, _ in trace["rings"]] + [None]
    for n, (clock, base, size, length) in enumerate(trace["rings"]):
        stop = starts[n + 1]
        raw = [r for r in trace["records"] if r[0] >= clock and (stop is None or r[0] < stop)]
        rings.append({"base": base, "size": size, "length": length, "raw": raw, "start": clock})
    return rings


def one(trace, name):
    values = reads_named(trace, name)
    if len(values) != 1:
        raise SystemExit("TEST FAILED: the trace holds %d reads named %s" % (len(values), name))
    return values[0]


def delta(trace, after, before, name):
    return trace["counters"][after][name] - trace["counters"][before][name]


def check_offsets(chk, ring, records, what):
    """Each record sits where the ring rule places the one after its predecessor."""
    size, length = ring["size"], ring["length"]
    previous = None
    for record in records:
        if previous is not None:
            place = previous + length
            want = place if place + length <= size else 0
            if place == size:
                want = 0
            if record.offset != want:
                chk.error("%s: record %d at offset %d, expected %d after the record at %d"
                          % (what, record.sequence, record.offset, want, previous))
        previous = record.offset



# Live windows against the LLR stream

class LiveModel:
    """Equalizer outputs, distance reports, noise variance and LLRs of captured live windows.

    Input records are run through the bank's network, output records carry the symbols.
    """

    def __init__(self, setup, nets, k1=48, lead=8, step=16, reach=255, lanes=1,
                 mode=capture.MODE_INPUT):
        self.setup = setup
        self.nets = nets
        self.mode = mode
        self.k1 = k1
        self.lead = lead
        self.step = step
        self.reach = reach
        self.lanes = lanes
        self.layout = setup.fmt.layout()
        self.noise = dmap.NoiseEstimator()

    def outputs(self, record):
        """Equalized symbols of a window: the record's own in output mode."""
        if self.mode == capture.MODE_OUTPUT:
            return np.array(record.values)
        return network.forward(self.nets[record.bank], np.array([record.values]))[0]

    def window_symbols(self, record, modulation, first_of_episode):
        """Items (i, q, erased, kind) of a captured window, in symbol order."""
        erased = record.erased or first_of_episode
        values = self.outputs(record)
        out = []
        for j in range(self.step):
            kind = int(self.layout[(self.step * record.window + j) % len(self.layout)])
            value = values[j]
            out.append((int(value.real), int(value.imag), bool(erased), kind))
        return out

    def demap_window(self, symbols, bank_index, modulation, page=None):
        """Slot word, erasure and estimate validity of every data symbol of a window."""
        page = self.setup.page if page is None else page
        out = []
        for first in range(0, len(symbols), self.lanes):
            beat = symbols[first:first + self.lanes]
            amp = dmap.field(page, "PILOT_AMP")
            errors = [(i - amp) ** 2 + q ** 2 for i, q, erased, kind in beat
                      if kind == dmap.TYPE_PILOT and not erased]
            self.noise.beat(bank_index, errors, dmap.field(page, "NVAR_LOG2"))
            state = self.noise.banks[bank_index]
            for i, q, erased, kind in beat:
                if kind != dmap.TYPE_DATA:
                    continue
                llrs, _ = dmap.demap(i, q, page, modulation, state.estimate)
                if erased:
                    llrs = [0] * dmap.SLOTS
                out.append((dmap.pack_slot(llrs), erased, state.valid))
        return out


def group_frames(records):
    """Records grouped by frame number in order, a new group at every change."""
    groups = []
    for record in records:
        if not groups or groups[-1][0] != record.frame:
            groups.append((record.frame, []))
        groups[-1][1].append(record)
    return groups


def compare_live(chk, model, records, frames, what):
    """Every LLR of the stream against the model run on the captured input windows.

    Frames are matched in order. A frame whose windows were not all captured is skipped,
    and so are symbols of a bank whose noise estimate has not closed a pilot block yet.
    """
    groups = group_frames(records)
    per_frame = len(model.layout) // model.step
    compared = skipped = 0
    frame_count = min(len(groups), len(frames))
    if len(groups) != len(frames):
        print("check: %s: %d frames of records, %d frames on the LLR port"
              % (what, len(groups), len(frames)))
    for index in range(frame_count):
        number, group = groups[index]
        frame = frames[index]
        modulation = dmap.modulation_of_mode(model.setup.page, frame["mode"])
        whole = [r.window for r in group] == list(range(per_frame))
        results = []
        for record in group:
            first = index == 0 and record.window == 0
            symbols = model.window_symbols(record, modulation, first)
            results += model.demap_window(symbols, record.bank, modulation)
        if not whole:
            skipped += len(frame["words"])
            continue
        if len(results) != len(frame["words"]):
            chk.error("%s frame %d: %d data symbols on the port, the model has %d"
                      % (what, number, len(frame["words"]), len(results)))
            continue
        for n, ((word, erased, valid), got, got_erased) in enumerate(
                zip(results, frame["words"], frame["erased"])):
            if erased != got_erased:
                chk.error("%s frame %d data symbol %d: erased %d, model %d"
                          % (what, number, n, got_erased, erased))
                continue
            if not valid:
                skipped += 1
                continue
            compared += 1
            if word != got:
                chk.error("%s frame %d data symbol %d: LLRs %09x, model %09x"
                          % (what, number, n, got, word))
    print("check: %s: %d LLR slots bit-exact over %d frames, %d not compared"
          % (what, compared, frame_count, skipped))
    return compared


def distance_reports(model, records, frames):
    """Report (D, n, bank) of every captured window as the demapper gives it."""
    groups = group_frames(records)
    reports = {}
    for index, (number, group) in enumerate(groups):
        mode = frames[index]["mode"] if index < len(frames) else 0
        modulation = dmap.modulation_of_mode(model.setup.page, mode)
        for record in group:
            symbols = model.window_symbols(record, modulation, index == 0 and record.window == 0)
            reports[record.sequence] = dmap.window_report(symbols, model.setup.page, modulation,
                                                          record.bank)
    return reports


# Bank choice over captured windows

class Path:
    """One hysteresis history the captured windows allow so far."""

    def __init__(self, state, run, primary, swapped):
        self.state = state
        self.run = run
        self.primary = primary
        self.swapped = swapped
        self.banks = set()
        self.match = True
        self.batch_fallback = 0
        self.counts = {"FB_ENTRY": (0, 0), "FB_WINDOW": (0, 0), "MIXED_FB": (0, 0)}

    def key(self):
        return (self.state, self.run, self.primary, self.swapped, tuple(sorted(self.banks)),
                self.match, self.batch_fallback)

    def copy(self):
        other = Path(self.state, self.run, self.primary, self.swapped)
        other.banks = set(self.banks)
        other.match = self.match
        other.batch_fallback = self.batch_fallback
        other.counts = dict(self.counts)
        return other


def _add(counts, name, low, high=None):
    a, b = counts[name]
    counts[name] = (a + low, b + (low if high is None else high))


class BankTracker:
    """Every hysteresis state, primary and batch the captured windows allow.

    Windows are offered in assignment order with their possible classes (one class when the
    record and the distance it needs were captured) and the bank seen in their record. A
    batch whose windows were mixed at assignment may have run on the fallback bank alone,
    so a batch seen all on the fallback bank is also explained that way. A swap whose window
    is not known is applied at any window of its range. Counter ranges follow every path.
    """

    def __init__(self, cfg, k1, primary=0):
        self.cfg = cfg
        self.k1 = k1
        self.paths = [Path(bank.NEURAL, 0, primary, True)]
        self.swap = None
        self.exact = 0
        self.windows = 0
        self.failed = None

    def pending_swap(self, bank_to, first, last):
        """A PRIMARY write that takes effect at one window of [first, last]."""
        self.swap = (bank_to, first, last)
        for path in self.paths:
            path.swapped = False

    def _step(self, path, klass):
        chooser = bank.BankChooser(self.cfg, self.k1, primary=path.primary)
        chooser.state, chooser.run = path.state, path.run
        entered = chooser.hysteresis(klass)
        path.state, path.run = chooser.state, chooser.run
        return entered

    def window(self, index, classes, seen):
        """One window with its possible classes and the bank seen (None when not captured)."""
        following = {}
        for path in self.paths:
            variants = [path]
            if self.swap is not None and not path.swapped and self.swap[1] <= index:
                moved = path.copy()
                moved.primary = self.swap[0]
                moved.swapped = True
                variants = [moved] if index >= self.swap[2] else [path, moved]
            for base in variants:
                for klass in classes:
                    p = base.copy()
                    if self._step(p, klass):
                        _add(p.counts, "FB_ENTRY", 1)
                    desired = 1 - p.primary if p.state == bank.FALLBACK else p.primary
                    p.banks.add(desired)
                    if seen is not None and seen != desired:
                        p.match = False
                    if desired != p.primary:
                        _add(p.counts, "FB_WINDOW", 1)
                        p.batch_fallback += 1
                    key = p.key()
                    if key in following:
                        merge(following[key], p)
                    else:
                        following[key] = p
        self.paths = list(following.values())
        self.windows += 1
        if len(classes) == 1 and len({(p.state, p.run) for p in self.paths}) == 1:
            self.exact += 1

    def close_batch(self, seen_banks, size):
        """End of a batch: keep the paths whose banks match, or that a forced batch explains."""
        kept = {}
        seen = [b for b in seen_banks if b is not None]
        for path in self.paths:
            ok = path.match
            mixed = len(path.banks) == 2
            forced = mixed and seen and all(b == 1 - path.primary for b in seen)
            if not ok and not forced:
                continue
            p = path.copy()
            extra = size - p.batch_fallback
            if forced and not ok:
                _add(p.counts, "MIXED_FB", 1)
                _add(p.counts, "FB_WINDOW", extra)
            elif forced:
                _add(p.counts, "MIXED_FB", 0, 1)
                _add(p.counts, "FB_WINDOW", 0, extra)
            p.banks = set()
            p.match = True
            p.batch_fallback = 0
            key = p.key()
            if key in kept:
                merge(kept[key], p)
            else:
                kept[key] = p
        if not kept and self.failed is None:
            self.failed = self.windows
        if kept:
            self.paths = list(kept.values())
        return bool(kept)

    def count_range(self, name):
        return (min(p.counts[name][0] for p in self.paths),
                max(p.counts[name][1] for p in self.paths))

    def states(self):
        return {(p.state, p.primary) for p in self.paths}


def merge(into, other):
    for name in into.counts:
        a, b = into.counts[name]
        c, d = other.counts[name]
        into.counts[name] = (min(a, c), max(b, d))


def classes_of(power_in, held, distance_in):
    """Possible classes from what is known: None means unknown."""
    if held is True:
        return [bank.HELD]
    out = []
    if held is None:
        out.append(bank.HELD)
    if power_in is False or distance_in is False:
        return out + [bank.OUT]
    if power_in is None or distance_in is None:
        return out + [bank.IN, bank.OUT]
    return out + [bank.IN]


# Hard decisions against the sent frames

def word_label(word):
    """Label of a slot from the signs of its six LLRs."""
    label = 0
    for k in range(dmap.SLOTS):
        if (word >> (6 * k + 5)) & 1:
            label |= 1 << k
    return label


def sent_labels(fmt, wave):
    """Data labels of every sent frame, [frames, data symbols]."""
    layout = fmt.layout()
    frames = len(wave["modes"])
    labels = np.asarray(wave["labels"][:frames * fmt.frame_len]).reshape(frames, fmt.frame_len)
    return labels[:, layout == waveform.TYPE_DATA].astype(np.int64)


def frame_errors(frames, sent, bits):
    """Bit errors of each received frame against the sent frame it matches best.

    Returns (sent index, errors, bits checked) per frame, matched in order from the
    first frame's best match.
    """
    out = []
    first = None
    for position, frame in enumerate(frames):
        labels = np.array([word_label(w) for w in frame["words"]], dtype=np.int64)
        keep = ~np.array(frame["erased"], dtype=bool)
        if len(labels) != sent.shape[1]:
            out.append((None, 0, 0))
            continue
        if first is None:
            diff = np.bitwise_xor(sent[:, keep], labels[keep]) & ((1 << bits) - 1)
            counts = [sum(bin(int(v)).count("1") for v in row) for row in diff]
            first = int(np.argmin(counts)) - position
        index = first + position
        if not 0 <= index < len(sent):
            out.append((None, 0, 0))
            continue
        diff = np.bitwise_xor(sent[index][keep], labels[keep]) & ((1 << bits) - 1)
        out.append((index, sum(bin(int(v)).count("1") for v in diff), bits * int(np.sum(keep))))
    return out


def hard_decisions(frames, sent, bits=5):
    """Wrong and checked label bits of the port frames after the first.

    The first frame after lock still carries the acquisition of the carrier loop.
    """
    errors = checked_bits = 0
    for position, (index, wrong, checked) in enumerate(frame_errors(frames, sent, bits)):
        if position:
            errors += wrong
            checked_bits += checked
    return errors, checked_bits


# Live capture runs

LIVE_SPS = 4.0
LIVE_FORMAT = dict(frame_len=512, uw_len=64, hdr_rep=3, pilot_len=16, pilot_spacing=128)
LIVE_FRAMES = 19
LIVE_IMAGE = (0x0001_0000, 0x0002_0000)


def live_capture(mode, ring, description):
    """Write the script, vectors and settings of a live capture run in one capture mode."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    started = time.time()
    lanes = args.lanes
    fmt = waveform.FrameFormat(**LIVE_FORMAT)
    setup = Setup(lanes, LIVE_SPS, fmt)
    length = capture.record_length(48 if mode == capture.MODE_INPUT else 16)

    # Reference-shaped network in bank 0, a linear one of another fit in bank 1
    print("gen: fitting the networks", flush=True)
    linear, train = fit_linear(setup, args.seed + 100)
    other, _ = fit_linear(setup, args.seed + 200)
    nets = {0: composite(linear), 1: other}
    write_memory(args.out, [(LIVE_IMAGE[0], nets[0]), (LIVE_IMAGE[1], nets[1])])

    # Frames of the four modulations by the header's mode
    modes = [n % 4 for n in range(LIVE_FRAMES)]
    channel = waveform.Channel(esn0_db=28.0, freq=1.0e-4, phase=0.4)
    wave = waveform.generate(fmt, modes, LIVE_SPS, 0.25, args.seed, channel=channel,
                             symbol_ppm=40.0, timing_offset=0.3)
    wave["period"] = LIVE_SPS / (1.0 + 40e-6)
    wave["timing_offset"] = 0.3
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), wave["adc_i"], wave["adc_q"],
                                lanes)
    power = window_power(setup, train)
    pwr_lo, pwr_hi = max(1, int(power / 16)), min(0xFFFF, int(power * 16))
    frame_clocks = fmt.frame_len * LIVE_SPS / lanes
    lead_clocks = wave["lead_symbols"] * LIVE_SPS / lanes
    print("gen: %d frames, %d ADC clocks, INT8 power %.0f per sample, range %d to %d"
          % (LIVE_FRAMES, clocks, power, pwr_lo, pwr_hi), flush=True)
    with open(os.path.join(args.out, "expected.txt"), "w") as handle:
        layout = fmt.layout()
        count = int(np.count_nonzero(layout == waveform.TYPE_DATA))
        for frame, frame_mode in enumerate(wave["modes"]):
            modulation = fmt.mode_table[int(frame_mode)]
            labels = wave["labels"][frame * fmt.frame_len:(frame + 1) * fmt.frame_len]
            handle.write("frame %d %d %d\n" % (frame_mode, count, waveform.MOD_BITS[modulation]))
            for label in labels[layout == waveform.TYPE_DATA]:
                handle.write("%x\n" % label)

    # Configure and load both banks
    s = Script()
    s.add("memory", "mem.hex")
    s.add("expected", "expected.txt")
    configure_chain(s, setup)
    s.say("SEQ group: quantization, power range, capture mode %d" % mode)
    s.seq("QSHIFT", setup.qshift)
    s.seq("PWR_LO", pwr_lo)
    s.seq("PWR_HI", pwr_hi)
    s.spad("CAP_BASE", ring[0])
    s.spad("CAP_SIZE", ring[1])
    s.spad("CAP_MODE", mode)
    s.commit(SEQ)
    s.expect(A_CST, 0, 0x000FFF00, "no_commit_refused")
    s.say("bank loads, bank 0 first while it is the invalid primary")
    s.add("load", "%x" % LIVE_IMAGE[0], 0, LOAD_OK)
    s.add("load", "%x" % LIVE_IMAGE[1], 1, LOAD_OK)
    s.expect(A_STATUS, 0x18, 0x38, "both_banks_valid")
    s.write(A_IRQ_STATUS, 0xFFFFFFFF)

    # Live run: swaps, a ring held full, a write error
    s.say("live run with capture of every window, mode %d" % mode)
    s.add("capture", "%x" % ring[0], "%x" % ring[1], "%x" % length)
    s.add("poll", 200)
    s.add("backpressure", 100, 512)
    s.add("memtiming", 12, 85, 85)
    s.add("play", "adc.hex")
    marks = {}

    def at_frame(frame, name):
        clock = int(lead_clocks + frame * frame_clocks)
        marks[name] = clock
        s.at(clock, name)

    at_frame(8, "swap_to_1")
    s.write(A_SEQ_CTL, 0x3)
    at_frame(10.5, "swap_to_0")
    s.write(A_SEQ_CTL, 0x2)
    at_frame(12.5, "ring_hold")
    s.add("capture_hold", 1)
    s.add("wait", int(1.8 * frame_clocks))
    s.read(A_CAP_PTR, "ptr_full")
    s.add("wait", int(0.3 * frame_clocks))
    s.read(A_CAP_PTR, "ptr_full_later")
    s.counters("ring_full")
    s.add("capture_hold", 0)
    at_frame(16, "write_error")
    s.add("error", "%x" % ring[0], "%x" % (ring[0] + ring[1] - 1), 2)
    s.add("wait", int(0.5 * frame_clocks))
    s.add("serve")
    s.read(A_CAP_PTR, "ptr_stopped")
    s.read(A_SPAD_STATUS, "status_stopped")
    s.read(A_IRQ_STATUS, "irq_stopped")
    s.counters("stopped")
    s.add("wait", int(0.5 * frame_clocks))
    s.read(A_CAP_PTR, "ptr_stopped_later")
    s.counters("stopped_later")
    s.add("clear_errors")
    s.add("drain", 20000)
    s.read(A_CAP_SEQ, "cap_seq_live")
    s.counters("live")

    # A commit clears the stop, the pointer and the sequence count
    s.say("SEQ commit after the write error")
    s.write(BASE_FSC + SEC_CTL, 1)
    s.add("wait_bit", "%04x" % A_SEQ_STATUS, 0, 1, 200000, "sequencer_idle")
    s.write(A_CAP_RD, 0)
    s.commit(SEQ)
    s.expect(A_SPAD_STATUS, 0, 1 << 12, "cap_stopped_cleared")
    s.expect(A_CAP_PTR, 0, 0xFFFFFFFF, "cap_ptr_cleared")
    s.expect(A_CAP_SEQ, 0, 0xFFFFFFFF, "cap_seq_cleared")
    s.save(os.path.join(args.out, "script.txt"))

    expected = {"lanes": lanes, "fmt": LIVE_FORMAT, "sps": LIVE_SPS, "nets": nets, "marks": marks,
                "ring": ring, "modes": modes, "sent": sent_labels(fmt, wave), "mode": mode}
    with open(os.path.join(args.out, "expected.pkl"), "wb") as handle:
        pickle.dump(expected, handle)
    print("gen: script of %d lines, generated in %.1f s" % (len(s.lines), time.time() - started))
    return 0



def check_live(chk, exp, trace, ring, lanes):
    what = "live ring"
    mode = exp["mode"]
    count = 48 if mode == capture.MODE_INPUT else 16
    records = parse_records(ring["raw"], count)
    print("check: live run, %d records of mode %d read from the ring" % (len(records), mode))
    if not records:
        chk.error("%s: no record read" % what)
        return
    gaps = check_sequence(chk, records, what, first=0)
    check_offsets(chk, ring, records, what)
    for record in records:
        if record.mode != mode:
            chk.error("%s: record %d has mode %d" % (what, record.sequence, record.mode))

    # Window numbering inside frames
    per_frame = exp["fmt"]["frame_len"] // 16
    for a, b in zip(records, records[1:]):
        step = b.sequence - a.sequence
        windows = (b.frame * per_frame + b.window) - (a.frame * per_frame + a.window)
        if windows != step:
            chk.error("%s: records %d and %d are %d windows apart by frame and index"
                      % (what, a.sequence, b.sequence, windows))

    # Banks follow the two swaps
    changes = [(a, b) for a, b in zip(records, records[1:]) if a.bank != b.bank]
    banks = [r.bank for r in records]
    print("check: live run, banks change %d times, %d windows on bank 1" % (len(changes),
                                                                           banks.count(1)))
    if records[0].bank != 0:
        chk.error("%s: the first window ran on bank %d" % (what, records[0].bank))
    if len(changes) != 2:
        chk.error("%s: the bank changed %d times, the two swaps change it twice" % (what,
                                                                                  len(changes)))

    # LLRs of every fully captured frame
    setup = Setup(lanes, exp["sps"], waveform.FrameFormat(**exp["fmt"]))
    model = LiveModel(setup, exp["nets"], lanes=lanes, mode=mode)
    frames, faults = llr_frames(trace, lanes)
    for fault in faults[:10]:
        chk.error("LLR stream: " + fault)
    compared = compare_live(chk, model, records, frames, "live run")
    if compared < 1000:
        chk.error("%s: only %d LLR slots compared" % (what, compared))

    # Hard decisions of every frame against the sent bits
    errors, bits = hard_decisions(frames, exp["sent"])
    print("check: live run, %d frames on the LLR port, %d of %d label bits differ from the sent "
          "labels" % (len(frames), errors, bits))
    if bits == 0 or errors > 1e-3 * bits:
        chk.error("%s: %d of %d hard-decision bits wrong" % (what, errors, bits))

    # The ring held at one read pointer fills up to the record that would reach it
    holds = [h for h in trace["holds"] if h[1] == 1 and h[0] > ring["start"]]
    if holds:
        read = holds[0][2]
        model_ring = capture.Ring(ring["size"], ring["length"])
        model_ring.position = read
        placed = 0
        while model_ring.offer(read)[1] is not None:
            placed += 1
        full = one(trace, "ptr_full")
        later = one(trace, "ptr_full_later")
        print("check: ring held at CAP_RD %d: CAP_PTR %d then %d, expected %d after %d records"
              % (read, full, later, model_ring.position, placed))
        chk.expect(full, model_ring.position, "CAP_PTR of the full ring")
        chk.expect(later, model_ring.position, "CAP_PTR of the full ring later")
        if trace["counters"]["ring_full"]["CAP_DROP"] == 0:
            chk.error("%s: no record dropped while the ring was full" % what)

    # A write error stops capture until the next commit
    status = one(trace, "status_stopped")
    if not (status >> 12) & 1:
        chk.error("CAP_STOPPED not set after the write error")
    if not (one(trace, "irq_stopped") >> IRQ["CAP_ERR"]) & 1:
        chk.error("CAP_ERR interrupt not raised")
    chk.expect(one(trace, "ptr_stopped_later"), one(trace, "ptr_stopped"),
               "CAP_PTR while stopped")
    errors = trace["counters"]["stopped"]["CAP_ERR"]
    if not 1 <= errors <= 2 * 4:
        chk.error("CAP_ERR counted %d write errors" % errors)
    chk.expect(delta(trace, "stopped_later", "stopped", "CAP_WRITTEN"), 0,
               "CAP_WRITTEN while stopped")
    if delta(trace, "stopped_later", "stopped", "CAP_DROP") == 0:
        chk.error("no record dropped while capture was stopped")

    # Every write burst is a record, or one of its two parts at a 4 KB boundary
    for clock, ident, address, length in trace["bursts"]:
        beats = length + 1
        start = capture.record_bursts(address, ring["length"])[0]
        rest = capture.record_bursts(address - (ring["length"] - 16 * beats), ring["length"])
        inside = 0 <= address - ring["base"] < ring["size"]
        if not inside or ((address, beats) != start and (address, beats) not in rest[1:]):
            chk.error("%s: write burst at 0x%08x of %d beats is no record or record part"
                      % (what, address, beats))

    counts = trace["counters"]["live"]
    chk.expect(counts["CAP_WRITTEN"], len(records), "CAP_WRITTEN of the live run")

    # Every window offered is written, dropped or refused by an error response (one burst each)
    offered = one(trace, "cap_seq_live")
    chk.expect(counts["CAP_WRITTEN"] + counts["CAP_DROP"] + counts["CAP_ERR"], offered,
               "CAP_WRITTEN + CAP_DROP + CAP_ERR against CAP_SEQ")
    if records and offered <= records[-1].sequence:
        chk.error("%s: CAP_SEQ %d, but record %d was read" % (what, offered, records[-1].sequence))
    chk.expect(counts["OVERFLOW_SEG"], 0, "OVERFLOW_SEG of the live run")
    chk.expect(counts["FB_WINDOW"], 0, "FB_WINDOW of the live run")
    chk.expect(counts["SWAP_REFUSED"], 0, "SWAP_REFUSED of the live run")
    print("check: live run, %d gaps in the sequence, CAP_DROP %d, CAP_ERR %d, CAP_WRITTEN %d"
          % (gaps, counts["CAP_DROP"], counts["CAP_ERR"], counts["CAP_WRITTEN"]))


def check_live_capture(description):
    """Check a live capture run from its trace, return the exit code."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    with open(os.path.join(args.out, "expected.pkl"), "rb") as handle:
        exp = pickle.load(handle)
    trace = read_trace(os.path.join(args.out, "trace.txt"))
    chk = Checker()
    if trace["end"] is None:
        chk.error("the trace has no end mark")
    rings = split_rings(trace)
    if len(rings) != 1:
        chk.error("%d rings read, expected 1" % len(rings))
        return chk.finish("capture")
    check_live(chk, exp, trace, rings[0], args.lanes)
    print("check: %d write bursts, every one on ID 1 inside a 4 KB page" % len(trace["bursts"]))
    return chk.finish("capture")



# Page change runs

PAGE_FRAMES = 22
PAGE_SWITCH = 12
PAGE_IMAGE = (0x0001_0000, 0x0002_0000)
PAGE_SEED = 7

# Rings of about unit mean energy with other ratios and phases than at reset
PAGE_RINGS = {
    "QPSK_RAD": 124, "QPSK_PHASE": 30, "8PSK_RAD": 132, "8PSK_PHASE": 12,
    "16APSK_RAD1": 46, "16APSK_PHASE1": 0, "16APSK_RAD2": 145, "16APSK_PHASE2": 16,
    "32APSK_RAD1": 35, "32APSK_PHASE1": 12, "32APSK_RAD2": 92, "32APSK_PHASE2": 4,
    "32APSK_RAD3": 162, "32APSK_PHASE3": 6,
}


def mode_word(table):
    word = 0
    for mode, modulation in enumerate(table):
        word |= int(modulation) << (2 * mode)
    return word


def page_set(seed):
    """Pages A, B and C of a page change run.

    A and B differ in mode table, rings, labels and LLR scale. C is B with another LLR scale,
    so frames sent for B decode on either and only the LLR values tell the two apart.
    """
    rng = np.random.default_rng(seed)
    reset = dmap.page_from_words(dmap.CFG_RESET)

    # Draw the labels of every modulation as a permutation of the points
    def labelled(page):
        for modulation in range(4):
            order = rng.permutation(dmap.MOD_POINTS[modulation])
            page = dmap.set_labels(page, modulation, [int(v) for v in order])
        return page

    page_a = dmap.set_field(reset, "MODE_MOD", mode_word([1, 2, 3, 0] * 4))
    page_a = dmap.set_field(labelled(page_a), "LLR_SCALE", 40)
    page_b = dmap.set_field(reset, "MODE_MOD", mode_word([3, 0, 1, 2] * 4))
    for name, value in PAGE_RINGS.items():
        page_b = dmap.set_field(page_b, name, value)
    page_b = dmap.set_field(labelled(page_b), "LLR_SCALE", 16)
    page_c = dmap.set_field(page_b, "LLR_SCALE", 6)
    return {"A": page_a, "B": page_b, "C": page_c}


def page_waveform(fmt, plan, sps, beta, seed, channel, lead_symbols=64, **shaping):
    """Frames of their own mode and constellation, [(mode, points by label)], to ADC codes."""
    rng = np.random.default_rng(seed)
    layout = fmt.layout()
    data = layout == waveform.TYPE_DATA
    header_end = fmt.uw_len + 4 * fmt.hdr_rep
    symbols = []
    labels = []
    for mode, points in plan:
        frame = np.zeros(fmt.frame_len, dtype=complex)
        frame_labels = np.full(fmt.frame_len, -1, dtype=np.int16)
        frame[:fmt.uw_len] = fmt.uw_symbols()
        frame[fmt.uw_len:header_end] = fmt.header_symbols(mode)
        frame[layout == waveform.TYPE_PILOT] = 1.0
        drawn = rng.integers(0, len(points), size=int(np.count_nonzero(data)))
        frame[data] = points[drawn]
        frame_labels[data] = drawn
        symbols.append(frame)
        labels.append(frame_labels)
    lead = np.exp(1j * np.pi / 4) * (1 - 2 * rng.integers(0, 2, lead_symbols))
    sent = np.concatenate([lead] + symbols)
    x = waveform.shape(sent, sps, beta, int(np.ceil(len(sent) * sps)), **shaping)
    adc_i, adc_q, events = waveform.apply_channel(x, sps, channel, rng)
    return {"symbols": np.concatenate(symbols), "labels": np.concatenate(labels),
            "modes": np.array([mode for mode, _ in plan]), "adc_i": adc_i, "adc_q": adc_q,
            "events": events, "lead_symbols": lead_symbols}


def write_page(script, page):
    for index in range(dmap.CFG_WORDS):
        script.write(BASE_DMAP + 4 * index, (page >> (32 * index)) & 0xFFFFFFFF)


def fsc_latency(lanes):
    """Clocks from an ADC group to the frame unit's input, the lower bound the units state.

    Front end 12, filter 510 (small) or 174 (large) plus its 64-sample centre tap, the front
    end's 32-sample guard delay and timing recovery 15.
    """
    filter_clocks = 510 if lanes == 1 else 174
    return 12 + filter_clocks + (fe.config()["GUARD_PRE"] + chain.MF_DELAY) // lanes + 15


def page_capture(ring, description):
    """Write the script, vectors and settings of a page change run with output capture."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    started = time.time()
    lanes = args.lanes
    fmt = waveform.FrameFormat(**LIVE_FORMAT)
    setup = Setup(lanes, LIVE_SPS, fmt)
    pages = page_set(PAGE_SEED)
    setup.page = pages["A"]
    mode = capture.MODE_OUTPUT
    length = capture.record_length(16)

    # Reference-shaped network in bank 0, a linear one of another fit in bank 1
    print("gen: fitting the networks", flush=True)
    linear, train = fit_linear(setup, args.seed + 100)
    other, _ = fit_linear(setup, args.seed + 200)
    nets = {0: composite(linear), 1: other}
    write_memory(args.out, [(PAGE_IMAGE[0], nets[0]), (PAGE_IMAGE[1], nets[1])])

    # Frames for page A up to the switch and for page B after it
    modes = [n % 4 for n in range(PAGE_FRAMES)]
    plan = []
    sent_pages = []
    for frame, frame_mode in enumerate(modes):
        name = "A" if frame < PAGE_SWITCH else "B"
        page = pages[name]
        modulation = dmap.modulation_of_mode(page, frame_mode)
        plan.append((frame_mode, waveform.constellation(modulation, page)))
        sent_pages.append(name)
    channel = waveform.Channel(esn0_db=28.0, freq=1.0e-4, phase=0.4)
    wave = page_waveform(fmt, plan, LIVE_SPS, 0.25, args.seed, channel, symbol_ppm=40.0,
                         timing_offset=0.3)
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), wave["adc_i"], wave["adc_q"],
                                lanes)
    power = window_power(setup, train)
    pwr_lo, pwr_hi = max(1, int(power / 16)), min(0xFFFF, int(power * 16))
    frame_clocks = fmt.frame_len * LIVE_SPS / (1.0 + 40e-6) / lanes
    lead_clocks = (wave["lead_symbols"] + 0.3) * LIVE_SPS / (1.0 + 40e-6) / lanes
    print("gen: %d frames, %d ADC clocks, page B from frame %d" % (PAGE_FRAMES, clocks,
                                                                   PAGE_SWITCH), flush=True)
    layout = fmt.layout()
    count = int(np.count_nonzero(layout == waveform.TYPE_DATA))
    with open(os.path.join(args.out, "expected.txt"), "w") as handle:
        for frame, frame_mode in enumerate(modes):
            modulation = dmap.modulation_of_mode(pages[sent_pages[frame]], frame_mode)
            labels = wave["labels"][frame * fmt.frame_len:(frame + 1) * fmt.frame_len]
            handle.write("frame %d %d %d\n" % (frame_mode, count, waveform.MOD_BITS[modulation]))
            for label in labels[layout == waveform.TYPE_DATA]:
                handle.write("%x\n" % label)

    # Configure page A and load both banks
    s = Script()
    s.add("memory", "mem.hex")
    s.add("expected", "expected.txt")
    configure_chain(s, setup)
    s.say("SEQ group: quantization, power range, output capture")
    s.seq("QSHIFT", setup.qshift)
    s.seq("PWR_LO", pwr_lo)
    s.seq("PWR_HI", pwr_hi)
    s.spad("CAP_BASE", ring[0])
    s.spad("CAP_SIZE", ring[1])
    s.spad("CAP_MODE", mode)
    s.commit(SEQ)
    s.expect(A_CST, 0, 0x000FFF00, "no_commit_refused")
    s.add("load", "%x" % PAGE_IMAGE[0], 0, LOAD_OK)
    s.add("load", "%x" % PAGE_IMAGE[1], 1, LOAD_OK)
    s.expect(A_STATUS, 0x18, 0x38, "both_banks_valid")
    s.write(A_IRQ_STATUS, 0xFFFFFFFF)
    s.read(A_STATUS, "status_page_a")

    # Live run under backpressure, page B committed as frame PAGE_SWITCH enters
    s.add("capture", "%x" % ring[0], "%x" % ring[1], "%x" % length)
    s.add("poll", 200)
    s.add("backpressure", 100, 512)
    s.add("memtiming", 12, 85, 85)
    s.add("play", "adc.hex")
    marks = {}

    def at_frame(frame, name):
        clock = int(lead_clocks + frame * frame_clocks)
        marks[name] = clock
        s.at(clock, name)

    at_frame(PAGE_SWITCH - 1.5, "page_b_written")
    write_page(s, pages["B"])
    at_frame(PAGE_SWITCH, "commit_b")
    s.commit(FRAME)
    s.read(A_CST, "cst_b")
    s.read(A_STATUS, "status_page_b")

    # Page C overwrites the page of the frames still in flight, so it waits with BUSY set
    s.say("page C requested while page A frames are in flight, LLR port held")
    write_page(s, pages["C"])
    s.add("hold", int(0.5 * frame_clocks))
    s.write(A_COMMIT, FRAME)
    s.add("wait", 24)
    s.read(A_CST, "cst_c_pending")
    s.read(A_IRQ_STATUS, "irq_c_pending")
    s.add("drain", 20000)

    # Drop lock so the sequencer flushes the last frame, which the ADC file cuts short
    s.write(BASE_FSC + SEC_CTL, 1)
    s.add("wait_bit", "%04x" % A_SEQ_STATUS, 0, 1, 200000, "sequencer_idle")
    s.add("wait", 2000)
    s.read(A_CST, "cst_c_done")
    s.read(A_STATUS, "status_page_c")
    s.counters("live")
    s.save(os.path.join(args.out, "script.txt"))

    expected = {"lanes": lanes, "fmt": LIVE_FORMAT, "sps": LIVE_SPS, "nets": nets, "marks": marks,
                "ring": ring, "modes": modes, "sent": sent_labels(fmt, wave), "mode": mode,
                "pages": pages, "sent_pages": sent_pages, "frame_clocks": frame_clocks,
                "lead_clocks": lead_clocks}
    with open(os.path.join(args.out, "expected.pkl"), "wb") as handle:
        pickle.dump(expected, handle)
    print("gen: script of %d lines, generated in %.1f s" % (len(s.lines), time.time() - started))
    return 0


def frame_pages(chk, model, records, frames, pages, what):
    """Page of every port frame whose windows were all captured, by bit-exact LLRs.

    Returns one (page names that match, slots compared) per port frame, with no names for a
    frame whose windows were not all captured. The noise estimate runs on in every case.
    """
    groups = group_frames(records)
    per_frame = len(model.layout) // model.step
    out = []
    for index in range(min(len(groups), len(frames))):
        number, group = groups[index]
        frame = frames[index]
        whole = [r.window for r in group] == list(range(per_frame))
        names = []
        compared = 0
        after = None
        for name, page in pages.items():
            noise = model.noise
            model.noise = copy.deepcopy(noise)
            modulation = dmap.modulation_of_mode(page, frame["mode"])
            results = []
            for record in group:
                first = index == 0 and record.window == 0
                symbols = model.window_symbols(record, modulation, first)
                results += model.demap_window(symbols, record.bank, modulation, page)
            trial, model.noise = model.noise, noise
            after = after or trial
            if not whole or len(results) != len(frame["words"]):
                continue
            used = [(want, got) for (want, erased, valid), got, got_erased
                    in zip(results, frame["words"], frame["erased"])
                    if valid and erased == got_erased and not erased]
            flags = all(erased == got_erased for (_, erased, _), got_erased
                        in zip(results, frame["erased"]))
            if flags and used and all(want == got for want, got in used):
                names.append(name)
                compared = len(used)
                after = trial
        model.noise = after
        out.append((names, compared) if whole else ([], 0))
        if whole and not names:
            chk.error("%s: port frame %d (record frame %d, mode %d) matches no page bit for bit"
                      % (what, index, number, frame["mode"]))
    return out


def check_page_capture(description):
    """Check a page change run from its trace, return the exit code."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    lanes = args.lanes
    with open(os.path.join(args.out, "expected.pkl"), "rb") as handle:
        exp = pickle.load(handle)
    trace = read_trace(os.path.join(args.out, "trace.txt"))
    chk = Checker()
    if trace["end"] is None:
        chk.error("the trace has no end mark")
    rings = split_rings(trace)
    if len(rings) != 1:
        chk.error("%d rings read, expected 1" % len(rings))
        return chk.finish("page change")
    ring = rings[0]
    pages = exp["pages"]
    what = "page run"

    # Records of every window
    records = parse_records(ring["raw"], 16)
    print("check: %d output records read from the ring" % len(records), flush=True)
    gaps = check_sequence(chk, records, what, first=0)
    check_offsets(chk, ring, records, what)

    # Page of every port frame from its LLRs
    setup = Setup(lanes, exp["sps"], waveform.FrameFormat(**exp["fmt"]))
    setup.page = pages["A"]
    model = LiveModel(setup, exp["nets"], lanes=lanes, mode=exp["mode"])
    frames, faults = llr_frames(trace, lanes)
    for fault in faults[:10]:
        chk.error("LLR stream: " + fault)
    found = frame_pages(chk, model, records, frames, pages, what)
    sent = [index for index, _, _ in frame_errors(frames, exp["sent"], 5)]
    switch = PAGE_SWITCH
    rows = []
    for position, (names, compared) in enumerate(found):
        index = sent[position]
        if index is None:
            chk.error("%s: port frame %d matches no sent frame" % (what, position))
            continue
        rows.append((index, names, compared, frames[position]))
        print("check: port frame %d, sent frame %d, mode %d, pages %s, %d LLR slots"
              % (position, index, frames[position]["mode"], "".join(names) or "-", compared))

    # The commit of C applies at the first frame start after the last frame of A has left
    latest = max((frame["end_adc"] for index, _, _, frame in rows if index < switch), default=None)
    requested = trace["read_adc"].get("cst_c_pending")
    if latest is None or requested is None:
        chk.error("%s: no frame of A or no request of C to time the change" % what)
        return chk.finish("page change")
    drained = max(latest + 1, requested)
    low = fsc_latency(lanes)
    high = low + 48
    start = [exp["lead_clocks"] + f * exp["frame_clocks"] for f in range(len(exp["sent"]))]
    earliest = min([f for f in range(len(start)) if start[f] + high > drained] + [len(start)])
    last_start = min([f for f in range(len(start)) if start[f] + low > drained] + [len(start)])
    print("check: page A drained at ADC clock %d, C requested at %d, C expected from frame %d "
          "to %d" % (latest + 1, requested, earliest, last_start))
    if latest + 1 <= exp["marks"]["commit_b"]:
        chk.error("%s: page A had drained before B was committed" % what)

    # Frames decode on A before the switch, then on B, then on C from the frame above on
    # B and C differ only in LLR_SCALE, so a frame whose LLRs all saturate matches both.
    only_b = [index for index, names, _, _ in rows if names == ["B"]]
    only_c = [index for index, names, _, _ in rows if names == ["C"]]
    for index, names, compared, _ in rows:
        if not names:
            continue
        if index < switch:
            allowed = [["A"]]
        elif index < earliest:
            allowed = [["B"], ["B", "C"]]
        elif index >= last_start:
            allowed = [["C"], ["B", "C"]]
        else:
            allowed = [["B"], ["C"], ["B", "C"]]
        if names not in allowed:
            chk.error("%s: sent frame %d matched pages %s" % (what, index, "".join(names)))
    if only_b and only_c and max(only_b) > min(only_c):
        chk.error("%s: frame %d on page B after frame %d on page C" % (what, max(only_b),
                                                                       min(only_c)))
    if not [r for r in rows if r[0] == switch and "B" in r[1]]:
        chk.error("%s: frame %d, the first sent for page B, was not compared on B" % (what,
                                                                                    switch))
    if not only_c:
        chk.error("%s: no frame told page C from page B" % what)

    # Every modulation compared bit for bit on the reset rings and on the new rings
    for label, names in (("A", ("A",)), ("B and C", ("B", "C"))):
        covered = set()
        slots = 0
        for _, found_names, compared, frame in rows:
            if any(n in found_names for n in names):
                covered.add(dmap.modulation_of_mode(pages[found_names[0]], frame["mode"]))
                slots += compared
        print("check: page %s: %d LLR slots bit-exact, modulations %s" % (label, slots,
                                                                         sorted(covered)))
        if covered != {0, 1, 2, 3}:
            chk.error("%s: page %s compared on modulations %s only" % (what, label,
                                                                        sorted(covered)))

    # Commit status, page flips and counters
    cst = one(trace, "cst_c_pending")
    if not (cst & FRAME and cst & (1 << 3)):
        chk.error("COMMIT_STATUS 0x%08x after the request of C: FRAME not pending with BUSY" % cst)
    for name in ("cst_b", "cst_c_done"):
        value = one(trace, name)
        if value & 0x000FFF0F:
            chk.error("COMMIT_STATUS 0x%08x at %s: pending or refused" % (value, name))
    flips = [(one(trace, name) >> 6) & 1 for name in ("status_page_a", "status_page_b",
                                                      "status_page_c")]
    if flips[0] == flips[1] or flips[1] == flips[2]:
        chk.error("FRAME_PAGE reads %s after the commits of A, B and C" % flips)
    if one(trace, "irq_c_pending") & (1 << IRQ["CMT_ERR"]):
        chk.error("commit-error interrupt raised")
    counts = trace["counters"]["live"]
    for name in ("OVERFLOW_SEG", "FRAME_DROP", "FB_WINDOW"):
        chk.expect(counts[name], 0, "%s of the page run" % name)

    # Hard decisions on the constellation each frame was sent with
    errors, bits = hard_decisions(frames, exp["sent"])
    print("check: %d frames on the LLR port, %d of %d label bits differ from the sent labels, "
          "%d gaps in the record sequence" % (len(frames), errors, bits, gaps))
    if bits == 0 or errors > 1e-3 * bits:
        chk.error("%s: %d of %d hard-decision bits wrong" % (what, errors, bits))
    return chk.finish("page change")
