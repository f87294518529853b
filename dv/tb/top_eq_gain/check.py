#!/usr/bin/env python3
"""Equalizer gain on the captured output symbols, bit-exact to the model on the same windows.

A capture ring holds either input windows or output symbols, so the same stimulus is run twice on
the same compiled model with the same seed, and so the same random initial state. The simulation of
the test captures output symbols. This check then runs the model again in its own folder with a
script that differs only in the capture mode, and captures the input windows. Capture never holds
the live path back, so the two runs must see the same windows. The check shows that they do (the
LLR streams and the headers of every record with the same sequence number are identical) and then
requires every output record to equal the model network on the input record of the same sequence
number, symbol for symbol. The EVM of each bank is taken on output symbols proven that way.

A comparison of the LLR stream alone was not chosen, because the saturated max-log LLRs of a slot
do not determine its symbol, and pilot and header symbols never reach the LLR port.
"""

import argparse
import os
import pickle
import subprocess
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
from caplib import network, waveform  # noqa: E402
from pkd_model import amp  # noqa: E402

TARGET_DB = 2.0
STEP = 16
K1 = 48
# Share of the measured data symbols that must be proven bit-exact, unerased, for a valid figure
MIN_COVERAGE = 0.9
BIT_PRIMARY_NOW = 4
SECOND_RUN_TIMEOUT = 1500
RECORDS_IN_FLIGHT = 4


def frame_offset(records, sent, frame_len, frames):
    """Offset from the chip's frame number to the sent frame index, by least squared error."""
    best = None
    for offset in range(-frames, frames + 1):
        error = count = 0
        for record in records:
            index = record.frame + offset
            if record.erased or not 0 <= index < frames:
                continue
            start = index * frame_len + STEP * record.window
            error += np.sum(np.abs(np.array(record.values) - sent[start:start + STEP]) ** 2)
            count += STEP
        if count and (best is None or error / count < best[0]):
            best = (error / count, offset)
    return None if best is None else best[1]


def bank_evm(chk, records, exact, exp, offset, bank, frames):
    """EVM on the data symbols of the given sent frames, which must all have run on one bank.

    Only records in ``exact`` (sequence numbers proven equal to the model) are measured.
    """
    frame_len = exp["frame_len"]
    sent = 64.0 * exp["symbols"]
    types = exp["types"]
    got, want = [], []
    wrong_bank = erased = unproven = 0
    for record in records:
        index = record.frame + offset
        if index not in frames:
            continue
        if record.bank != bank:
            wrong_bank += 1
            continue
        if record.erased:
            erased += 1
            continue
        if record.sequence not in exact:
            unproven += 1
            continue
        start = index * frame_len + STEP * record.window
        data = types[start:start + STEP] == waveform.TYPE_DATA
        got += list(np.array(record.values)[data])
        want += list(sent[start:start + STEP][data])
    total = sum(int(np.count_nonzero(types[f * frame_len:(f + 1) * frame_len]
                                     == waveform.TYPE_DATA)) for f in frames)
    if wrong_bank:
        chk.error("bank %d frames %s: %d windows ran on the other bank" % (bank, frames,
                                                                          wrong_bank))
    if erased:
        chk.error("bank %d frames %s: %d windows erased" % (bank, frames, erased))
    coverage = len(got) / total
    print("check: bank %d, sent frames %d to %d: %d of %d data symbols captured and proven "
          "bit-exact, %d windows without an input record" % (bank, frames[0], frames[-1],
                                                              len(got), total, unproven),
          flush=True)
    if coverage < MIN_COVERAGE:
        chk.error("bank %d: only %.0f%% of the measured data symbols captured and proven"
                  % (bank, 100 * coverage))
    if not got:
        return None
    return amp.evm_db(np.array(got), np.array(want))


