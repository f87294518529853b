#!/usr/bin/env python3
"""Equalizer gain check of the captured output symbols"""

import argparse
import os
import pickle
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
from caplib import waveform  # noqa: E402
from pkd_model import amp  # noqa: E402

TARGET_DB = 2.0
STEP = 16
# Share of the measured data symbols that must be captured, unerased, for a valid figure
MIN_COVERAGE = 0.9
BIT_PRIMARY_NOW = 4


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


def bank_evm(chk, records, exp, offset, bank, frames):
    """EVM on the data symbols of the given sent frames, which must all have run on one bank."""
    frame_len = exp["frame_len"]
    sent = 64.0 * exp["symbols"]
    types = exp["types"]
    got, want = [], []
    wrong_bank = erased = 0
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
    print("check: bank %d, sent frames %d to %d: %d of %d data symbols captured"
          % (bank, frames[0], frames[-1], len(got), total), flush=True)
    if coverage < MIN_COVERAGE:
        chk.error("bank %d: only %.0f%% of the measured data symbols captured" % (bank,
                                                                                100 * coverage))
    if not got:
        return None
    return amp.evm_db(np.array(got), np.array(want))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    with open(os.path.join(args.out, "expected.pkl"), "rb") as handle:
        exp = pickle.load(handle)
    trace = caplib.read_trace(os.path.join(args.out, "trace.txt"))
    chk = caplib.Checker()
    if trace["end"] is None:
        chk.error("the trace has no end mark")
    rings = caplib.split_rings(trace)
    if len(rings) != 1:
        chk.error("%d rings read, expected 1" % len(rings))
        return chk.finish("equalizer gain")
    ring = rings[0]

    # Check record order, placement and counters
    records = caplib.parse_records(ring["raw"], STEP)
    print("check: %d output records read from the ring" % len(records), flush=True)
    gaps = caplib.check_sequence(chk, records, "ring", first=0)
    caplib.check_offsets(chk, ring, records, "ring")
    counts = trace["counters"].get("end", {})
    if len(counts) != len(caplib.COUNTERS):
        chk.error("the trace holds %d counters" % len(counts))
        return chk.finish("equalizer gain")
    print("check: FRAME_LOCK %d, FRAME_LOST %d, CAP_WRITTEN %d, CAP_DROP %d, %d sequence gaps"
          % (counts["FRAME_LOCK"], counts["FRAME_LOST"], counts["CAP_WRITTEN"],
             counts["CAP_DROP"], gaps), flush=True)
    chk.expect(counts["CAP_WRITTEN"], len(records), "CAP_WRITTEN")
    for name in ("FRAME_LOST", "OVERFLOW_SEG", "FB_WINDOW", "SWAP_REFUSED", "CAP_ERR", "NO_BANK"):
        chk.expect(counts[name], 0, name)

    # Check that the swap took effect
    swap = caplib.reads_named(trace, "seq_status_swap")
    if len(swap) != 1 or not (swap[0] >> BIT_PRIMARY_NOW) & 1:
        chk.error("PRIMARY_NOW after the swap write: %s" % ["0x%08x" % v for v in swap])

    # Place every record in its sent frame
    offset = frame_offset(records, 64.0 * exp["symbols"], exp["frame_len"], exp["frames"])
    if offset is None:
        chk.error("no unerased record to place among the sent frames")
        return chk.finish("equalizer gain")
    print("check: chip frame n is sent frame n %+d" % offset, flush=True)

    # Measure each bank on the same payload
    evm_neural = bank_evm(chk, records, exp, offset, 0, exp["neural"])
    evm_linear = bank_evm(chk, records, exp, offset, 1, exp["linear"])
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
