"""Scripts, configuration and LLR trace checks for the top-level script tests"""

import argparse
import dataclasses
import json
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
from caplib import (A_CST, A_STATUS, BASE_DMAP, BASE_FE, BASE_FSC, BASE_MF,  # noqa: E402,F401
                    BASE_SEQ, COUNTERS, LOAD_OK, SEC_CTL, SEC_STAT, Script, sent_labels)
from pkd_model import chain, dmap, fe, network, waveform  # noqa: E402,F401
from pkd_model import fsc as frame_model  # noqa: E402
from pkd_model import fsc as frame_model  # noqa: E402,F401

GROUP_FRONT = caplib.FRONT
GROUP_FRAME = caplib.FRAME
GROUP_SEQ = caplib.SEQ

STATUS_TIMING_LOCK = 1 << 0
STATUS_FRAME_LOCK = 1 << 1

IMAGE_BASE = 0x0001_0000


def parse_args(description):
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case")
    return parser.parse_args()


def fail(reason):
    print("TEST FAILED: %s" % reason, flush=True)
    return 1


def symbol_rate(sps, lanes):
    """Symbol rate in Mbaud of a build at the given samples per symbol."""
    return 320.0 * lanes / sps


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
    seq_fields: dict = dataclasses.field(default_factory=dict)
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
    return caplib.mode_word(fmt.mode_table)


