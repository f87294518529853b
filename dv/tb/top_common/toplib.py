"""Scripts, configuration and LLR trace checks for the top-level script tests"""

import argparse
import dataclasses
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from pkd_model import chain, dmap, fe, network, waveform  # noqa: E402
from pkd_model import fsc as frame_model  # noqa: E402
from pkd_model import str as timing_model  # noqa: E402

# Block bases and sections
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
A_STATUS = 0x001C
GROUP_FRONT = 1
GROUP_FRAME = 2
GROUP_SEQ = 4

STATUS_TIMING_LOCK = 1 << 0
STATUS_FRAME_LOCK = 1 << 1

COUNTERS = ("FRAME_LOCK", "FRAME_LOST", "TIMING_SKIP", "TIMING_INSERT", "CYCLE_SLIP",
            "ERASED_SYM", "FB_WINDOW", "FB_ENTRY", "OVERFLOW_SEG", "CAP_DROP", "UW_UNCONFIRMED",
            "CLIP", "IMPULSE", "DROPOUT", "FRAME_OUT", "MIXED_FB", "FB_REDIRECT", "LOAD_DONE",
            "LOAD_ERR", "LOAD_REFUSED", "NO_BANK", "CAP_WRITTEN", "CAP_ERR", "SRC_ERR",
            "SWAP_REFUSED", "FRAME_DROP", "AGC_RELEARN")

IMAGE_BASE = 0x0001_0000
LOAD_OK = 1
SLOT_W = 36
LLR_W = 6
ADC_RATE = 1.28e9


def parse_args(description):
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    return parser.parse_args()


def fail(reason):
    print("TEST FAILED: %s" % reason, flush=True)
    return 1


def symbol_rate(sps, lanes):
    """Symbol rate in Mbaud of a build at the given samples per symbol."""
    return 320.0 * lanes / sps


# Script for the player bench

class Script:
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

    def expect(self, addr, value, mask, what):
        self.add("expect", "%04x" % addr, "%08x" % value, "%08x" % mask, what)

    def read(self, addr):
        self.add("read", "%04x" % addr)

    def commit(self, groups):
        self.add("commit", "%x" % groups)

    def say(self, text):
        self.add("say", text)

    def save(self, path):
        with open(path, "w") as handle:
            handle.write("\n".join(self.lines + ["done"]) + "\n")


@dataclasses.dataclass
class Setup:
    """Settings of one top-level run."""
    lanes: int
    sps: float
    beta: float
    fmt: waveform.FrameFormat
    qshift: int = 7
    ki_shift: int = 21
    lock_on: int = None
    lock_off: int = None
    fe_fields: dict = dataclasses.field(default_factory=dict)
    fsc_fields: dict = dataclasses.field(default_factory=dict)
    page: int = None

    def chain_config(self):
        return chain.ChainConfig(lanes=self.lanes, sps=self.sps, beta=self.beta, fmt=self.fmt,
                                 qshift=self.qshift)

    def demap_page(self):
        if self.page is not None:
            return self.page
        page = dmap.page_from_words(dmap.CFG_RESET)
        return dmap.set_field(page, "MODE_MOD", mode_word(self.fmt))


def mode_word(fmt):
    word = 0
    for mode, modulation in enumerate(fmt.mode_table):
        word |= int(modulation) << (2 * mode)
    return word


