"""Memory-sourced runs of the top-level ring, write-error and early write-data tests"""

import argparse
import os
import pickle

import numpy as np

import caplib
from caplib import capture, network

BIT_CAP_STOPPED = 12
BIT_CAP_BUSY = 13
BIT_SRC_BUSY = 14
SRC_RESULT_LSB = 16
ERR_SEQ_LSB = 16
A_SPAD_STATUS = caplib.A_SPAD_STATUS


def arguments(description):
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", default=None)
    return parser.parse_args()


def stream(rng, count, k1, step, level=40):
    """Sample stream of a run, every sample inside the power range."""
    length = 2 * step * (count - 1) + k1
    mag = rng.integers(level // 2, level + 1, size=(length, 2))
    sign = rng.choice([-1, 1], size=(length, 2))
    values = mag * sign
    return values[:, 0] + 1j * values[:, 1]


class Run:
    """One memory-sourced run: its geometry, ring, stream and the bank it runs on."""

    def __init__(self, name, count, k1, step, ring, src_base, bank, samples):
        self.name = name
        self.count = count
        self.k1 = k1
        self.step = step
        self.ring = ring
        self.src_base = src_base
        self.bank = bank
        self.samples = [complex(v) for v in samples]

    @property
    def length(self):
        return capture.record_length(self.step)

    def windows(self):
        return capture.source_windows(self.samples, self.count, self.k1, self.step)


def configure(s, run, commit=True):
    """Write the SEQ group of a run and commit it, the ring read pointer set to 0 with it."""
    s.seq("K1", run.k1)
    s.seq("STEP", run.step)
    s.spad("CAP_BASE", run.ring[0])
    s.spad("CAP_SIZE", run.ring[1])
    s.spad("CAP_MODE", capture.MODE_OUTPUT)
    s.spad("SRC_BASE", run.src_base)
    s.spad("SRC_COUNT", run.count)
    s.write(caplib.A_CAP_RD, 0)
    if commit:
        s.commit(caplib.SEQ)


def start(s, run, budget):
    """Start a run with the ring reader on, and read its state once SRC_BUSY falls or the budget
    of clocks has passed."""
    name = run.name
    s.counters(name + "_before")
    s.add("capture", "%x" % run.ring[0], "%x" % run.ring[1], "%x" % run.length)
    s.add("capture_hold", 0)
    s.write(caplib.A_IRQ_STATUS, 0xFFFFFFFF)
    s.write(caplib.A_SRC_START, 1)
    s.read(A_SPAD_STATUS, name + "_started")
    s.add("wait_bit_soft", "%04x" % A_SPAD_STATUS, BIT_SRC_BUSY, 0, budget, name + "_end")


def settle(s, run, clocks=2000):
    """Serve the ring, wait for stray output, and read the status, counters and bus figures."""
    name = run.name
    s.add("serve")
    s.add("wait", clocks)
    s.add("serve")
    s.read(A_SPAD_STATUS, name + "_status")
    s.read(caplib.A_IRQ_STATUS, name + "_irq")
    s.read(caplib.A_CAP_PTR, name + "_ptr")
    s.read(caplib.A_CAP_SEQ, name + "_seq")
    s.read(caplib.A_SEQ_STATUS, name + "_seq_status")
    s.counters(name)
    s.add("memstats", name)


def soft_commit(s, name, budget=20000):
    """Request a SEQ commit and read its outcome, without failing the script when it hangs.

    The ring reader pauses, because the commit moves CAP_PTR back to 0 under it."""
    s.add("capture_hold", 1)
    s.write(caplib.A_COMMIT, caplib.SEQ)
    s.add("wait_bit_soft", "%04x" % caplib.A_COMMIT, 2, 0, budget, name)
    s.read(caplib.A_CST, name + "_cst")
    s.read(caplib.A_IRQ_STATUS, name + "_irq")


def save(out, script, expected):
    script.save(os.path.join(out, "script.txt"))
    with open(os.path.join(out, "expected.pkl"), "wb") as handle:
        pickle.dump(expected, handle)
    print("gen: script of %d lines" % len(script.lines), flush=True)


def load(out):
    with open(os.path.join(out, "expected.pkl"), "rb") as handle:
        exp = pickle.load(handle)
    trace = caplib.read_trace(os.path.join(out, "trace.txt"))
    return exp, trace


# Trace reads

def value(trace, name):
    """The one read of a name, or None when the script ended before it."""
    values = caplib.reads_named(trace, name)
    if len(values) > 1:
        raise SystemExit("TEST FAILED: the trace holds %d reads named %s" % (len(values), name))
    return values[0] if values else None


def waited(trace, name):
    """(finished, clocks) of a soft wait, or None when it did not run."""
    for _, text in trace["marks"]:
        parts = text.split()
        if len(parts) == 4 and parts[0] == "wait" and parts[1] == name:
            return parts[2] == "done", int(parts[3])
    return None


def ended_early(trace):
    for _, text in trace["marks"]:
        if text.startswith("ended at "):
            return text[len("ended at "):]
    return None


def status_text(status):
    if status is None:
        return "not read"
    return ("0x%08x (CAP_STOPPED %d, CAP_BUSY %d, SRC_BUSY %d, SRC_RESULT %d)"
            % (status, (status >> BIT_CAP_STOPPED) & 1, (status >> BIT_CAP_BUSY) & 1,
               (status >> BIT_SRC_BUSY) & 1, (status >> SRC_RESULT_LSB) & 3))


def counter_delta(trace, after, before, name):
    counters = trace["counters"]
    if after not in counters or before not in counters:
        return None
    return counters[after][name] - counters[before][name]


# Checks

def check_records(chk, run, nets, records, first_sequence, what):
    """Records of a run against the model, by sequence number, in order and bit-exact."""
    windows = run.windows()
    outputs = network.forward(nets[run.bank], np.array(windows))
    previous = None
    for record in records:
        w = record.sequence - first_sequence
        where = "%s record %d" % (what, record.sequence)
        if previous is not None and record.sequence <= previous:
            chk.error("%s: read after record %d" % (where, previous))
        previous = record.sequence
        if not 0 <= w < run.count:
            chk.error("%s: sequence number outside the run of %d windows" % (where, run.count))
            continue
        want = capture.output_record(record.sequence, 0, w % 256, run.bank,
                                     [complex(v) for v in outputs[w]], [False] * run.step)
        if record.raw != want.pack():
            got = capture.parse(record.raw, run.step)
            chk.error("%s: bytes differ from the model (frame %d, window %d, bank %d, erased %d, "
                      "first symbols %s against %s)"
                      % (where, got.frame, got.window, got.bank, got.erased, got.values[:2],
                         want.values[:2]))
    return len(records)


def check_reader(chk, trace):
    """The ring reader found every CAP_PTR where the ring rule places it."""
    for clock, text in trace["marks"]:
        if text.startswith("reader stopped"):
            chk.error("clock %d: %s" % (clock, text))


def check_no_beats(chk, trace, what):
    beats = len(trace["beats"]) + len(trace["tails"])
    print("check: %d beats on the LLR port" % beats, flush=True)
    if beats:
        clock, _, user, _, last = (trace["beats"] + trace["tails"])[0]
        chk.error("%s: %d beats on the LLR port, the first at clock %d with tuser 0x%x and "
                  "tlast %d" % (what, beats, clock, user, last))


def report_run(trace, run):
    """Print the figures of a run that the designer's case needs."""
    name = run.name
    before = name + "_before"
    status = value(trace, name + "_status")
    wait = waited(trace, name + "_end")
    deltas = {key: counter_delta(trace, name, before, key)
              for key in ("CAP_WRITTEN", "CAP_DROP", "CAP_ERR", "SRC_ERR")}
    print("check: %s: SRC_BUSY %s after %s clocks, SPAD_STAT %s, CAP_PTR %s, CAP_SEQ %s, %s"
          % (name, "fell" if wait and wait[0] else "still high",
             wait[1] if wait else "no", status_text(status),
             value(trace, name + "_ptr"), value(trace, name + "_seq"),
             ", ".join("%s +%s" % item for item in deltas.items())), flush=True)
    return status, wait, deltas


def check_clean_run(chk, trace, run, nets, budget, index):
    """A run in which every record is written: counters, status, interrupts and records."""
    name = run.name
    status, wait, deltas = report_run(trace, run)
    if wait is None or status is None:
        chk.error("%s: the script ended before the run was read (%s)" % (name,
                                                                          ended_early(trace)))
        return
    if not wait[0]:
        chk.error("%s: SRC_BUSY still high after %d clocks" % (name, budget))
    irq = value(trace, name + "_irq")
    chk.expect((status >> BIT_SRC_BUSY) & 1, 0, name + " SRC_BUSY")
    chk.expect((status >> SRC_RESULT_LSB) & 3, capture.SRC_DONE, name + " SRC_RESULT")
    chk.expect((status >> BIT_CAP_STOPPED) & 1, 0, name + " CAP_STOPPED")
    chk.expect((irq >> caplib.IRQ["SRC_DONE"]) & 1, 1, name + " SRC_DONE interrupt")
    chk.expect(deltas["CAP_WRITTEN"], run.count, name + " CAP_WRITTEN")
    chk.expect(deltas["CAP_DROP"], 0, name + " CAP_DROP")
    chk.expect(deltas["CAP_ERR"], 0, name + " CAP_ERR")
    chk.expect(deltas["SRC_ERR"], 0, name + " SRC_ERR")
    chk.expect(value(trace, name + "_seq"), run.count, name + " CAP_SEQ")
    ring = ring_of(trace, index)
    if ring is None:
        chk.error("%s: the ring reader never started" % name)
        return
    records = caplib.parse_records(ring["raw"], run.step)
    caplib.check_sequence(chk, records, name, first=0)
    caplib.check_offsets(chk, ring, records, name)
    chk.expect(len(records), run.count, name + " records read")
    check_records(chk, run, nets, records, 0, name)
    print("check: %s: %d records of %d bytes read, every one compared with the model"
          % (name, len(records), run.length), flush=True)


def ring_of(trace, index):
    """Records the reader took from the ring of the index-th capture command."""
    rings = caplib.split_rings(trace)
    return rings[index] if index < len(rings) else None


def check_after_commit(chk, trace):
    """The SEQ commit after the run applies and clears the pointer, the count and the stop."""
    wait = waited(trace, "after_commit")
    if wait is None:
        chk.error("the script ended before the SEQ commit after the run (at %s)"
                  % ended_early(trace))
        return False
    cst = value(trace, "after_commit_cst")
    status = value(trace, "after_commit_status")
    print("check: SEQ commit after the run %s after %d clocks, COMMIT_STATUS 0x%08x, CAP_PTR %s, "
          "CAP_SEQ %s, SPAD_STAT %s" % ("applied" if wait[0] else "still pending", wait[1], cst,
                                        value(trace, "after_commit_ptr"),
                                        value(trace, "after_commit_seq"),
                                        status_text(status)), flush=True)
    if not wait[0]:
        chk.error("SEQ commit after the run still pending after %d clocks" % wait[1])
        return False
    chk.expect((cst >> ERR_SEQ_LSB) & 0xF, 0, "ERR_SEQ of the commit after the run")
    chk.expect(value(trace, "after_commit_ptr"), 0, "CAP_PTR after the commit")
    chk.expect(value(trace, "after_commit_seq"), 0, "CAP_SEQ after the commit")
    chk.expect((status >> BIT_CAP_STOPPED) & 1, 0, "CAP_STOPPED after the commit")
    return True