def check_run(chk, trace, count, what):
    """Ring, record order, counters and the swap of one run. Returns its records or None."""
    if trace["end"] is None:
        chk.error("%s: the trace has no end mark" % what)
    rings = caplib.split_rings(trace)
    if len(rings) != 1:
        chk.error("%s: %d rings read, expected 1" % (what, len(rings)))
        return None
    ring = rings[0]
    records = caplib.parse_records(ring["raw"], count)
    gaps = caplib.check_sequence(chk, records, what, first=0)
    caplib.check_offsets(chk, ring, records, what)
    for record in records:
        if record.mode != (caplib.capture.MODE_OUTPUT if count == STEP
                           else caplib.capture.MODE_INPUT):
            chk.error("%s: record %d has mode %d" % (what, record.sequence, record.mode))
    counts = trace["counters"].get("end", {})
    if len(counts) != len(caplib.COUNTERS):
        chk.error("%s: the trace holds %d counters" % (what, len(counts)))
        return None
    offered = caplib.reads_named(trace, "cap_seq_end")
    print("check: %s: %d records read, FRAME_LOCK %d, FRAME_LOST %d, CAP_WRITTEN %d, CAP_DROP "
          "%d, CAP_SEQ %s, %d sequence gaps" % (what, len(records), counts["FRAME_LOCK"],
                                                 counts["FRAME_LOST"], counts["CAP_WRITTEN"],
                                                 counts["CAP_DROP"], offered, gaps), flush=True)
    chk.expect(counts["CAP_WRITTEN"], len(records), "%s: CAP_WRITTEN" % what)
    for name in ("FRAME_LOST", "OVERFLOW_SEG", "FB_WINDOW", "SWAP_REFUSED", "CAP_ERR", "NO_BANK"):
        chk.expect(counts[name], 0, "%s: %s" % (what, name))

    # Every window offered is written or dropped, and every drop is a gap in the sequence
    if len(offered) != 1:
        chk.error("%s: %d reads of CAP_SEQ at the end" % (what, len(offered)))
    else:
        chk.expect(counts["CAP_WRITTEN"] + counts["CAP_DROP"], offered[0],
                   "%s: CAP_WRITTEN + CAP_DROP against CAP_SEQ" % what)
        if records:
            chk.expect(gaps + records[0].sequence + offered[0] - 1 - records[-1].sequence,
                       counts["CAP_DROP"], "%s: records missing from the sequence" % what)

    # The reader must keep the ring from filling, so that no drop is for want of ring room
    batches = {}
    for record in records:
        batches[record.clock] = batches.get(record.clock, 0) + 1
    capacity = ring["size"] // ring["length"] - 1
    largest = max(batches.values(), default=0)
    print("check: %s: at most %d records waiting at one ring read, the ring holds %d"
          % (what, largest, capacity), flush=True)
    if largest > capacity - RECORDS_IN_FLIGHT:
        chk.error("%s: %d records waiting at one read, so the ring may have filled" % (what,
                                                                                     largest))

    # Check that the swap took effect
    swap = caplib.reads_named(trace, "seq_status_swap")
    if len(swap) != 1 or not (swap[0] >> BIT_PRIMARY_NOW) & 1:
        chk.error("%s: PRIMARY_NOW after the swap write: %s" % (what,
                                                                ["0x%08x" % v for v in swap]))
    return records


def run_input_capture(chk, out, folder):
    """Run the simulation again in ``folder`` with its input-capture script. Returns its trace."""
    command = os.environ.get("PKD_SIM_COMMAND")
    if not command:
        chk.error("PKD_SIM_COMMAND is not set, so the input-capture run cannot be made")
        return None
    path = os.path.join(out, folder)
    print("check: input-capture run of the same model and seed in %s" % path, flush=True)
    started = time.time()
    log_path = os.path.join(path, "sim.log")
    try:
        with open(log_path, "w") as log:
            code = subprocess.run(command.split(), cwd=path, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=SECOND_RUN_TIMEOUT).returncode
    except subprocess.TimeoutExpired:
        chk.error("the input-capture run timed out after %d s" % SECOND_RUN_TIMEOUT)
        return None
    with open(log_path) as handle:
        text = handle.read()
    print("check: input-capture run ended with code %d after %.0f s"
          % (code, time.time() - started), flush=True)
    if code or "TEST FAILED" in text or "TEST PASSED" not in text:
        chk.error("the input-capture run failed, see %s" % log_path)
        return None
    return caplib.read_trace(os.path.join(path, "trace.txt"))