def configure(script, setup, banks=2):
    """Commit the three groups and load the same image into both banks, or into bank 0 alone."""
    # Commit timing, front end and filter
    caplib.commit_front(script, setup)
    script.expect(BASE_MF + SEC_STAT, 0x1, 0x5, "filter_page")

    # Commit the frame layout and only the demapper fields that differ from reset
    caplib.write_frame_layout(script, setup, setup.fsc_fields)
    reset_page = dmap.page_from_words(dmap.CFG_RESET)
    page = setup.demap_page()
    for name, (lsb, width) in dmap.FIELDS.items():
        if dmap.field(page, name) != dmap.field(reset_page, name):
            script.field(BASE_DMAP + 4 * (lsb // 32), lsb % 32, width, dmap.field(page, name))
    script.commit(GROUP_FRAME)

    # Commit quantization and load both banks
    script.say("SEQ group: quantization shift")
    script.field(BASE_SEQ + 0x000, 0, 4, setup.qshift)
    for name, value in setup.seq_fields.items():
        script.seq(name, value)
    script.commit(GROUP_SEQ)
    script.expect(A_CST, 0, 0x000FFF00, "no_commit_refused")
    script.say("bank loads")
    if banks == 1:
        script.add("load", "%x" % IMAGE_BASE, 0, LOAD_OK)
        script.expect(A_STATUS, 0x08, 0x38, "bank0_valid")
        return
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
    """Player trace with the counters of the script's unnamed counters command.

    The frame that the idle flush completed at the end of the file leaves the trace, and its
    unerased symbols and its erased end are checked here against the sent frames of the run.
    """
    trace = caplib.read_trace(path)
    trace["counters"] = trace["counters"].get("", {})
    faults = check_flush_tails(trace, os.path.dirname(os.path.abspath(path)),
                               trace["counters"].get("OVERFLOW_SEG", 0))
    if faults:
        for fault in faults:
            print("check: ERROR " + fault, flush=True)
        print("TEST FAILED: %d checks of the frame completed by the idle flush failed" %
              len(faults), flush=True)
        raise SystemExit(1)
    return trace


# Checks of the frame that the idle flush completes

# Windows that the sequencer may still hold unassigned when the input stops, because a window is
# assigned a few windows after its samples arrive
ASSIGN_LAG_WINDOWS = 4
# Taps of the matched filter on each side of its centre, in filter input samples
FILTER_REACH = 64
FILTER_BLOCK = 128
# Samples the interpolator and the midpoint need beyond an on-time strobe
STROBE_REACH = 4


def flush_geometry(setup, lanes, adc_clocks):
    """Window geometry and the last symbol, counted from the start of the sent frames, that the
    samples played before the stop can deliver at most and at least."""
    cols = 16 if lanes == 4 else 4
    # A setup with its own window geometry gives the window lead as "lead", otherwise "lead" is
    # the count of symbols ahead of the first frame
    own = "k1" in setup
    geometry = dict(step=setup.get("step", 16), k1=setup.get("k1", 48),
                    lead=setup["lead"] if own else 8, batch=setup.get("batch", 0) or cols)
    samples = adc_clocks * lanes
    lead_symbols = 64 if own else setup.get("lead", 64)
    sent_symbols = setup["frames"] * setup["frame_len"]
    period = setup.get("period", samples / (lead_symbols + sent_symbols))
    offset = setup.get("timing_offset", 0.0)
    scale = 1 << setup.get("dec_stages", 0)
    held = (FILTER_BLOCK - 1 + FILTER_REACH + STROBE_REACH) * scale
    geometry["last_max"] = int(np.floor(samples / period - offset)) - lead_symbols
    geometry["last_min"] = int(np.floor((samples - held) / period - offset)) - lead_symbols - 1
    return geometry


def flush_bounds(geometry, frame_start, episode_start):
    """Frame positions between which the erased end of the flushed frame may start.

    Windows of issued first-layer jobs leave as computed and every other window is erased. A batch
    is issued only once it holds BATCH windows, and a window joins one only once its whole span has
    arrived, so the erased end starts at a batch boundary of the episode after the last issued
    window. Frames are a multiple of STEP long, and the episode starts at a frame start.
    """
    step, batch = geometry["step"], geometry["batch"]
    beyond = (geometry["k1"] - geometry["lead"]) // 2 - 1

    def issued(last, lag):
        complete = (last - episode_start - beyond) // step + 1 - lag
        end = max(complete, 0) // batch * batch * step + episode_start - frame_start
        return max(end, 0)

    return issued(geometry["last_min"], ASSIGN_LAG_WINDOWS), issued(geometry["last_max"], 0)


# Symbols that can pass after a pilot block before its verdict reaches the segment table
JUDGE_SYMBOLS = 64


def segment_bounds(layout, lanes, last_min, last_max):
    """Segment starts at which the carrier check of the data segments may begin the erased end.

    At the loss of lock the bound after the last judged one is failed, so the segment before it is
    erased from its start. That segment holds the last delivered symbol, or ends just before it when
    its closing pilot block was delivered but not yet judged. Returns the starts allowed, none when
    the check is off for the layout.
    """
    pilot = np.flatnonzero(layout == waveform.TYPE_PILOT)
    data = np.flatnonzero(layout == waveform.TYPE_DATA)
    if not len(pilot) or not len(data):
        return []
    pilot_len = int(np.argmax(np.diff(pilot) != 1)) + 1 if np.any(np.diff(pilot) != 1) else len(pilot)
    starts = [int(p) for p in data if p == data[0] or layout[p - 1] != waveform.TYPE_DATA]
    spacing = (starts[1] - starts[0] - pilot_len) if len(starts) > 1 else len(data)
    cfg = frame_model.Config(frame_len=len(layout), pilot_len=pilot_len, pilot_spacing=spacing)
    if not frame_model.segment_check_on(cfg, lanes):
        return []
    before = [s for s in starts if s <= last_min - pilot_len - JUDGE_SYMBOLS]
    low = before[-1] if before else starts[0]
    return [s for s in starts if low <= s <= max(last_max, low)]


def episode_start(body, tail, polls):
    """Sent frame index of the first frame of the lock episode that the flushed frame ends, the
    earliest of the frames in a row before it with no loss of frame lock between them."""
    start = tail["index"]
    following = tail
    for frame in reversed([f for f in body if f["end"] < tail["clock"]]):
        if frame["index"] != start - 1 or lock_lost_between(polls, frame["end"],
                                                            following["clock"]):
            break
        start = frame["index"]
        following = frame
    return start


def check_flush_tails(trace, folder, overflow=0, indices=None):
    """Compare every unerased symbol of each flushed frame with the sent frame, and check that its
    erased end starts where the flush rules of the sequencer allow.

    Segments dropped on overflow leave their windows erased, so in a run that counted overflow the
    erased end may start earlier than the flush rules place it, never later. A check that has
    matched the frames before it to their sent frames by other means gives their indices in order
    of the stream, which then replace those inferred here for frames with too few unerased symbols.
    """
    faults = []
    if not trace["tails"]:
        if trace["stops"]:
            print("check: no frame was open at the input stop, so the flush completed none",
                  flush=True)
        return faults
    for name in ("setup.json", "sent.npy"):
        if not os.path.exists(os.path.join(folder, name)):
            return ["the flushed frame cannot be compared, %s is missing" % name]
    with open(os.path.join(folder, "setup.json")) as handle:
        setup = json.load(handle)
    sent = np.load(os.path.join(folder, "sent.npy"))
    lanes = trace["stops"][0]["lanes"]
    bits = setup["bits"]
    mask = (1 << bits) - 1
    frame_len = setup["frame_len"]
    layout = np.asarray(setup.get("layout", []))
    if len(layout) != frame_len:
        return ["the flushed frame cannot be placed, setup.json holds no frame layout"]
    data = np.flatnonzero(layout == waveform.TYPE_DATA)

    # Identify the frames before it, and take their error rate as the run's own
    body, _ = frames_from_beats(trace["beats"], lanes)
    identify(body, sent, bits)
    fill_indices(body, trace["polls"])
    if indices is not None:
        if len(indices) != len(body):
            return ["the flushed frame cannot be placed, %d frame indices given for %d frames" % (
                len(indices), len(body))]
        for frame, index in zip(body, indices):
            frame["index"] = index
    checked = sum(f["checked"] for f in body)
    rate = sum(f["errors"] for f in body) / checked if checked else 0.0
    tails, tail_faults = frames_from_beats(trace["tails"], lanes)
    faults += tail_faults

    for tail, stop in zip(tails, trace["stops"][-len(tails):]):
        before = [f for f in body if f["end"] < tail["clock"]]
        index = before[-1]["index"] + 1 if before and before[-1]["index"] >= 0 else -1
        direct = dict(tail)
        identify([direct], sent, bits)
        if index < 0:
            index = direct["index"]
        elif direct["index"] >= 0 and direct["index"] != index:
            faults.append("flushed frame matches sent frame %d, but follows sent frame %d" % (
                direct["index"], index - 1))
        if index < 0 or index >= sent.shape[0]:
            faults.append("flushed frame at clock %d matches no sent frame" % tail["clock"])
            continue
        if len(tail["labels"]) != sent.shape[1]:
            faults.append("flushed frame at clock %d carries %d data symbols, sent frame %d has %d"
                          % (tail["clock"], len(tail["labels"]), index, sent.shape[1]))
            continue

        # Unerased hard decisions against the sent labels
        keep = ~tail["erased"]
        wrong = np.bitwise_xor(sent[index][keep], tail["labels"][keep]) & mask
        wrong_bits = sum(int(np.count_nonzero((wrong >> b) & 1)) for b in range(bits))
        tail_bits = bits * int(np.count_nonzero(keep))
        expected = rate * tail_bits
        allowed = int(np.floor(expected + 4.0 * np.sqrt(expected)))
        print("check: flushed frame is sent frame %d: %d unerased symbols, %d of %d bits wrong "
              "(at most %d at the run's own rate of %.2e)" % (
                  index, int(np.count_nonzero(keep)), wrong_bits, tail_bits, allowed, rate),
              flush=True)
        if wrong_bits > allowed:
            faults.append("flushed frame %d has %d of %d unerased bits wrong" % (
                index, wrong_bits, tail_bits))

        # Erased end against the symbols the played samples could deliver
        kept = int(np.count_nonzero(keep))
        first = int(data[kept]) if kept < len(data) else frame_len
        geometry = flush_geometry(setup, lanes, stop["adc"])
        first_frame = episode_start(body, dict(tail, index=index), trace["polls"])
        low, high = flush_bounds(geometry, index * frame_len, first_frame * frame_len)
        unit = geometry["batch"] * geometry["step"]
        phase = (index - first_frame) * frame_len % unit
        last_kept = int(data[kept - 1]) if kept else -1
        boundaries = [b for b in range(-phase, frame_len + 1, unit) if last_kept < b <= first]
        print("check: its erased end starts at frame position %d after %d, allowed at a batch "
              "boundary of an episode from sent frame %d, from %d to %d, delivered symbols end "
              "between %d and %d" % (first, last_kept, first_frame, low, high,
                                     geometry["last_min"] - index * frame_len,
                                     geometry["last_max"] - index * frame_len), flush=True)
        segments = segment_bounds(layout, lanes, geometry["last_min"] - index * frame_len,
                                  geometry["last_max"] - index * frame_len)
        if first in segments:
            print("check: the erased end starts at a data segment whose closing bound the loss of "
                  "lock left unjudged (segment starts allowed %s)" % segments, flush=True)
        elif not boundaries:
            faults.append("erased end of the flushed frame starts at frame position %d, inside "
                          "a batch of %d symbols" % (first, unit))
        elif overflow and first < low:
            print("check: the erased end starts before the flush rules place it, allowed because "
                  "%d overflow segments were counted" % overflow, flush=True)
        elif not any(low <= b <= high for b in boundaries):
            faults.append("erased end of the flushed frame starts at frame position %d, outside "
                          "the batch boundaries from %d to %d" % (first, low, high))
    return faults


def frames_from_beats(beats, lanes):
    """Received frames with labels, erasure flags and protocol faults found on the way."""
    frames, faults = caplib.llr_frames({"beats": beats}, lanes)
    for frame in frames:
        frame["labels"] = np.array([caplib.word_label(word) for word in frame["words"]],
                                   dtype=np.int64)
        frame["erased"] = np.array(frame["erased"], dtype=bool)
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


# Placement of every delivered symbol in the sent stream

# Symbol offsets tried when a frame is placed, the own position first so that it wins a tie
PLACE_OFFSETS = (0, -1, 1, -2, 2)
# Unerased symbols per block of the shift search, and the matches that mark a block as shifted
SHIFT_BLOCK = 16
SHIFT_MATCHES = 12


def sent_stream(sent):
    """Data labels of the sent frames as one stream, padded so that every placement reads in it."""
    pad = max(abs(offset) for offset in PLACE_OFFSETS)
    count = sent.shape[1]
    filler = np.full(pad + 2 * count, -1, dtype=np.int64)
    return np.concatenate([filler[:pad], sent.reshape(-1).astype(np.int64), filler]), pad


def symbol_matches(frame, stream, pad, count, index, offset, bits):
    """Matches of the frame's unerased symbols with sent frame index read at a symbol offset."""
    keep = np.flatnonzero(~frame["erased"])
    at = np.minimum(pad + index * count + offset + keep, len(stream) - 1)
    refs = stream[at]
    return keep, (refs >= 0) & (((refs ^ frame["labels"][keep]) & ((1 << bits) - 1)) == 0)


def place_frames(frames, sent, bits, min_fraction=0.8, min_symbols=16):
    """Sent frame and symbol offset that best explain the unerased decisions of each frame.

    The data symbols of the sent frames are read as one stream, so a frame shifted by one symbol
    matches its own sent frame at offset -1 and starts with the last data symbol of the frame before
    it. Each frame gets "place" as (sent frame, offset, matches, unerased symbols), None when fewer
    than min_symbols are unerased, and "index". The index is that of the best placement when it
    explains min_fraction of the unerased symbols, or when it matches more than twice as often as
    the best placement in any other sent frame, which chance alone does not give to a frame with
    part of its symbols wrong. Otherwise the index stays -1.
    """
    stream, pad = sent_stream(sent)
    count = sent.shape[1]
    offsets = np.array(PLACE_OFFSETS)
    mask = (1 << bits) - 1
    for frame in frames:
        frame["index"] = -1
        frame["place"] = None
        keep = np.flatnonzero(~frame["erased"])
        if len(keep) < min_symbols:
            continue
        at = (pad + np.arange(sent.shape[0])[:, None, None] * count + offsets[None, :, None]
              + keep[None, None, :])
        refs = stream[np.minimum(at, len(stream) - 1)]
        match = (refs >= 0) & (((refs ^ frame["labels"][keep]) & mask) == 0)
        counts = match.sum(axis=2)
        index, which = np.unravel_index(int(np.argmax(counts)), counts.shape)
        best = int(counts[index, which])
        frame["place"] = (int(index), int(offsets[which]), best, len(keep))
        others = np.delete(counts, index, axis=0)
        runner = int(others.max()) if others.size else 0
        if best >= min_fraction * len(keep) or best >= 2 * runner + min_symbols:
            frame["index"] = int(index)


def infer_indices(frames, polls, frame_clocks):
    """Give a frame that no placement identified the index that its neighbours imply.

    A neighbour in the same lock episode (no STATUS poll between them saw frame lock low) is
    counted off in frames. A wholly erased frame otherwise follows the frame before it, because the
    flush that completes a frame after a loss of lock comes before any gap. Failing both, the
    nearest identified frame in time is taken, because frames leave the chain a nearly fixed latency
    after their input, so the ADC clocks of two first beats differ by the frames between them.
    frame_clocks is the length of a sent frame in ADC clocks, and a frame that lies too far from a
    whole number of frames keeps index -1.
    """
    known = [n for n, f in enumerate(frames) if f["index"] >= 0]
    for position, frame in enumerate(frames):
        frame["inferred"] = False
        if frame["index"] >= 0 or not known:
            continue
        for other in sorted(known, key=lambda n: abs(n - position)):
            early, late = sorted((frames[other], frame), key=lambda f: f["clock"])
            if not lock_lost_between(polls, early["end"], late["clock"]):
                frame["index"] = frames[other]["index"] + position - other
                frame["inferred"] = True
                break
        if frame["inferred"]:
            continue
        if position and frame["erased"].all() and frames[position - 1]["index"] >= 0:
            frame["index"] = frames[position - 1]["index"] + 1
            frame["inferred"] = True
            continue
        other = frames[min(known, key=lambda n: abs(frames[n]["adc"] - frame["adc"]))]
        distance = (frame["adc"] - other["adc"]) / frame_clocks
        if abs(distance - round(distance)) < 0.4:
            frame["index"] = other["index"] + int(round(distance))
            frame["inferred"] = True


def judge_symbols(frames, sent, bits):
    """Compare every unerased symbol with its own sent symbol and look for shifted blocks.

    Each frame with an index gets "errors" and "checked" in bits, "wrong" (the data symbol numbers
    that are unerased and differ from their own sent symbol), "shifts" (blocks of SHIFT_BLOCK
    unerased symbols that match a neighbouring position at least SHIFT_MATCHES times and their own
    fewer than half the time, as (first data symbol, offset, matches)), and "first_from", which
    names the sent symbol that the first data symbol equals when that is not its own.
    """
    stream, pad = sent_stream(sent)
    count = sent.shape[1]
    mask = (1 << bits) - 1
    for frame in frames:
        frame.update(errors=0, checked=0, wrong=np.zeros(0, dtype=np.int64), shifts=[],
                     first_from=None)
        index = frame["index"]
        if index < 0 or index >= sent.shape[0]:
            continue
        keep, own = symbol_matches(frame, stream, pad, count, index, 0, bits)
        at = np.minimum(pad + index * count + keep, len(stream) - 1)
        diff = np.where(stream[at] >= 0, (stream[at] ^ frame["labels"][keep]) & mask, mask)
        frame["errors"] = int(sum(np.count_nonzero((diff >> b) & 1) for b in range(bits)))
        frame["checked"] = bits * len(keep)
        frame["wrong"] = keep[~own]
        near = {o: symbol_matches(frame, stream, pad, count, index, o, bits)[1]
                for o in PLACE_OFFSETS if o}
        for first in range(0, len(keep) - SHIFT_BLOCK + 1, SHIFT_BLOCK):
            block = slice(first, first + SHIFT_BLOCK)
            if np.count_nonzero(own[block]) * 2 >= SHIFT_BLOCK:
                continue
            offset, hits = max(((o, int(np.count_nonzero(m[block]))) for o, m in near.items()),
                               key=lambda item: item[1])
            if hits >= SHIFT_MATCHES:
                frame["shifts"].append((int(keep[first]), offset, hits))
        if len(keep) and keep[0] == 0 and not own[0]:
            for offset in (-1, 1):
                if near[offset][0]:
                    frame["first_from"] = ("the last data symbol of sent frame %d" % (index - 1)
                                           if offset == -1 else "data symbol 1 of its own frame")
                    break


def describe_frame(number, frame, count, lanes):
    """One line of a received frame for the run log."""
    place = frame.get("place")
    where = ("placed at sent frame %d offset %+d, %d of %d unerased symbols match" % place
             if place else "too few unerased symbols to place")
    return ("  frame %2d at clock %7d (ADC clock %7d): sent frame %3s%s, %d beats, %d data symbols "
            "(expected %d), %d erased, %d unerased wrong, %s" % (
                number, frame["clock"], frame["adc"], frame["index"],
                " inferred" if frame.get("inferred") else "", frame["beats"],
                len(frame["labels"]), count, int(np.count_nonzero(frame["erased"])),
                len(frame.get("wrong", ())), where))


def check_shape(frames, count, lanes, failures):
    """Data symbol count and beat count of every frame."""
    beats = -(-count // lanes)
    for number, frame in enumerate(frames):
        if len(frame["labels"]) != count:
            failures.append("frame %d (sent frame %d) carried %d data symbols in %d beats, "
                            "expected %d in %d" % (number, frame["index"], len(frame["labels"]),
                                                   frame["beats"], count, beats))
        elif frame["beats"] != beats:
            failures.append("frame %d (sent frame %d) took %d beats, expected %d" % (
                number, frame["index"], frame["beats"], beats))


def check_placement(frames, failures):
    """No frame is shifted as a whole or in a block, and none starts with a foreign symbol."""
    for number, frame in enumerate(frames):
        place = frame.get("place")
        if frame["index"] >= 0 and place and place[0] == frame["index"] and place[1] != 0:
            failures.append("frame %d carries sent frame %d shifted by %+d symbols (%d of %d "
                            "unerased symbols match there)" % (number, frame["index"], place[1],
                                                               place[2], place[3]))
        elif frame.get("shifts"):
            first, offset, hits = frame["shifts"][0]
            failures.append("frame %d (sent frame %d): %d blocks of %d unerased symbols match the "
                            "sent symbols a few positions away, the first from data symbol %d at "
                            "%+d (%d of %d)" % (number, frame["index"], len(frame["shifts"]),
                                                SHIFT_BLOCK, first, offset, hits, SHIFT_BLOCK))
        if frame.get("first_from"):
            failures.append("frame %d (sent frame %d): its first data symbol is %s" % (
                number, frame["index"], frame["first_from"]))


# Delivered data of the acquisitions of a run

# Unerased bit error rate of the frames of one acquisition above which its data count as wrong, and
# the fewest wrong bits that fail it. Gray-labelled QPSK gives about 8e-4 at 10 dB Es/N0
# (qpsk_ber), the chain about 1.4e-3 on clean tracking, and a loop a whole turn per pilot period
# off leaves about half of the bits between two references wrong.
DATA_BER_LIMIT = 1e-2
DATA_WRONG_MIN = 4
# Standard deviations of chance by which a frame must match one sent frame better than the others
# near it to be identified by its bits
IDENTIFY_MARGIN = 6.0


def qpsk_ber(esn0_db):
    """Bit error rate of Gray-labelled QPSK on an AWGN channel, Q(sqrt(Es/N0))."""
    return 0.5 * math.erfc(math.sqrt(10.0 ** (esn0_db / 10.0) / 2.0))


def clock_indices(frames, setup, polls, sent):
    """Sent frame of every frame that no placement identified.

    Frames with no loss of frame lock between them (as the STATUS polls saw it) follow each other,
    so a frame takes its index from the nearest placed frame of its own run. Any other frame is
    placed from the ADC clock of its first beat, because a frame leaves a nearly fixed time after
    its input, with the median delay of the placed frames. The LLR port's holds spread that delay
    by more than a frame length in the large build. A frame therefore follows the frame before it
    when its clock places it less than half a frame later, and skips frames when it places it more
    than 1.5 frames later. In between, a frame whose header was decided carries the mode of its own
    sent frame, which differs from that of its neighbours when the run gives the modes, so the mode
    decides where it matches one of the two, and otherwise the frame follows the one before it
    unless its clock places it later by more than twice the spread of the placed frames. Such an
    index can be a frame off. A frame with unerased symbols then takes the sent frame within two of
    that index whose bits it matches best, when it matches it by at least IDENTIFY_MARGIN standard
    deviations of chance more than any other. Each frame gets "data_index" and "data_source"
    ("placed", "run", "match" or "clock"). Returns the spread of the delay in frames, None when no
    frame was placed.
    """
    lanes, frame_len = setup["lanes"], setup["frame_len"]
    bits = setup["bits"]
    modes = setup.get("modes")

    def position(frame):
        symbol = frame["adc"] * lanes / setup["period"] - setup["lead"] - setup["timing_offset"]
        return symbol / frame_len

    def placed(frame):
        return frame["index"] >= 0 and not frame.get("inferred")

    def own_mode(frame, index):
        return modes is not None and 0 <= index < len(modes) and modes[index] == frame["mode"]

    def best_match(frame, index):
        keep = ~frame["erased"]
        checked = bits * int(np.count_nonzero(keep))
        candidates = [c for c in range(index - 2, index + 3) if 0 <= c < sent.shape[0]]
        if not checked or len(candidates) < 2:
            return None
        right = []
        for c in candidates:
            diff = np.bitwise_xor(sent[c][keep], frame["labels"][keep]) & ((1 << bits) - 1)
            right.append(checked - sum(int(np.count_nonzero((diff >> b) & 1))
                                       for b in range(bits)))
        order = np.argsort(right)[::-1]
        if right[order[0]] - right[order[1]] < IDENTIFY_MARGIN * 0.5 * np.sqrt(checked):
            return None
        return candidates[order[0]]

    delays = [position(f) - f["index"] for f in frames if placed(f)]
    if not delays:
        return None
    delay = float(np.median(delays))
    spread = max(delays) - min(delays)

    # Split the stream at every loss of frame lock
    runs = []
    for number, frame in enumerate(frames):
        if number and not lock_lost_between(polls, frames[number - 1]["end"], frame["clock"]):
            runs[-1].append(frame)
        else:
            runs.append([frame])

    before = None
    for run in runs:
        anchors = [k for k, f in enumerate(run) if placed(f)]
        for k, frame in enumerate(run):
            if anchors:
                near = min(anchors, key=lambda a: abs(a - k))
                frame.update(data_index=run[near]["index"] + k - near,
                             data_source="placed" if near == k else "run")
            else:
                estimate = position(frame) - delay
                if before is None:
                    index = int(round(estimate))
                elif estimate - (before + 1) <= 0.5:
                    index = before + 1
                elif estimate - (before + 1) > 1.5:
                    index = max(int(round(estimate)), before + 2)
                elif own_mode(frame, before + 1) != own_mode(frame, before + 2):
                    index = before + 1 if own_mode(frame, before + 1) else before + 2
                elif estimate - (before + 1) <= 2.0 * spread:
                    index = before + 1
                else:
                    index = before + 2
                match = best_match(frame, index)
                if match is not None and (before is None or match > before):
                    frame.update(data_index=match, data_source="match")
                else:
                    frame.update(data_index=index, data_source="clock")
            before = frame["data_index"]
    return spread


def strict_errors(frame, expected, bits):
    """Wrong and undecided bits of the unerased symbols of a frame against its sent labels. An LLR
    of 0 decides nothing, so a bit is wrong only when its LLR is nonzero and of the wrong sign."""
    keep = np.flatnonzero(~frame["erased"])
    words = np.array(frame["words"], dtype=np.int64)[keep]
    wrong = ties = 0
    for b in range(bits):
        field = (words >> (6 * b)) & 63
        value = np.where(field >= 32, field - 64, field)
        truth = (expected[keep] >> b) & 1
        wrong += int(np.count_nonzero((value != 0) & ((value < 0) != (truth == 1))))
        ties += int(np.count_nonzero(value == 0))
    return wrong, ties, bits * len(keep)


def judge_acquisition_data(frames, sent, setup, polls, spans, failures):
    """Unerased wrong bits of every delivered frame, summed over the frames of each acquisition.

    spans lists (name, first sent frame) in order, and each acquisition owns the sent frames from
    its first to the first of the next one. An acquisition fails when more than DATA_BER_LIMIT of
    its unerased bits, and more than DATA_WRONG_MIN, are wrong. A frame with unerased symbols that
    cannot be matched to a sent frame fails. Returns one dict per span.
    """
    bits = setup["bits"]
    spread = clock_indices(frames, setup, polls, sent)
    results = [dict(name=name, first=first, frames=[], whole=0, erased=0, wrong=0, ties=0,
                    bits=0, off=False) for name, first in spans]
    for number, frame in enumerate(frames):
        index = frame.get("data_index", -1) if spread is not None else -1
        unerased = int(np.count_nonzero(~frame["erased"]))
        if index < 0 or index >= sent.shape[0]:
            if unerased:
                failures.append("frame %d at clock %d: %d unerased symbols that match no sent "
                                "frame" % (number, frame["clock"], unerased))
            continue
        owner = [r for r in results if r["first"] <= index]
        if not owner:
            continue
        result = owner[-1]
        wrong, ties, checked = strict_errors(frame, sent[index], bits)
        erased = len(frame["erased"]) - unerased
        result["frames"].append(dict(index=index, erased=erased, wrong=wrong, bits=checked,
                                     source=frame["data_source"]))
        result["whole"] += not unerased
        result["erased"] += erased
        result["wrong"] += wrong
        result["ties"] += ties
        result["bits"] += checked
    for number, result in enumerate(results):
        result["last"] = results[number + 1]["first"] - 1 if number + 1 < len(results) else None
        allowed = max(DATA_WRONG_MIN, DATA_BER_LIMIT * result["bits"])
        result["off"] = result["wrong"] > allowed
        if result["off"]:
            failures.append("acquisition %s: %d of %d unerased bits wrong in its frames (%.2e, "
                            "bound %.0e)" % (result["name"], result["wrong"], result["bits"],
                                             result["wrong"] / result["bits"], DATA_BER_LIMIT))
    return results


def data_text(result, esn0_db):
    """One line of an acquisition's delivered data for the run log."""
    rate = result["wrong"] / result["bits"] if result["bits"] else 0.0
    sources = dict(placed="", run=" (in its run)", match=" (best match near its clock)",
                   clock=" (from its clock)")
    listed = "; ".join("%d%s %s" % (
        f["index"], sources[f["source"]],
        "erased whole" if not f["bits"] else "%d/%d wrong%s" % (
            f["wrong"], f["bits"], ", %d erased" % f["erased"] if f["erased"] else ""))
        for f in result["frames"])
    return ("data of sent frames %d to %s: %d frames delivered, %d erased whole, %d erased "
            "symbols, %d of %d unerased bits wrong (%.2e, bound %.0e, QPSK at %.0f dB gives "
            "%.1e), %d LLRs of 0%s; %s" % (
                result["first"], result["last"] if result["last"] is not None else "the end",
                len(result["frames"]), result["whole"], result["erased"], result["wrong"],
                result["bits"], rate, DATA_BER_LIMIT, esn0_db, qpsk_ber(esn0_db), result["ties"],
                ", WRONG BITS BEYOND THE BOUND" if result["off"] else "", listed or "none"))