def configure(script, setup):
    """Commit the three groups and load the same image into both banks."""
    fmt = setup.fmt

    # Commit timing, front end and filter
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
    script.commit(GROUP_FRONT)
    script.expect(BASE_MF + SEC_STAT, 0x1, 0x5, "filter_page")

    # Commit the frame layout and demapper page
    script.say("FRAME group: frame layout, demapper page")
    fields = dict(UW_PAT0=fmt.uw_pattern & 0xFFFFFFFF, UW_PAT1=(fmt.uw_pattern >> 32) & 0xFFFFFFFF,
                  UW_LEN=fmt.uw_len, HDR_REP=fmt.hdr_rep, FRAME_LEN=fmt.frame_len,
                  PILOT_LEN=fmt.pilot_len, PILOT_SPACING=fmt.pilot_spacing,
                  NVAR_SHIFT=setup.qshift)
    fields.update(setup.fsc_fields)
    for name, value in fields.items():
        lsb, width = frame_model.FIELDS[name]
        script.field(BASE_FSC + 4 * (lsb // 32), lsb % 32, width, value)
    reset_page = dmap.page_from_words(dmap.CFG_RESET)
    page = setup.demap_page()
    for name, (lsb, width) in dmap.FIELDS.items():
        if dmap.field(page, name) != dmap.field(reset_page, name):
            script.field(BASE_DMAP + 4 * (lsb // 32), lsb % 32, width, dmap.field(page, name))
    script.commit(GROUP_FRAME)

    # Commit quantization and load both banks
    script.say("SEQ group: quantization shift")
    script.field(BASE_SEQ + 0x000, 0, 4, setup.qshift)
    script.commit(GROUP_SEQ)
    script.expect(A_CST, 0, 0x000FFF00, "no_commit_refused")
    script.say("bank loads")
    script.add("load", "%x" % IMAGE_BASE, 1, LOAD_OK)
    script.write(BASE_SEQ + SEC_CTL, 0x3)
    script.add("load", "%x" % IMAGE_BASE, 0, LOAD_OK)
    script.expect(A_STATUS, 0x18, 0x38, "both_banks_valid")


def write_image(out, net):
    """Memory file with the bank image at IMAGE_BASE."""
    beats = network.image(net)
    path = os.path.join(out, "mem.hex")
    if os.path.exists(path):
        os.remove(path)
    network.write_memfile(path, beats, IMAGE_BASE)
    return beats


def sent_labels(fmt, wave):
    """Data labels of every sent frame, [frames, data symbols]."""
    layout = fmt.layout()
    frames = len(wave["modes"])
    labels = wave["labels"][:frames * fmt.frame_len].reshape(frames, fmt.frame_len)
    return labels[:, layout == waveform.TYPE_DATA].astype(np.int64)


def on_time_pilot_amplitude(wave, setup, first_frame=2):
    """Mean INT8 amplitude of the on-time pilots that the chain model gives after its loops settle."""
    result = chain.run(wave, setup.chain_config())
    fmt = setup.fmt
    layout = fmt.layout()
    frames = len(wave["modes"])
    on_time = result["t2_int8"][0::2][:frames * fmt.frame_len].reshape(frames, fmt.frame_len)
    pilots = on_time[first_frame:-1][:, layout == waveform.TYPE_PILOT]
    return float(np.mean(np.abs(pilots)))


# Trace of the player bench

def read_trace(path):
    trace = {"beats": [], "polls": [], "reads": [], "counters": {}, "end": None, "play": None}
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if not parts:
                continue
            kind = parts[0]
            if kind == "B":
                trace["beats"].append((int(parts[1]), int(parts[2]), int(parts[3], 16),
                                       int(parts[4], 16), int(parts[5])))
            elif kind == "S":
                trace["polls"].append((int(parts[1]), int(parts[2]), int(parts[3], 16),
                                       int(parts[4])) + tuple(int(v, 16) for v in parts[5:]))
            elif kind == "R":
                trace["reads"].append((int(parts[1]), int(parts[2]), int(parts[3], 16),
                                       int(parts[4], 16)))
            elif kind == "K":
                trace["counters"][COUNTERS[int(parts[1])]] = int(parts[2])
            elif kind == "P":
                trace["play"] = int(parts[1])
            elif kind == "E":
                trace["end"] = (int(parts[1]), int(parts[2]), int(parts[3]))
            else:
                raise ValueError("unparsed trace line: %s" % line.strip())
    return trace


def frames_from_beats(beats, lanes):
    """Received frames with labels, erasure flags and protocol faults found on the way."""
    start_bit = 1 << (2 * lanes)
    frames = []
    faults = []
    current = None
    for clock, adc_clock, user, data, last in beats:
        if user & start_bit:
            if current is not None:
                faults.append("frame start at clock %d inside the frame started at clock %d"
                              % (clock, current["clock"]))
            current = dict(clock=clock, adc=adc_clock, mode=(user >> (2 * lanes + 1)) & 0xF,
                           labels=[], erased=[], beats=0, end=None)
        if current is None:
            faults.append("beat at clock %d outside a frame" % clock)
            continue
        current["beats"] += 1
        for slot in range(lanes):
            word = (data >> (SLOT_W * slot)) & ((1 << SLOT_W) - 1)
            if not (user >> slot) & 1:
                if word or (user >> (lanes + slot)) & 1:
                    faults.append("empty slot %d at clock %d carries LLRs or a flag" % (slot, clock))
                continue
            erased = bool((user >> (lanes + slot)) & 1)
            if erased and word:
                faults.append("erased slot %d at clock %d has nonzero LLRs" % (slot, clock))
            label = 0
            for k in range(6):
                if (word >> (LLR_W * k + LLR_W - 1)) & 1:
                    label |= 1 << k
            current["labels"].append(label)
            current["erased"].append(erased)
        if last:
            current["end"] = clock
            current["end_adc"] = adc_clock
            current["labels"] = np.array(current["labels"], dtype=np.int64)
            current["erased"] = np.array(current["erased"], dtype=bool)
            frames.append(current)
            current = None
    return frames, faults


def identify(frames, expected, bits, min_symbols=16, max_ber=0.2):
    """Sent frame index of every received frame, or -1 when too few symbols decide it."""
    for frame in frames:
        frame["index"] = -1
        frame["errors"] = 0
        frame["checked"] = 0
        keep = ~frame["erased"]
        if len(frame["labels"]) != expected.shape[1] or np.count_nonzero(keep) < min_symbols:
            continue
        diff = np.bitwise_xor(expected[:, keep], frame["labels"][keep]) & ((1 << bits) - 1)
        counts = np.zeros(diff.shape[0], dtype=np.int64)
        for b in range(bits):
            counts += np.count_nonzero((diff >> b) & 1, axis=1)
        best = int(np.argmin(counts))
        checked = bits * int(np.count_nonzero(keep))
        if counts[best] <= max_ber * checked:
            frame["index"] = best
            frame["errors"] = int(counts[best])
            frame["checked"] = checked


def fill_indices(frames, polls):
    """Give an erased frame the index that an identified neighbour implies.

    A wholly erased frame follows the frame before it, because the flush that completes a frame
    after a loss of lock comes before any gap. Otherwise the nearest identified neighbour across no
    loss of lock is used. A frame with unerased symbols that match no sent frame keeps -1, because
    its LLRs are wrong.
    """
    for position, frame in enumerate(frames):
        if frame["index"] >= 0 or np.count_nonzero(~frame["erased"]) >= 16:
            continue
        for other in list(reversed(frames[:position])) + frames[position + 1:]:
            if other["index"] < 0:
                continue
            early, late = (other, frame) if frames.index(other) < position else (frame, other)
            if early is other and not frame["erased"].all() and lock_lost_between(
                    polls, early["end"], late["clock"]):
                continue
            if late is other and lock_lost_between(polls, early["end"], late["clock"]):
                continue
            frame["index"] = other["index"] + (position - frames.index(other))
            frame["inferred"] = True
            break


def lock_lost_between(polls, first_clock, last_clock):
    """True when a STATUS poll between two clocks saw frame lock low."""
    return any(first_clock <= poll[0] <= last_clock and not poll[2] & STATUS_FRAME_LOCK
               for poll in polls)


def symbol_sample(wave, absolute_symbol):
    """ADC sample index of an absolute symbol (lead included)."""
    return (absolute_symbol + wave["timing_offset"]) * wave["period"]


def affected_symbols(wave, fmt, start, length, reach):
    """Frame symbols (frame, position) whose matched-filter span touches ADC samples [start, start + length)."""
    lead = wave["lead_symbols"]
    first = int(np.floor((start - reach) / wave["period"] - wave["timing_offset"])) - lead
    last = int(np.ceil((start + length + reach) / wave["period"] - wave["timing_offset"])) - lead
    out = []
    for k in range(max(first, 0), last + 1):
        t = symbol_sample(wave, k + lead)
        if start - reach <= t < start + length + reach:
            out.append(divmod(k, fmt.frame_len))
    return out


def print_frames(frames):
    for number, frame in enumerate(frames):
        tag = "inferred" if frame.get("inferred") else ""
        print("  frame %2d at clock %7d: sent frame %2d %s, %d symbols, %d erased, %d of %d bits "
              "wrong" % (number, frame["clock"], frame["index"], tag, len(frame["labels"]),
                         int(np.count_nonzero(frame["erased"])), frame["errors"],
                         frame["checked"]), flush=True)


def check_order(frames, polls, failures):
    """Indices rise by one, and a gap needs a loss of frame lock."""
    for before, after in zip(frames, frames[1:]):
        if before["index"] < 0 or after["index"] < 0:
            continue
        step = after["index"] - before["index"]
        if step < 1:
            failures.append("sent frame %d received after sent frame %d" % (after["index"],
                                                                           before["index"]))
        elif step > 1 and not lock_lost_between(polls, before["end"], after["clock"]):
            failures.append("sent frames %d to %d missing without a loss of frame lock" % (
                before["index"] + 1, after["index"] - 1))


def check_stream_counters(counters, frames, failures, names=()):
    """FRAME_OUT and ERASED_SYM against the stream, and the named counters printed."""
    if len(counters) != len(COUNTERS):
        failures.append("the trace holds %d counters" % len(counters))
        return False
    erased = sum(int(np.count_nonzero(f["erased"])) for f in frames)
    shown = ("FRAME_LOCK", "FRAME_LOST", "FRAME_OUT", "ERASED_SYM") + tuple(names)
    print("counters: " + ", ".join("%s %d" % (name, counters[name]) for name in shown), flush=True)
    if counters["FRAME_OUT"] != len(frames):
        failures.append("FRAME_OUT %d, %d frames on the stream" % (counters["FRAME_OUT"],
                                                                   len(frames)))
    if counters["ERASED_SYM"] != erased:
        failures.append("ERASED_SYM %d, %d erased symbols on the stream" % (counters["ERASED_SYM"],
                                                                           erased))
    return True


def first_clean(received, start, stop, ber_limit):
    """First sent frame from start to stop - 1 that arrived with no erasure and few bit errors."""
    for index in range(start, stop):
        frame = received.get(index)
        if frame is None or np.any(frame["erased"]):
            continue
        if frame["errors"] <= ber_limit * max(frame["checked"], 1):
            return index
    return None


def lock_returns(polls, first_clock, last_clock):
    """Clock of the first STATUS poll in a range that saw frame lock low, and of the next that saw it
    back, each None when it did not happen."""
    lost = None
    for clock, _, value, *_ in polls:
        if clock < first_clock or clock > last_clock:
            continue
        if lost is None and not value & STATUS_FRAME_LOCK:
            lost = clock
        elif lost is not None and value & STATUS_FRAME_LOCK:
            return lost, clock
    return lost, None


def check_overflow(polls, total, failures, notes):
    """Overflow is tolerated only while frame lock is lost, where DR-7 keeps the frames whole.

    Each rise of OVERFLOW_SEG between two STATUS polls is listed with the frame lock seen at the
    earlier poll. A rise while frame lock was high fails.
    """
    rises = [(b[0], b[3] - a[3], bool(a[2] & STATUS_FRAME_LOCK)) for a, b in zip(polls, polls[1:])
             if b[3] > a[3]]
    for clock, count, locked in rises:
        text = "%d segments dropped by clock %d, frame lock %s" % (count, clock,
                                                                  "high" if locked else "lost")
        (failures if locked else notes).append("OVERFLOW_SEG: " + text)
    if sum(count for _, count, _ in rises) != total:
        failures.append("OVERFLOW_SEG %d, the polls saw %d" % (
            total, sum(count for _, count, _ in rises)))