def compare_streams(chk, first, second):
    """The LLR beats of the two runs must be identical."""
    a = [(user, data, last) for _, _, user, data, last in first["beats"]]
    b = [(user, data, last) for _, _, user, data, last in second["beats"]]
    same_clock = sum(x[0] == y[0] for x, y in zip(first["beats"], second["beats"]))
    print("check: LLR beats: %d in the output-capture run, %d in the input-capture run, %d on the "
          "same clock" % (len(a), len(b), same_clock), flush=True)
    if not a:
        chk.error("no LLR beat in the output-capture run")
    if a != b:
        differ = next((n for n, (x, y) in enumerate(zip(a, b)) if x != y), min(len(a), len(b)))
        chk.error("the LLR streams of the two runs differ from beat %d" % differ)


def compare_windows(chk, outputs, inputs, nets):
    """Every output record against the model on the input record of the same sequence number."""
    by_sequence = {record.sequence: record for record in inputs}
    pairs = {0: [], 1: []}
    missing = erased = 0
    for record in outputs:
        source = by_sequence.get(record.sequence)
        if source is None:
            missing += 1
            continue
        if (source.frame, source.window, source.bank) != (record.frame, record.window,
                                                          record.bank):
            chk.error("record %d: input frame %d window %d bank %d, output frame %d window %d "
                      "bank %d" % (record.sequence, source.frame, source.window, source.bank,
                                   record.frame, record.window, record.bank))
            continue
        if source.erased or record.erased:
            erased += 1
            continue
        pairs[record.bank].append((source, record))
    exact = set()
    for bank, items in pairs.items():
        if not items:
            continue
        model = network.forward(nets[bank], np.array([source.values for source, _ in items]))
        for (source, record), want in zip(items, model):
            got = np.array(record.values)
            if np.array_equal(got, want):
                exact.add(record.sequence)
                continue
            wrong = np.flatnonzero(got != want)
            chk.error("record %d (frame %d window %d bank %d): %d symbols differ from the model, "
                      "first symbol %d %s, model %s"
                      % (record.sequence, record.frame, record.window, bank, len(wrong), wrong[0],
                         got[wrong[0]], want[wrong[0]]))
    print("check: %d output windows bit-exact to the model on their input windows (bank 0 %d, "
          "bank 1 %d), %d erased, %d without an input record"
          % (len(exact), len(pairs[0]), len(pairs[1]), erased, missing), flush=True)
    return exact


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    with open(os.path.join(args.out, "expected.pkl"), "rb") as handle:
        exp = pickle.load(handle)
    chk = caplib.Checker()

    # Check the output-capture run, then make and check the input-capture run
    trace = caplib.read_trace(os.path.join(args.out, "trace.txt"))
    outputs = check_run(chk, trace, STEP, "output run")
    second = run_input_capture(chk, args.out, exp["input_run"])
    inputs = None if second is None else check_run(chk, second, K1, "input run")
    if outputs is None or inputs is None:
        return chk.finish("equalizer gain")
    compare_streams(chk, trace, second)
    exact = compare_windows(chk, outputs, inputs, exp["nets"])

    # Place every record in its sent frame
    offset = frame_offset(outputs, 64.0 * exp["symbols"], exp["frame_len"], exp["frames"])
    if offset is None:
        chk.error("no unerased record to place among the sent frames")
        return chk.finish("equalizer gain")
    print("check: chip frame n is sent frame n %+d" % offset, flush=True)

    # Measure each bank on the same payload
    evm_neural = bank_evm(chk, outputs, exact, exp, offset, 0, exp["neural"])
    evm_linear = bank_evm(chk, outputs, exact, exp, offset, 1, exp["linear"])
    model = exp["model"]
    print("check: chain model of the same frames: INT8 input rms %.1f, EVM neural %.2f dB, "
          "linear %.2f dB, difference %.2f dB" % (exp["level"], model[0], model[1],
                                                  model[1] - model[0]), flush=True)
    if evm_neural is None or evm_linear is None:
        chk.error("no EVM measured")
        return chk.finish("equalizer gain")
    gain = evm_linear - evm_neural
    print("check: 32APSK, input back-off %.1f dB: EVM neural %.2f dB, linear %.2f dB, difference "
          "%.2f dB (target at least %.1f dB)" % (exp["backoff"], evm_neural, evm_linear, gain,
                                                 TARGET_DB), flush=True)
    if gain < TARGET_DB:
        chk.error("equalizer gain %.2f dB below the target of %.1f dB" % (gain, TARGET_DB))
    return chk.finish("equalizer gain")


if __name__ == "__main__":
    sys.exit(main())
